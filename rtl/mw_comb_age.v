// Combiner allocation queue and row send

module mw_comb_age #(
    parameter CONTEXTS = 48,
    parameter CTX_W    = 6,
    parameter UPD_RATE = 2
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire [               1:0] take,
    input  wire                      new_first,
    input  wire                      new_second,
    input  wire [         CTX_W-1:0] free_first,
    input  wire [         CTX_W-1:0] free_second,
    input  wire [      CONTEXTS-1:0] ctx_done,
    input  wire                      row_enable,
    input  wire [      UPD_RATE-1:0] port_room,
    input  wire                      token_launch,
    output reg  [      UPD_RATE-1:0] send,
    output reg  [UPD_RATE*CTX_W-1:0] send_ctx
);
  localparam CTX_CNT_W = $clog2(CONTEXTS + 1);
  localparam AGE_SLOTS = 1 << CTX_W;

  // Allocated contexts, oldest first
  reg  [    CTX_W-1:0] age_ctx_reg   [0:AGE_SLOTS-1];
  reg  [    CTX_W-1:0] age_head_reg;
  reg  [    CTX_W-1:0] age_tail_reg;
  reg  [CTX_CNT_W-1:0] age_count_reg;
  wire [    CTX_W-1:0] age_head_next;
  wire [    CTX_W-1:0] age_tail_next;
  wire [    CTX_W-1:0] oldest_ctx;
  wire [    CTX_W-1:0] second_ctx;
  wire                 oldest_done;
  wire                 second_done;
  wire [          1:0] age_pop;
  reg                  port_turn_reg;

  assign age_head_next = age_head_reg + 1'b1;
  assign age_tail_next = age_tail_reg + 1'b1;
  assign oldest_ctx = age_ctx_reg[age_head_reg];
  assign second_ctx = age_ctx_reg[age_head_next];
  assign oldest_done = row_enable & (age_count_reg != {CTX_CNT_W{1'b0}}) & ctx_done[oldest_ctx];
  assign second_done = row_enable & (age_count_reg > {{(CTX_CNT_W - 1) {1'b0}}, 1'b1}) &
      ctx_done[second_ctx];

  // Send the oldest rows in turn over the row ports. The y buffer's frontier
  // needs rising rows on every port, so a finished row waits behind an older one.
  always @(*) begin
    send = {UPD_RATE{1'b0}};
    send_ctx = {(UPD_RATE * CTX_W) {1'b0}};
    if (UPD_RATE == 1) begin
      send[0] = oldest_done & port_room[0];
      send_ctx[0+:CTX_W] = oldest_ctx;
    end else if (port_turn_reg) begin
      send[UPD_RATE-1] = oldest_done & port_room[UPD_RATE-1];
      send_ctx[(UPD_RATE-1)*CTX_W+:CTX_W] = oldest_ctx;
      send[0] = send[UPD_RATE-1] & second_done & port_room[0];
      send_ctx[0+:CTX_W] = second_ctx;
    end else begin
      send[0] = oldest_done & port_room[0];
      send_ctx[0+:CTX_W] = oldest_ctx;
      send[UPD_RATE-1] = send[0] & second_done & port_room[UPD_RATE-1];
      send_ctx[(UPD_RATE-1)*CTX_W+:CTX_W] = second_ctx;
    end
  end

  assign age_pop = {1'b0, send[0]} + {1'b0, send[UPD_RATE-1] & (UPD_RATE > 1)};

  // Queue new contexts at the tail, retire sent ones from the head
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      age_head_reg  <= {CTX_W{1'b0}};
      age_tail_reg  <= {CTX_W{1'b0}};
      age_count_reg <= {CTX_CNT_W{1'b0}};
      port_turn_reg <= 1'b0;
    end else begin
      age_head_reg <= age_head_reg + {{(CTX_W - 2) {1'b0}}, age_pop};
      age_tail_reg <= age_tail_reg + {{(CTX_W - 2) {1'b0}}, take};
      age_count_reg <= age_count_reg + {{(CTX_CNT_W - 2) {1'b0}}, take} -
          {{(CTX_CNT_W - 2) {1'b0}}, age_pop};
      if (token_launch) begin
        port_turn_reg <= 1'b0;
      end else if (UPD_RATE > 1 && age_pop == 2'd1) begin
        port_turn_reg <= ~port_turn_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (new_first) begin
      age_ctx_reg[age_tail_reg] <= free_first;
    end
    if (new_second) begin
      age_ctx_reg[age_tail_next] <= free_second;
    end
  end

endmodule
