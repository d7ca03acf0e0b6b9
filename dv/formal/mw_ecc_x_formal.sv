// x word SECDED proof

module mw_ecc_x_formal (
    input logic [63:0] value,
    input logic [ 1:0] flips,
    input logic [ 6:0] position0,
    input logic [ 6:0] position1
);

  logic [ 7:0] check;
  logic [71:0] mask;
  logic [71:0] word;
  logic [63:0] data_out;
  logic        corrected;
  logic        uncorrectable;

  // Encode, flip and decode
  mw_ecc_enc u_enc (
      .data (value),
      .check(check)
  );

  always_comb begin
    mask = '0;
    if (flips >= 2'd1) mask[position0] = 1'b1;
    if (flips >= 2'd2) mask[position1] = 1'b1;
  end

  assign word = {check, value} ^ mask;

  mw_ecc_dec u_dec (
      .data         (word[63:0]),
      .check        (word[71:64]),
      .data_out     (data_out),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Limit the flips to distinct bits of the word
  always_comb begin
    assume (flips <= 2'd2);
    assume (position0 < 7'd72 && position1 < 7'd72);
    assume (flips < 2'd2 || position0 != position1);
  end

  // Check every outcome
  always_comb begin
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

endmodule
