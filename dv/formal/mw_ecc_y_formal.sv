// y word SECDED proof

`include "mw_defs.vh"

module mw_ecc_y_formal #(
    parameter int FLIP_LIMIT = 80
) (
    input logic clk
);

  localparam int TAG_W = 8;
  localparam int WORD_W = `MW_ECC_W + TAG_W;

  // Hold the stimulus for the whole trace
  // Registers without a reset start at any value in the proof, so each
  // of these is an arbitrary constant.
  logic [`MW_FP_W-1:0] value;
  logic [   TAG_W-1:0] tag_write;
  logic [   TAG_W-1:0] tag_read;
  logic [         1:0] flips;
  logic [         6:0] position0;
  logic [         6:0] position1;

  always_ff @(posedge clk) begin
    value     <= value;
    tag_write <= tag_write;
    tag_read  <= tag_read;
    flips     <= flips;
    position0 <= position0;
    position1 <= position1;
  end

  always_comb begin
    assume (flips <= 2'd2);
    assume (32'(position0) < FLIP_LIMIT && 32'(position1) < FLIP_LIMIT);
    assume (flips < 2'd2 || position0 != position1);
  end

  // Leave reset after the first cycle, then write and read row 0 in turn
  logic started = 1'b0;
  logic write_phase = 1'b1;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    write_phase <= !write_phase;
  end

  // y word code
  // The y buffer encodes inline, so these lines follow the write path of
  // mw_ybuf_store: one code over the sum and its tag.
  logic [`MW_ECC_CHECK_W-1:0] check;
  logic [         WORD_W-1:0] word;
  logic [         WORD_W-1:0] mask;

  mw_ecc_enc #(
      .DATA_W(`MW_FP_W + TAG_W)
  ) u_enc (
      .data ({tag_write, value}),
      .check(check)
  );

  assign word = {tag_write, check, value};

  always_comb begin
    mask = '0;
    if (flips >= 2'd1) mask[position0] = 1'b1;
    if (flips >= 2'd2) mask[position1] = 1'b1;
  end

  // Store and check the word in a y bank
  logic                out_valid;
  logic [         0:0] out_row;
  logic [`MW_FP_W-1:0] out_data;
  logic                out_used;
  logic                out_corrected;
  logic                out_failed;

  mw_ybuf_bank #(
      .ROWS      (2),
      .SLICE_ROWS(2),
      .TAG_W     (TAG_W)
  ) u_bank (
      .clk          (clk),
      .rst_n        (started),
      .en           (1'b1),
      .we           (write_phase),
      .all          (1'b0),
      .row          (1'b0),
      .wdata        (word ^ mask),
      .tag          (tag_read),
      .sleep        (1'b0),
      .out_valid    (out_valid),
      .out_row      (out_row),
      .out_data     (out_data),
      .out_used     (out_used),
      .out_corrected(out_corrected),
      .out_failed   (out_failed)
  );

  // Check every read
  // A word of the current row tile must come back right or be failed, and a
  // word of an earlier row tile must never be used.
  logic current;
  assign current = (tag_write == tag_read);

  always_comb begin
    if (started && out_valid) begin
      a_row : assert (out_row == 1'b0);
      if (flips == 2'd0 && current) begin
        a_clean : assert (out_used && !out_corrected && !out_failed && out_data == value);
      end
      if (flips == 2'd0 && !current) begin
        a_clean_old : assert (!out_used && !out_corrected && !out_failed);
      end
      if (flips == 2'd1 && current) begin
        a_single : assert (out_used && out_corrected && !out_failed && out_data == value);
      end
      if (flips == 2'd1 && !current) begin
        a_single_old : assert (!out_used && !out_failed);
      end
      if (flips == 2'd2 && current) begin
        a_double : assert (out_failed);
      end
      if (flips == 2'd2 && !current) begin
        a_double_old : assert (!out_used || out_failed);
      end
    end
  end

endmodule
