// Simulation model of the ASAP7 platform macro fakeregfile_32x46 (32 words x 46 bits,
// one read and one write port), written from the pin list of the platform LEF
// and Liberty files. Not for synthesis. wmask_in is taken as active-high
// (a 1 writes the bit). Registered read: rdata_out takes the addressed word
// one cycle after a cycle with ren_in; a read and a write of the same word in
// one cycle return the old word. With ren_in low, rdata_out becomes X.

module fakeregfile_32x46 (
    output reg  [45:0] rdata_out,
    input  wire [ 4:0] raddr_in,
    input  wire        ren_in,
    input  wire [45:0] wdata_in,
    input  wire [ 4:0] waddr_in,
    input  wire        wen_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  reg [45:0] mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= {46{1'bx}};
  end

endmodule
