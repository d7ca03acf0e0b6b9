// Hsiao code columns

// Build the check-bit columns of up to 112 data bits, bit j in bits 8j+7:8j:
// the 56 weight-3 bytes in increasing order, then the 56 weight-5 bytes in
// increasing order. A code of DATA_W data bits uses the first DATA_W columns,
// so the 64-bit code takes the first 8 weight-5 bytes and the 72-bit code
// the first 16. Every column has odd weight and differs from every other and
// from the unit columns of the check bits, so a single error gives an odd
// syndrome that names its bit and a double error gives a nonzero even one.
function [895:0] mw_ecc_columns;
  input integer unused;
  integer value;
  integer weight;
  integer bit_index;
  integer found3;
  integer found5;
  begin
    mw_ecc_columns = {896{1'b0}};
    found3 = 0;
    found5 = 0;
    for (value = 0; value < 256; value = value + 1) begin
      weight = unused - unused;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        weight = weight + ((value >> bit_index) & 1);
      end
      if (weight == 3) begin
        mw_ecc_columns[found3*8+:8] = value[7:0];
        found3 = found3 + 1;
      end else if (weight == 5) begin
        mw_ecc_columns[(found5+56)*8+:8] = value[7:0];
        found5 = found5 + 1;
      end
    end
  end
endfunction
