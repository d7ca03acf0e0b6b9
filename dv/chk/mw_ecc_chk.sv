// SECDED checker

`include "mw_defs.vh"

module mw_ecc_chk #(
    parameter int WIDTH = 72
) (
    input logic             clk,
    input logic             rst_n,
    input logic             en,
    input logic             we,
    input logic [WIDTH-1:0] wdata
);

  localparam int CHECK_W = `MW_ECC_CHECK_W;
  localparam int FP_W = `MW_FP_W;
  localparam int DATA_W = WIDTH - CHECK_W;

  // Draw two distinct bit positions of the stored word at every write
  // Take both modulo the width and the second as an offset from the first,
  // so that they are distinct even in the random state before the first write.
  int unsigned draw;
  int unsigned offset;
  int unsigned position0;
  int unsigned position1;

  always_ff @(posedge clk) begin
    if (en && we) begin
      draw   <= $urandom_range(WIDTH - 1);
      offset <= $urandom_range(WIDTH - 2);
    end
  end

  assign position0 = draw % WIDTH;
  assign position1 = (position0 + 1 + offset % (WIDTH - 1)) % WIDTH;

  logic [WIDTH-1:0] word;
  logic [WIDTH-1:0] single_word;
  logic [WIDTH-1:0] double_word;

  always_comb begin
    word = wdata;
    single_word = word;
    single_word[position0] = !word[position0];
    double_word = single_word;
    double_word[position1] = !word[position1];
  end

  // Split a stored word into its coded data and check bits
  // The check bits sit above the 64-bit value, and any bits above them (the
  // y word's row tile tag) are coded data too.
  function automatic logic [DATA_W-1:0] data_of(logic [WIDTH-1:0] stored);
    logic [DATA_W-1:0] data;
    data = '0;
    data[FP_W-1:0] = stored[FP_W-1:0];
    for (int i = FP_W; i < DATA_W; i++) data[i] = stored[i+CHECK_W];
    return data;
  endfunction

  // Decode the written word as it is and with one and two flips
  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_uncorrectable;
  logic [DATA_W-1:0] double_data;
  logic              double_corrected;
  logic              double_uncorrectable;

  mw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_clean (
      .data         (data_of(word)),
      .check        (word[FP_W+:CHECK_W]),
      .data_out     (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  mw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_single (
      .data         (data_of(single_word)),
      .check        (single_word[FP_W+:CHECK_W]),
      .data_out     (single_data),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  mw_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_double (
      .data         (data_of(double_word)),
      .check        (double_word[FP_W+:CHECK_W]),
      .data_out     (double_data),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  logic code_write;

  // Skip the words written with an injected flip
  assign code_write = en && we && !clean_corrected && !clean_uncorrectable;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check every outcome on the written words
  a_clean :
  assert property (code_write |-> clean_data == data_of(word))
  else $error("mw_ecc_chk %m: clean word %h decoded as %h", word, clean_data);
  a_single :
  assert property (code_write |->
      single_corrected && !single_uncorrectable && single_data == data_of(word))
  else $error("mw_ecc_chk %m: flip of bit %0d in %h not corrected", position0, word);
  a_double :
  assert property (code_write |-> double_uncorrectable && !double_corrected)
  else
    $error(
        "mw_ecc_chk %m: flips of bits %0d and %0d in %h not detected", position0, position1, word
    );

  c_code_write :
  cover property (code_write);

endmodule

// Check the write of each half of an x bank, the only write twice with one half
bind mw_xbuf_bank mw_ecc_chk #(
    .WIDTH(WIDTH)
) u_mw_ecc_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (write_en[0]),
    .we   (write_en[0]),
    .wdata(wdata[WIDTH-1:0])
);

bind mw_xbuf_bank mw_ecc_chk #(
    .WIDTH(WIDTH)
) u_mw_ecc_chk_upper (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (write_en[HALVES-1]),
    .we   (write_en[HALVES-1]),
    .wdata(wdata[HALVES*WIDTH-1-:WIDTH])
);

bind mw_ybuf_bank mw_ecc_chk #(
    .WIDTH(WIDTH)
) u_mw_ecc_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .wdata(wdata)
);
