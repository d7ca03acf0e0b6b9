// y buffer bank

`include "mw_defs.vh"

module mw_ybuf_bank #(
    parameter ROWS = 2048,
    parameter SLICE_ROWS = 256,
    parameter TAG_W = 8,
    parameter ROW_W = $clog2(ROWS),
    parameter SLICES = ROWS / SLICE_ROWS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       en,
    input  wire                       we,
    input  wire                       all,
    input  wire [          ROW_W-1:0] row,
    input  wire [`MW_ECC_W+TAG_W-1:0] wdata,
    input  wire [          TAG_W-1:0] tag,
    input  wire [         SLICES-1:0] sleep,
    output reg                        out_valid,
    output reg  [          ROW_W-1:0] out_row,
    output reg  [       `MW_FP_W-1:0] out_data,
    output reg                        out_used,
    output reg                        out_corrected,
    output reg                        out_failed
);

  localparam FP_W = `MW_FP_W;
  localparam ECC_W = `MW_ECC_W;
  localparam CODE_W = FP_W + TAG_W;
  localparam WIDTH = ECC_W + TAG_W;

  wire             read_valid;
  wire [ROW_W-1:0] read_row;
  wire [WIDTH-1:0] word;

  mw_ram_stack #(
      .WIDTH     (WIDTH),
      .ROWS      (ROWS),
      .SLICE_ROWS(SLICE_ROWS)
  ) u_stack (
      .clk       (clk),
      .rst_n     (rst_n),
      .en        (en),
      .we        (we),
      .all       (all),
      .row       (row),
      .wdata     (wdata),
      .sleep     (sleep),
      .read_valid(read_valid),
      .read_row  (read_row),
      .rdata     (word)
  );

  // Check the sum and its tag as the word leaves the macro
  wire [CODE_W-1:0] fixed;
  wire              corrected;
  wire              uncorrectable;
  wire              tag_match = (fixed[FP_W+:TAG_W] == tag);

  mw_ecc_dec #(
      .DATA_W(CODE_W)
  ) u_dec (
      .data         ({word[ECC_W+:TAG_W], word[FP_W-1:0]}),
      .check        (word[ECC_W-1:FP_W]),
      .data_out     (fixed),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= read_valid;
    end
  end

  // A word of an earlier row tile is not used, so its correction is not counted
  // An uncorrectable word fails whatever its tag reads, since the tag may be
  // one of the flipped bits.
  always @(posedge clk) begin
    if (read_valid) begin
      out_row       <= read_row;
      out_data      <= fixed[FP_W-1:0];
      out_used      <= tag_match && !uncorrectable;
      out_corrected <= tag_match && corrected;
      out_failed    <= uncorrectable;
    end
  end

endmodule
