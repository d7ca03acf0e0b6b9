// Floating-point operand unpack

`include "mw_defs.vh"

module mw_fp_unpack (
    input  wire                prec,
    input  wire [`MW_FP_W-1:0] value,
    output wire                sign,
    output wire [        10:0] exponent,
    output wire [        52:0] significand,
    output wire                is_zero,
    output wire                is_inf,
    output wire                is_nan
);
  localparam EXP_W = 11;
  localparam FRAC_W = 52;
  localparam B32_EXP_W = 8;
  localparam B32_FRAC_W = 23;
  localparam B32_PAD_W = FRAC_W - B32_FRAC_W;

  wire [ EXP_W-1:0] field;
  wire [FRAC_W-1:0] fraction;
  wire              field_max;
  wire              field_zero;
  wire              fraction_zero;

  // Select fields by precision
  assign sign = prec ? value[31] : value[63];
  assign field = prec ? {{(EXP_W - B32_EXP_W) {1'b0}}, value[30:23]} : value[62:52];
  assign fraction = prec ? {value[B32_FRAC_W-1:0], {B32_PAD_W{1'b0}}} : value[FRAC_W-1:0];
  assign field_max = prec ? &value[30:23] : &value[62:52];

  // Classify
  assign field_zero = ~|field;
  assign fraction_zero = ~|fraction;
  assign is_zero = field_zero & fraction_zero;
  assign is_inf = field_max & fraction_zero;
  assign is_nan = field_max & ~fraction_zero;

  // Subnormals take the minimum exponent and no hidden bit
  assign exponent = field_zero ? {{(EXP_W - 1) {1'b0}}, 1'b1} : field;
  assign significand = {~field_zero, fraction};

endmodule
