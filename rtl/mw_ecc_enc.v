// SECDED encoder

module mw_ecc_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);

  `include "mw_ecc_code.vh"

  localparam [511:0] COLUMNS = mw_ecc_columns(0);

  genvar row;
  genvar column;

  // Parity of the data bits whose column has this row set
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_row
      wire [63:0] mask;
      for (column = 0; column < 64; column = column + 1) begin : g_column
        localparam [7:0] CODE = COLUMNS[column*8+:8];
        assign mask[column] = CODE[row];
      end
      assign check[row] = ^(data & mask);
    end
  endgenerate

endmodule
