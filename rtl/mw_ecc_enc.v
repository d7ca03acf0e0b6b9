// SECDED encoder

module mw_ecc_enc #(
    parameter DATA_W = 64
) (
    input  wire [DATA_W-1:0] data,
    output wire [       7:0] check
);

  `include "mw_ecc_code.vh"

  localparam [895:0] COLUMNS = mw_ecc_columns(0);

  generate
    if (DATA_W < 1 || DATA_W > 112) begin : g_unsupported_width
      $fatal(1, "mw_ecc_enc: DATA_W must be 1 to 112");
    end
  endgenerate

  genvar row;
  genvar column;

  // Parity of the data bits whose column has this row set
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_row
      wire [DATA_W-1:0] mask;
      for (column = 0; column < DATA_W; column = column + 1) begin : g_column
        localparam [7:0] CODE = COLUMNS[column*8+:8];
        assign mask[column] = CODE[row];
      end
      assign check[row] = ^(data & mask);
    end
  endgenerate

endmodule
