// Floating-point round and pack

`include "mw_defs.vh"

module mw_fp_round (
    input  wire                prec,
    input  wire                sign,
    input  wire [        11:0] exponent,
    input  wire [        55:0] normalized,
    output wire [`MW_FP_W-1:0] result
);
  localparam BODY_W = 63;
  localparam B32_BODY_W = 31;
  localparam B64_EXP_MAX = 12'd2047;
  localparam B32_EXP_MAX = 12'd255;

  wire              hidden;
  wire              lsb;
  wire              guard;
  wire              sticky;
  wire              round_up;
  wire              overflow;
  wire [      10:0] field;
  wire [BODY_W-1:0] body;
  wire [BODY_W-1:0] rounded;

  // Pick the rounding position
  assign hidden = normalized[55];
  assign lsb = prec ? normalized[32] : normalized[3];
  assign guard = prec ? normalized[31] : normalized[2];
  assign sticky = prec ? |normalized[30:0] : |normalized[1:0];
  assign round_up = guard & (sticky | lsb);

  // A carry out of the fraction steps the exponent field, which also turns a
  // rounded-up subnormal into the smallest normal and the largest finite into
  // infinity
  assign field = hidden ? exponent[10:0] : 11'd0;
  assign body = prec ? {{(BODY_W - B32_BODY_W) {1'b0}}, field[7:0], normalized[54:32]} :
      {field[10:0], normalized[54:3]};
  assign rounded = body + {{(BODY_W - 1) {1'b0}}, round_up};

  // Pack
  assign overflow = exponent >= (prec ? B32_EXP_MAX : B64_EXP_MAX);
  assign result = prec ?
      {32'd0, sign, overflow ? {8'hFF, 23'd0} : rounded[B32_BODY_W-1:0]} :
      {sign, overflow ? {11'h7FF, 52'd0} : rounded};

endmodule
