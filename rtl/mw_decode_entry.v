// Decoder per-lane entry check

`include "mw_defs.vh"

module mw_decode_entry #(
    parameter SUM_W = 21
) (
    input  wire [`MW_STR_W*`MW_STR_WIN-1:0] entries,
    input  wire [        `MW_STR_WIN_W-1:0] popped,
    input  wire                             nonzero,
    input  wire                             leave,
    input  wire                             last,
    input  wire                             fmt,
    input  wire [            `MW_LEN_W-1:0] width,
    input  wire [            `MW_CNT_W-1:0] nnz_left,
    output reg  [                SUM_W-1:0] rows_before,
    output wire [                SUM_W-1:0] rows_total,
    output wire                             has_entry,
    output wire                             last_full,
    output wire [            `MW_LEN_W-1:0] length,
    output wire                             cont,
    output reg                              error,
    output wire [            `MW_CNT_W-1:0] nnz_left_next
);

  localparam WIN = `MW_STR_WIN;
  localparam WIN_W = `MW_STR_WIN_W;
  localparam STR_W = `MW_STR_W;
  localparam LEN_W = `MW_LEN_W;
  localparam CNT_W = `MW_CNT_W;
  localparam RUN_W = `MW_SE_RUN_W;

  wire    [WIN_W-1:0] zero_count = popped - {{(WIN_W - 1) {1'b0}}, nonzero};
  wire    [WIN_W-1:0] nonzero_position = popped - 1'b1;
  wire    [STR_W-1:0] nonzero_entry = entries[nonzero_position*STR_W+:STR_W];
  wire                row_start = nonzero && !cont;
  wire    [CNT_W-1:0] length_wide = {{(CNT_W - LEN_W) {1'b0}}, length};

  /* verilator lint_off UNUSEDSIGNAL */
  reg     [STR_W-1:0] entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [SUM_W-1:0] entry_rows;
  reg                 zero_error;
  reg                 length_error;
  integer             j;

  assign length = nonzero_entry[`MW_SE_LEN];
  assign cont = nonzero_entry[`MW_SE_CONT];
  assign has_entry = (popped != {WIN_W{1'b0}});
  assign last_full = nonzero && (length == `MW_BLOCK_LEN);
  assign rows_total = rows_before + {{(SUM_W - 1) {1'b0}}, row_start};
  assign nnz_left_next = nonzero ? nnz_left - length_wide : nnz_left;

  // Sum the rows of the leading zero-type entries
  always @(*) begin
    rows_before = {SUM_W{1'b0}};
    zero_error  = 1'b0;
    for (j = 0; j < WIN; j = j + 1) begin
      entry = entries[j*STR_W+:STR_W];
      if (entry[`MW_SE_CONT]) begin
        entry_rows = {{(SUM_W - RUN_W) {1'b0}}, entry[`MW_SE_RUN]};
      end else begin
        entry_rows = {{(SUM_W - 1) {1'b0}}, 1'b1};
      end
      if (j[WIN_W-1:0] < zero_count) begin
        rows_before = rows_before + entry_rows;
        if (entry[`MW_SE_CONT] && (entry[`MW_SE_RUN] == {RUN_W{1'b0}})) begin
          zero_error = 1'b1;
        end
      end
    end
  end

  // Check the nonzero-length entry against the format
  always @(*) begin
    length_error = 1'b0;
    if (nonzero) begin
      if (fmt == `MW_FMT_BLOCK) begin
        if (length > `MW_BLOCK_LEN) length_error = 1'b1;
        if (cont && (length == {LEN_W{1'b0}})) length_error = 1'b1;
        if (cont && (zero_count != {WIN_W{1'b0}})) length_error = 1'b1;
      end else begin
        if (cont) length_error = 1'b1;
        if (length > width) length_error = 1'b1;
      end
    end
  end

  // Check the lane nonzero count
  always @(*) begin
    error = zero_error || length_error;
    if (nonzero && (length_wide > nnz_left)) error = 1'b1;
    if (nonzero && last && (length_wide != nnz_left)) error = 1'b1;
    if (leave && (nnz_left != {CNT_W{1'b0}})) error = 1'b1;
  end

endmodule
