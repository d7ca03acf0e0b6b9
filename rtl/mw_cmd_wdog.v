// Mweru-SpMV transfer watchdog

`include "mw_defs.vh"

module mw_cmd_wdog #(
    parameter WATCHES = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [       31:0] timeout,
    input  wire [WATCHES-1:0] watch,
    input  wire [WATCHES-1:0] step,
    output wire [WATCHES-1:0] expired
);

  wire enabled = (timeout != 32'd0);

  genvar index;
  generate
    for (index = 0; index < WATCHES; index = index + 1) begin : g_watch
      reg [31:0] count_reg;

      // Restart on progress and outside the watch, and stop at the top
      always @(posedge clk) begin
        if (!rst_n || !watch[index] || step[index]) begin
          count_reg <= 32'd0;
        end else if (count_reg != 32'hFFFF_FFFF) begin
          count_reg <= count_reg + 1'b1;
        end
      end

      assign expired[index] = enabled && watch[index] && (count_reg >= timeout);
    end
  endgenerate

endmodule
