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

  integer             i;

  reg     [CTX_W-1:0] id_reg       [0:CONTEXTS-1];
  reg     [CTX_W-1:0] head_reg;
  reg     [CTX_W-1:0] tail_reg;
  reg     [CNT_W-1:0] count_reg;

  // Ring positions one and two places on
  wire    [  CTX_W:0] head_sum_one;
  wire    [  CTX_W:0] head_sum_two;
  wire    [  CTX_W:0] tail_sum_one;
  wire    [  CTX_W:0] tail_sum_two;
  wire    [CTX_W-1:0] head_one;
  wire    [CTX_W-1:0] head_two;
  wire    [CTX_W-1:0] tail_one;
  wire    [CTX_W-1:0] tail_two;

  assign head_sum_one = {1'b0, head_reg} + 1'b1;
  assign head_sum_two = {1'b0, head_reg} + {{(CTX_W - 1) {1'b0}}, 2'd2};
  assign tail_sum_one = {1'b0, tail_reg} + 1'b1;
  assign tail_sum_two = {1'b0, tail_reg} + {{(CTX_W - 1) {1'b0}}, 2'd2};
  assign head_one = (head_sum_one >= LIMIT) ? head_sum_one[CTX_W-1:0] - LIMIT[CTX_W-1:0] :
      head_sum_one[CTX_W-1:0];
  assign head_two = (head_sum_two >= LIMIT) ? head_sum_two[CTX_W-1:0] - LIMIT[CTX_W-1:0] :
      head_sum_two[CTX_W-1:0];
  assign tail_one = (tail_sum_one >= LIMIT) ? tail_sum_one[CTX_W-1:0] - LIMIT[CTX_W-1:0] :
      tail_sum_one[CTX_W-1:0];
  assign tail_two = (tail_sum_two >= LIMIT) ? tail_sum_two[CTX_W-1:0] - LIMIT[CTX_W-1:0] :
      tail_sum_two[CTX_W-1:0];

  assign count = count_reg;
  assign first = id_reg[head_reg];
  assign second = id_reg[head_one];

  // Place up to two retired contexts at the tail in port order
  wire       retire_first;
  wire       retire_second;
  wire [1:0] pushed;

  assign retire_first = retire_valid[0];
  assign retire_second = (RETIRES > 1) ? retire_valid[RETIRES-1] : 1'b0;
  assign pushed = {1'b0, retire_first} + {1'b0, retire_second};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        id_reg[i] <= i[CTX_W-1:0];
      end
      head_reg  <= {CTX_W{1'b0}};
      tail_reg  <= {CTX_W{1'b0}};
      count_reg <= LIMIT[CNT_W-1:0];
    end else begin
      if (retire_first) begin
        id_reg[tail_reg] <= retire_ctx[0+:CTX_W];
      end
      if (retire_second) begin
        id_reg[retire_first?tail_one : tail_reg] <= retire_ctx[(RETIRES-1)*CTX_W+:CTX_W];
      end
      case (pushed)
        2'd1: tail_reg <= tail_one;
        2'd2: tail_reg <= tail_two;
        default: ;
      endcase
      case (take)
        2'd1: head_reg <= head_one;
        2'd2: head_reg <= head_two;
        default: ;
      endcase
      count_reg <= count_reg + {{(CNT_W - 2) {1'b0}}, pushed} - {{(CNT_W - 2) {1'b0}}, take};
    end
  end

endmodule
