// Mweru-SpMV two-flop synchronizer for asynchronous level inputs. Each bit is
// synchronized on its own, so a multi-bit d must be a set of independent
// levels (or Gray coded). q resets to RESET_VALUE.

module mw_sync #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  (* async_reg = "true" *)reg [WIDTH-1:0] meta;
  (* async_reg = "true" *)reg [WIDTH-1:0] sync;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta <= RESET_VALUE;
      sync <= RESET_VALUE;
    end else begin
      meta <= d;
      sync <= meta;
    end
  end

  assign q = sync;

endmodule
