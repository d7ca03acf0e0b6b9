// Combiner lane input

`include "mw_defs.vh"

module mw_comb_lane #(
    parameter VALUE_DEPTH  = 8,
    parameter TICKET_DEPTH = 32,
    parameter WINDOW       = 4,
    parameter CTX_W        = 6,
    parameter CNT_W        = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        s_upd_valid,
    output wire                        s_upd_ready,
    input  wire [        `MW_FP_W-1:0] s_upd_data,
    input  wire [       `MW_ROW_W-1:0] s_upd_row,
    input  wire                        s_upd_tile_end,
    input  wire                        ticket_push,
    output wire                        ticket_room,
    input  wire [           CTX_W-1:0] ticket_ctx,
    input  wire [           CNT_W-1:0] ticket_pos,
    output wire                        tile_end_head,
    input  wire                        tile_end_pop,
    input  wire                        remove,
    input  wire [  $clog2(WINDOW)-1:0] remove_slot,
    output wire [          WINDOW-1:0] entry_valid,
    output wire [    WINDOW*CTX_W-1:0] entry_ctx,
    output wire [    WINDOW*CNT_W-1:0] entry_pos,
    output wire [WINDOW*`MW_ROW_W-1:0] entry_row,
    output wire [ WINDOW*`MW_FP_W-1:0] entry_data,
    output wire                        held
);
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam VALUE_W = FP_W + ROW_W + 1;
  localparam TICKET_W = CTX_W + CNT_W;
  localparam VALUE_CNT_W = $clog2(VALUE_DEPTH + 1);
  localparam TICKET_CNT_W = $clog2(TICKET_DEPTH + 1);
  localparam COUNT_W = $clog2(WINDOW + 1);
  localparam [COUNT_W-1:0] FULL = WINDOW;

  integer                   e;

  // Segment sums and tile ends in lane order
  wire                      value_valid;
  wire                      value_pop;
  wire    [    VALUE_W-1:0] value_head;
  wire    [VALUE_CNT_W-1:0] value_count;
  wire                      pair;

  mw_fifo #(
      .WIDTH(VALUE_W),
      .DEPTH(VALUE_DEPTH)
  ) u_value (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_upd_valid),
      .s_ready(s_upd_ready),
      .s_data ({s_upd_tile_end, s_upd_row, s_upd_data}),
      .m_valid(value_valid),
      .m_ready(value_pop),
      .m_data (value_head),
      .count  (value_count),
      .flush  (flush)
  );

  assign tile_end_head = value_valid & value_head[VALUE_W-1];
  assign value_pop = pair | tile_end_pop;

  // Tickets in lane order
  wire                    ticket_valid;
  wire [    TICKET_W-1:0] ticket_head;
  wire [TICKET_CNT_W-1:0] ticket_count;

  mw_fifo #(
      .WIDTH(TICKET_W),
      .DEPTH(TICKET_DEPTH)
  ) u_ticket (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ticket_push),
      .s_ready(ticket_room),
      .s_data ({ticket_ctx, ticket_pos}),
      .m_valid(ticket_valid),
      .m_ready(pair),
      .m_data (ticket_head),
      .count  (ticket_count),
      .flush  (flush)
  );

  // Window of paired segments
  reg  [COUNT_W-1:0] count_reg;
  reg  [  CTX_W-1:0] ctx_reg   [0:WINDOW-1];
  reg  [  CNT_W-1:0] pos_reg   [0:WINDOW-1];
  reg  [  ROW_W-1:0] row_reg   [0:WINDOW-1];
  reg  [   FP_W-1:0] data_reg  [0:WINDOW-1];
  wire [COUNT_W-1:0] kept;

  // Pair the next segment sum with its ticket while there is room
  assign pair = value_valid & ~value_head[VALUE_W-1] & ticket_valid & (count_reg != FULL) & ~flush;
  assign kept = count_reg - {{(COUNT_W - 1) {1'b0}}, remove};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= kept + {{(COUNT_W - 1) {1'b0}}, pair};
    end
  end

  // Close the gap of a removed entry, moving only occupied entries, then append the new one
  reg [WINDOW-1:0] shift_load;
  reg [WINDOW-1:0] append_load;

  always @(*) begin
    for (e = 0; e < WINDOW; e = e + 1) begin
      shift_load[e]  = remove && (e >= remove_slot) && (e + 1 < count_reg);
      append_load[e] = pair && (kept == e[COUNT_W-1:0]);
    end
  end

  // Reset the tags, because the pick logic reads them for empty entries too
  always @(posedge clk) begin
    for (e = 0; e < WINDOW; e = e + 1) begin
      if (!rst_n) begin
        ctx_reg[e] <= {CTX_W{1'b0}};
        pos_reg[e] <= {CNT_W{1'b0}};
      end else begin
        if (shift_load[e]) begin
          ctx_reg[e] <= ctx_reg[e+1];
          pos_reg[e] <= pos_reg[e+1];
        end
        if (append_load[e]) begin
          ctx_reg[e] <= ticket_head[CNT_W+:CTX_W];
          pos_reg[e] <= ticket_head[CNT_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < WINDOW; e = e + 1) begin
      if (shift_load[e]) begin
        row_reg[e]  <= row_reg[e+1];
        data_reg[e] <= data_reg[e+1];
      end
      if (append_load[e]) begin
        row_reg[e]  <= value_head[FP_W+:ROW_W];
        data_reg[e] <= value_head[FP_W-1:0];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < WINDOW; g = g + 1) begin : g_entry
      assign entry_valid[g] = (g < count_reg);
      assign entry_ctx[g*CTX_W+:CTX_W] = ctx_reg[g];
      assign entry_pos[g*CNT_W+:CNT_W] = pos_reg[g];
      assign entry_row[g*ROW_W+:ROW_W] = row_reg[g];
      assign entry_data[g*FP_W+:FP_W] = data_reg[g];
    end
  endgenerate

  assign held = (value_count != {VALUE_CNT_W{1'b0}}) | (ticket_count != {TICKET_CNT_W{1'b0}}) |
      (count_reg != {COUNT_W{1'b0}});

endmodule
