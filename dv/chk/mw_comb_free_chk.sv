// Combiner context free list checker

module mw_comb_free_chk #(
    parameter int CONTEXTS = 48,
    parameter int RETIRES  = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic [      $clog2(CONTEXTS+1)-1:0] count,
    input logic [        $clog2(CONTEXTS)-1:0] first,
    input logic [        $clog2(CONTEXTS)-1:0] second,
    input logic [                         1:0] take,
    input logic [                 RETIRES-1:0] retire_valid,
    input logic [RETIRES*$clog2(CONTEXTS)-1:0] retire_ctx
);

  localparam int CTX_W = $clog2(CONTEXTS);

  // Mark the contexts handed out and not yet retired
  logic [CONTEXTS-1:0] held;
  logic [CONTEXTS-1:0] taken;
  logic [CONTEXTS-1:0] retired;
  logic                retire_clash;

  always_comb begin
    taken = '0;
    retired = '0;
    retire_clash = 1'b0;
    if (take != 2'd0) taken[first] = 1'b1;
    if (take == 2'd2) taken[second] = 1'b1;
    for (int port = 0; port < RETIRES; port++) begin
      if (retire_valid[port]) begin
        if (retired[retire_ctx[port*CTX_W+:CTX_W]]) retire_clash = 1'b1;
        retired[retire_ctx[port*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) held <= '0;
    else held <= (held & ~retired) | taken;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Check the combiner side
  a_take_room :
  assert property (take != 2'd3 && 32'(take) <= 32'(count))
  else $error("mw_comb_free_chk %m: take %0d with %0d free", take, count);
  a_retire_held :
  assert property ((retired & ~held) == '0)
  else $error("mw_comb_free_chk %m: retired contexts %h were not handed out", retired & ~held);
  a_retire_once :
  assert property (!retire_clash)
  else $error("mw_comb_free_chk %m: one context retired twice in a cycle");

  // Check that no context is handed out twice and none is lost
  a_first_free :
  assert property (take != 2'd0 |-> 32'(first) < CONTEXTS && !held[first])
  else $error("mw_comb_free_chk %m: context %0d handed out twice", first);
  a_second_free :
  assert property (take == 2'd2 |-> 32'(second) < CONTEXTS && !held[second] && second != first)
  else $error("mw_comb_free_chk %m: context %0d handed out twice", second);
  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'($countones(
      held
  )) == CONTEXTS)
  else $error("mw_comb_free_chk %m: %0d free and %0d held", count, $countones(held));

endmodule

bind mw_comb_free mw_comb_free_chk #(
    .CONTEXTS(CONTEXTS),
    .RETIRES (RETIRES)
) u_mw_comb_free_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .count       (count),
    .first       (first),
    .second      (second),
    .take        (take),
    .retire_valid(retire_valid),
    .retire_ctx  (retire_ctx)
);
