// Bound checker of mw_sync: q is RESET_VALUE after a reset cycle and d
// delayed by exactly two clocks once out of reset.

module mw_sync_chk #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  a_reset_value :
  assert property (@(posedge clk) !rst_n |=> q == RESET_VALUE)
  else $error("mw_sync_chk %m: q %h after reset, expected %h", q, RESET_VALUE);
  a_two_flops :
  assert property (@(posedge clk) rst_n && $past(rst_n) && $past(rst_n, 2) |-> q == $past(d, 2))
  else $error("mw_sync_chk %m: q is not d delayed by two clocks");

endmodule

bind mw_sync mw_sync_chk #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_mw_sync_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (d),
    .q    (q)
);
