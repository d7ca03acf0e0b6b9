// Simulation model of the ASAP7 platform macro fakeram7_2048x39 (2048 words x 39 bits,
// single port), written from the platform pin list. Not for synthesis.
// Registered read: rd_out takes the addressed word one cycle after a cycle
// with ce_in & !we_in. After a write (no write-through) or a cycle with ce_in
// low, rd_out is X.

module fakeram7_2048x39 (
    output reg  [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  reg [38:0] mem[0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {39{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= {39{1'bx}};
    end
  end

endmodule
