// Row context free list

module mw_comb_free #(
    parameter CONTEXTS = 48,
    parameter RETIRES  = 2
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                flush,
    output wire [      $clog2(CONTEXTS+1)-1:0] count,
    output wire [        $clog2(CONTEXTS)-1:0] first,
    output wire [        $clog2(CONTEXTS)-1:0] second,
    input  wire [                         1:0] take,
    input  wire [                 RETIRES-1:0] retire_valid,
    input  wire [RETIRES*$clog2(CONTEXTS)-1:0] retire_ctx
);
  localparam CTX_W = $clog2(CONTEXTS);
  localparam CNT_W = $clog2(CONTEXTS + 1);
  localparam [CTX_W:0] LIMIT = CONTEXTS;

  integer i;

  reg [CTX_W-1:0] id_reg[0:CONTEXTS-1];
  reg [CTX_W-1:0] head_reg;
  reg [CTX_W-1:0] tail_reg;
  reg [CNT_W-1:0] count_reg;

  // Advance a pointer around the ring
  function [CTX_W-1:0] wrap;
    input [CTX_W-1:0] pointer;
    input [1:0] step;
    reg [CTX_W:0] sum;
    begin
      sum  = {1'b0, pointer} + {{(CTX_W - 1) {1'b0}}, step};
      wrap = (sum >= LIMIT) ? (sum[CTX_W-1:0] - LIMIT[CTX_W-1:0]) : sum[CTX_W-1:0];
    end
  endfunction

  assign count  = count_reg;
  assign first  = id_reg[head_reg];
  assign second = id_reg[wrap(head_reg, 2'd1)];

  // Place retired contexts at the tail in port order
  reg [CTX_W-1:0] slot_pointer[0:RETIRES-1];
  reg [      1:0] pushed;

  always @(*) begin
    pushed = 2'd0;
    for (i = 0; i < RETIRES; i = i + 1) begin
      slot_pointer[i] = wrap(tail_reg, pushed);
      pushed = pushed + {1'b0, retire_valid[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        id_reg[i] <= i[CTX_W-1:0];
      end
      head_reg  <= {CTX_W{1'b0}};
      tail_reg  <= {CTX_W{1'b0}};
      count_reg <= LIMIT[CNT_W-1:0];
    end else begin
      for (i = 0; i < RETIRES; i = i + 1) begin
        if (retire_valid[i]) begin
          id_reg[slot_pointer[i]] <= retire_ctx[i*CTX_W+:CTX_W];
        end
      end
      tail_reg  <= wrap(tail_reg, pushed);
      head_reg  <= wrap(head_reg, take);
      count_reg <= count_reg + {{(CNT_W - 2) {1'b0}}, pushed} - {{(CNT_W - 2) {1'b0}}, take};
    end
  end

endmodule
