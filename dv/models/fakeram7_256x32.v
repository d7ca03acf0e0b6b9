// Simulation model of the ASAP7 platform macro fakeram7_256x32 (256 words x 32 bits,
// single port), written from the platform pin list. Not for synthesis.
// Registered read: rd_out takes the addressed word one cycle after a cycle
// with ce_in & !we_in. After a write (no write-through) or a cycle with ce_in
// low, rd_out is X.

module fakeram7_256x32 (
    output reg  [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  reg [31:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {32{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= {32{1'bx}};
    end
  end

endmodule
