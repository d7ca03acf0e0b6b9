// y buffer bank

`include "mw_defs.vh"

module mw_ybuf_bank #(
    parameter ROWS = 2048,
    parameter SLICE_ROWS = 256,
    parameter TAG_W = 8,
    parameter ROW_W = $clog2(ROWS)
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     en,
    input  wire                     we,
    input  wire                     all,
    input  wire [        ROW_W-1:0] row,
    input  wire [`MW_ECC_W+TAG_W:0] wdata,
    input  wire [        TAG_W-1:0] tag,
    output reg                      out_valid,
    output reg  [        ROW_W-1:0] out_row,
    output reg  [     `MW_FP_W-1:0] out_data,
    output reg                      out_used,
    output reg                      out_corrected,
    output reg                      out_failed
);

  localparam FP_W = `MW_FP_W;
  localparam ECC_W = `MW_ECC_W;
  localparam WIDTH = ECC_W + TAG_W + 1;
  localparam SLICES = ROWS / SLICE_ROWS;
  localparam SLICE_ROW_W = $clog2(SLICE_ROWS);
  localparam SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  wire [SLICES*WIDTH-1:0] slice_rdata;
  wire [     SLICE_W-1:0] slice_sel;
  reg  [     SLICE_W-1:0] read_slice_reg;
  reg                     read_valid_reg;
  reg  [       ROW_W-1:0] read_row_reg;

  generate
    if (SLICES > 1) begin : g_sel
      assign slice_sel = row[ROW_W-1:SLICE_ROW_W];
    end else begin : g_one
      assign slice_sel = 1'b0;
    end
  endgenerate

  // Stack slices in depth
  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      mw_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(SLICE_ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (en && (all || (slice_sel == s))),
          .we   (we),
          .addr (row[SLICE_ROW_W-1:0]),
          .wdata(wdata),
          .rdata(slice_rdata[s*WIDTH+:WIDTH]),
          .sleep(1'b0)
      );
    end
  endgenerate

  // Track the read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= en && !we;
    end
  end

  always @(posedge clk) begin
    if (en && !we) begin
      read_slice_reg <= slice_sel;
      read_row_reg   <= row;
    end
  end

  // Check the word as it leaves the macro
  wire [WIDTH-1:0] word = slice_rdata[read_slice_reg*WIDTH+:WIDTH];
  wire [ FP_W-1:0] fixed;
  wire             corrected;
  wire             uncorrectable;
  wire             tag_match = (word[ECC_W+:TAG_W] == tag);
  wire             tag_bad = ^word[ECC_W+:TAG_W+1];

  mw_ecc_dec u_dec (
      .data         (word[FP_W-1:0]),
      .check        (word[ECC_W-1:FP_W]),
      .data_out     (fixed),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= read_valid_reg;
    end
  end

  // A word of an earlier row tile is not used, so its check result is dropped
  always @(posedge clk) begin
    if (read_valid_reg) begin
      out_row       <= read_row_reg;
      out_data      <= fixed;
      out_used      <= tag_match && !tag_bad;
      out_corrected <= tag_match && !tag_bad && corrected;
      out_failed    <= tag_bad || (tag_match && uncorrectable);
    end
  end

endmodule
