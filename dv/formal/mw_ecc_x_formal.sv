// x word SECDED proof

`include "mw_defs.vh"

module mw_ecc_x_formal (
    input logic clk
);

  localparam int WORD_W = `MW_ECC_W;

  // Hold the stimulus for the whole trace
  // Registers without a reset start at any value in the proof, so each
  // of these is an arbitrary constant.
  logic [`MW_FP_W-1:0] value;
  logic [         1:0] flips;
  logic [         6:0] position0;
  logic [         6:0] position1;

  always_ff @(posedge clk) begin
    value     <= value;
    flips     <= flips;
    position0 <= position0;
    position1 <= position1;
  end

  always_comb begin
    assume (flips <= 2'd2);
    assume (32'(position0) < WORD_W && 32'(position1) < WORD_W);
    assume (flips < 2'd2 || position0 != position1);
  end

  // Leave reset after the first cycle, then write and read row 0 in turn
  // From the fourth cycle the state repeats every two cycles, so a bounded
  // check of eight cycles reaches every state.
  logic started = 1'b0;
  logic write_phase = 1'b1;
  logic [1:0] read_stage;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    write_phase <= !write_phase;
    if (!started) read_stage <= '0;
    else read_stage <= {read_stage[0], !write_phase};
  end

  // Encode and flip the word
  logic [`MW_ECC_CHECK_W-1:0] check;
  logic [         WORD_W-1:0] mask;

  mw_ecc_enc u_enc (
      .data (value),
      .check(check)
  );

  always_comb begin
    mask = '0;
    if (flips >= 2'd1) mask[position0] = 1'b1;
    if (flips >= 2'd2) mask[position1] = 1'b1;
  end

  // Store the word in an x bank and check it as it leaves
  logic [  WORD_W-1:0] rdata;
  logic [         0:0] rrow;
  logic [`MW_FP_W-1:0] data_out;
  logic                corrected;
  logic                uncorrectable;

  mw_xbuf_bank #(
      .WIDTH     (WORD_W),
      .ROWS      (2),
      .SLICE_ROWS(2)
  ) u_bank (
      .clk      (clk),
      .rst_n    (started),
      .read_en  (!write_phase),
      .read_row (1'b0),
      .write_en (write_phase),
      .write_row(1'b0),
      .wdata    ({check, value} ^ mask),
      .sleep    (1'b0),
      .rdata    (rdata),
      .rrow     (rrow)
  );

  mw_ecc_dec u_dec (
      .data         (rdata[`MW_FP_W-1:0]),
      .check        (rdata[WORD_W-1:`MW_FP_W]),
      .data_out     (data_out),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Check every outcome
  always_comb begin
    if (started && read_stage[1]) begin
      a_row : assert (rrow == 1'b0);
      if (flips == 2'd0) begin
        a_clean : assert (data_out == value && !corrected && !uncorrectable);
      end
      if (flips == 2'd1) begin
        a_single : assert (data_out == value && corrected && !uncorrectable);
      end
      if (flips == 2'd2) begin
        a_double : assert (uncorrectable && !corrected);
      end
    end
  end

endmodule
