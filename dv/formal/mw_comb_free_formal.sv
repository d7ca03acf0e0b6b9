// Combiner context free list proof

module mw_comb_free_formal #(
    parameter int CONTEXTS = 5,
    parameter int RETIRES  = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic [                         1:0] take,
    input logic [                 RETIRES-1:0] retire_valid,
    input logic [RETIRES*$clog2(CONTEXTS)-1:0] retire_ctx
);

  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int CNT_W = $clog2(CONTEXTS + 1);

  logic [CNT_W-1:0] count;
  logic [CTX_W-1:0] first;
  logic [CTX_W-1:0] second;

  mw_comb_free #(
      .CONTEXTS(CONTEXTS),
      .RETIRES (RETIRES)
  ) u_free (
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

  // Start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Mark the contexts handed out and not yet retired
  logic [CONTEXTS-1:0] held;
  logic [CONTEXTS-1:0] taken;
  logic [CONTEXTS-1:0] retired;

  always_comb begin
    taken   = '0;
    retired = '0;
    if (take != 2'd0) taken[first] = 1'b1;
    if (take == 2'd2) taken[second] = 1'b1;
    for (int port = 0; port < RETIRES; port++) begin
      if (retire_valid[port]) retired[retire_ctx[port*CTX_W+:CTX_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) held <= '0;
    else held <= (held & ~retired) | taken;
  end

  // Take only what is free and retire only what is held
  always_comb begin
    if (initial_cycle) assume (!rst_n);
    assume (take != 2'd3);
    assume (32'(take) <= 32'(count));
    for (int port = 0; port < RETIRES; port++) begin
      if (retire_valid[port]) begin
        assume (32'(retire_ctx[port*CTX_W+:CTX_W]) < CONTEXTS);
        assume (held[retire_ctx[port*CTX_W+:CTX_W]]);
        for (int other = 0; other < port; other++) begin
          assume (!retire_valid[other] ||
                  retire_ctx[other*CTX_W+:CTX_W] != retire_ctx[port*CTX_W+:CTX_W]);
        end
      end
    end
  end

  // Check that no context is handed out twice and none is lost
  always_comb begin
    if (rst_n && !flush) begin
      a_first_free : assert (take == 2'd0 || (32'(first) < CONTEXTS && !held[first]));
      a_second_free :
      assert (take != 2'd2 || (32'(second) < CONTEXTS && !held[second] && second != first));
    end
    if (rst_n) begin
      a_none_lost : assert (32'(count) + 32'($countones(held)) == CONTEXTS);
    end
  end

endmodule
