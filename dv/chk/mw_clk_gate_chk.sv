// Bound checker of mw_clk_gate. Sampled on both clock edges, so it is free of
// races between clk and gclk: gclk is low through every low phase of clk, and
// through each high phase it equals en || test_en as sampled at that rising
// edge (the value the latch closed on).

module mw_clk_gate_chk (
    input logic clk,
    input logic en,
    input logic test_en,
    input logic gclk
);

  logic en_q;
  always @(posedge clk) en_q <= en || test_en;

  a_low_phase :
  assert property (@(posedge clk) !gclk)
  else $error("mw_clk_gate_chk %m: gclk high while clk low");
  a_high_phase :
  assert property (@(negedge clk) gclk == en_q)
  else $error("mw_clk_gate_chk %m: gclk %b while the enable was %b", gclk, en_q);

endmodule

bind mw_clk_gate mw_clk_gate_chk u_mw_clk_gate_chk (
    .clk    (clk),
    .en     (en),
    .test_en(test_en),
    .gclk   (gclk)
);
