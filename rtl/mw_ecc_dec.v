// SECDED decoder

module mw_ecc_dec #(
    parameter DATA_W = 64
) (
    input  wire [DATA_W-1:0] data,
    input  wire [       7:0] check,
    output wire [DATA_W-1:0] data_out,
    output wire              corrected,
    output wire              uncorrectable
);

  `include "mw_ecc_code.vh"

  localparam [895:0] COLUMNS = mw_ecc_columns(0);

  wire [7:0] recomputed;
  wire [7:0] syndrome = recomputed ^ check;
  wire [DATA_W-1:0] flip;
  wire odd = ^syndrome;
  wire check_bit = (syndrome != 8'h00) && ((syndrome & (syndrome - 8'h01)) == 8'h00);

  mw_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(recomputed)
  );

  genvar column;

  // Match the syndrome against every data column
  generate
    for (column = 0; column < DATA_W; column = column + 1) begin : g_column
      localparam [7:0] CODE = COLUMNS[column*8+:8];
      assign flip[column] = (syndrome == CODE);
    end
  endgenerate

  // An odd syndrome that names no bit comes from three or more flips
  assign data_out = data ^ flip;
  assign corrected = odd && ((flip != {DATA_W{1'b0}}) || check_bit);
  assign uncorrectable = (syndrome != 8'h00) && !corrected;

endmodule
