// Floating-point multiplier

`include "mw_defs.vh"

module mw_fp_mul (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    input  wire                prec,
    input  wire [`MW_FP_W-1:0] a,
    input  wire [`MW_FP_W-1:0] b,
    output wire                out_valid,
    output wire [`MW_FP_W-1:0] out_data
);
  localparam EXP_W = 11;
  localparam SIG_W = 53;
  localparam LIMB_W = 14;
  localparam LIMBS = 4;
  localparam PART_W = 2 * LIMB_W;
  localparam PARTS = LIMBS * LIMBS;
  localparam PROD_W = 2 * SIG_W;
  localparam WIDE_W = PROD_W + 6;
  localparam SCALE_W = 13;
  localparam NORM_EXP_W = 12;
  localparam COUNT_W = 8;
  localparam AMOUNT_W = 7;
  localparam RIGHT_MAX = 63;
  localparam NORM_W = 56;
  localparam STICKY_W = PROD_W - NORM_W + 1;
  localparam PAD_W = 128 - PROD_W;
  localparam B64_BIAS = 1023;
  localparam B32_BIAS = 127;

  // Operand registers
  reg                in_valid_reg;
  reg                in_prec_reg;
  reg [`MW_FP_W-1:0] in_a_reg;
  reg [`MW_FP_W-1:0] in_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      in_prec_reg <= prec;
      in_a_reg <= a;
      in_b_reg <= b;
    end
  end

  // Unpack
  wire             a_sign;
  wire [EXP_W-1:0] a_exp;
  wire [SIG_W-1:0] a_sig;
  wire             a_zero;
  wire             a_inf;
  wire             a_nan;
  wire             b_sign;
  wire [EXP_W-1:0] b_exp;
  wire [SIG_W-1:0] b_sig;
  wire             b_zero;
  wire             b_inf;
  wire             b_nan;

  mw_fp_unpack u_unpack_a (
      .prec       (in_prec_reg),
      .value      (in_a_reg),
      .sign       (a_sign),
      .exponent   (a_exp),
      .significand(a_sig),
      .is_zero    (a_zero),
      .is_inf     (a_inf),
      .is_nan     (a_nan)
  );

  mw_fp_unpack u_unpack_b (
      .prec       (in_prec_reg),
      .value      (in_b_reg),
      .sign       (b_sign),
      .exponent   (b_exp),
      .significand(b_sig),
      .is_zero    (b_zero),
      .is_inf     (b_inf),
      .is_nan     (b_nan)
  );

  // Form limb partial products
  wire [LIMBS*LIMB_W-1:0] a_limbs;
  wire [LIMBS*LIMB_W-1:0] b_limbs;
  wire [PARTS*PART_W-1:0] parts;
  wire [     SCALE_W-1:0] scale;

  assign a_limbs = {{(LIMBS * LIMB_W - SIG_W) {1'b0}}, a_sig};
  assign b_limbs = {{(LIMBS * LIMB_W - SIG_W) {1'b0}}, b_sig};

  genvar i;
  genvar j;
  generate
    for (i = 0; i < LIMBS; i = i + 1) begin : g_a_limb
      for (j = 0; j < LIMBS; j = j + 1) begin : g_b_limb
        assign parts[(i*LIMBS+j)*PART_W+:PART_W] =
            a_limbs[i*LIMB_W+:LIMB_W] * b_limbs[j*LIMB_W+:LIMB_W];
      end
    end
  endgenerate

  // Product exponent when the product MSB lands on the top bit
  assign scale = {2'b00, a_exp} + {2'b00, b_exp} + 1'b1 -
      (in_prec_reg ? B32_BIAS[SCALE_W-1:0] : B64_BIAS[SCALE_W-1:0]);

  reg                    part_valid_reg;
  reg                    part_prec_reg;
  reg                    part_sign_reg;
  reg [     SCALE_W-1:0] part_scale_reg;
  reg [PARTS*PART_W-1:0] part_reg;
  reg                    part_nan_reg;
  reg                    part_inf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      part_prec_reg <= in_prec_reg;
      part_sign_reg <= a_sign ^ b_sign;
      part_scale_reg <= scale;
      part_reg <= parts;
      part_nan_reg <= a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
      part_inf_reg <= a_inf | b_inf;
    end
  end

  // Pack non-overlapping partial products into rows
  /* verilator lint_off UNUSEDSIGNAL */
  // Row bits at and above 2^106 are always zero
  wire [WIDE_W-1:0] even_row0;
  wire [WIDE_W-1:0] even_row1;
  wire [WIDE_W-1:0] even_row2;
  wire [WIDE_W-1:0] odd_row0;
  wire [WIDE_W-1:0] odd_row1;
  wire [WIDE_W-1:0] odd_row2;
  wire [WIDE_W-1:0] odd_row3;
  /* verilator lint_on UNUSEDSIGNAL */

  `define MW_FP_MUL_PART(ai, bi) part_reg[((ai)*LIMBS+(bi))*PART_W+:PART_W]

  assign even_row0 = {
    `MW_FP_MUL_PART(3, 3), `MW_FP_MUL_PART(1, 3), `MW_FP_MUL_PART(0, 2), `MW_FP_MUL_PART(0, 0)
  };
  assign even_row1 = {{PART_W{1'b0}}, `MW_FP_MUL_PART(2, 2), `MW_FP_MUL_PART(1, 1), {PART_W{1'b0}}};
  assign even_row2 = {{PART_W{1'b0}}, `MW_FP_MUL_PART(3, 1), `MW_FP_MUL_PART(2, 0), {PART_W{1'b0}}};
  assign odd_row0 = {
    {(WIDE_W - 4 * PART_W + LIMB_W) {1'b0}},
    `MW_FP_MUL_PART(2, 3),
    `MW_FP_MUL_PART(0, 3),
    `MW_FP_MUL_PART(0, 1),
    {LIMB_W{1'b0}}
  };
  assign odd_row1 = {
    {(WIDE_W - 4 * PART_W + LIMB_W) {1'b0}},
    `MW_FP_MUL_PART(3, 2),
    `MW_FP_MUL_PART(1, 2),
    `MW_FP_MUL_PART(1, 0),
    {LIMB_W{1'b0}}
  };
  assign odd_row2 = {
    {(WIDE_W - 3 * PART_W + LIMB_W) {1'b0}}, `MW_FP_MUL_PART(2, 1), {(PART_W + LIMB_W) {1'b0}}
  };
  assign odd_row3 = {
    {(WIDE_W - 3 * PART_W + LIMB_W) {1'b0}}, `MW_FP_MUL_PART(3, 0), {(PART_W + LIMB_W) {1'b0}}
  };

  `undef MW_FP_MUL_PART

  // Compress seven rows to two with carry-save adders
  wire [PROD_W-1:0] level1_sum0;
  wire [PROD_W-1:0] level1_carry0;
  wire [PROD_W-1:0] level1_sum1;
  wire [PROD_W-1:0] level1_carry1;
  wire [PROD_W-1:0] level2_sum;
  wire [PROD_W-1:0] level2_carry;
  wire [PROD_W-1:0] level3_sum;
  wire [PROD_W-1:0] level3_carry;
  wire [PROD_W-1:0] level4_sum;
  wire [PROD_W-1:0] level4_carry;

  mw_fp_csa #(
      .WIDTH(PROD_W)
  ) u_csa1_even (
      .x    (even_row0[PROD_W-1:0]),
      .y    (even_row1[PROD_W-1:0]),
      .z    (even_row2[PROD_W-1:0]),
      .sum  (level1_sum0),
      .carry(level1_carry0)
  );

  mw_fp_csa #(
      .WIDTH(PROD_W)
  ) u_csa1_odd (
      .x    (odd_row0[PROD_W-1:0]),
      .y    (odd_row1[PROD_W-1:0]),
      .z    (odd_row2[PROD_W-1:0]),
      .sum  (level1_sum1),
      .carry(level1_carry1)
  );

  mw_fp_csa #(
      .WIDTH(PROD_W)
  ) u_csa2 (
      .x    (level1_sum0),
      .y    (level1_carry0),
      .z    (level1_sum1),
      .sum  (level2_sum),
      .carry(level2_carry)
  );

  mw_fp_csa #(
      .WIDTH(PROD_W)
  ) u_csa3 (
      .x    (level2_sum),
      .y    (level2_carry),
      .z    (level1_carry1),
      .sum  (level3_sum),
      .carry(level3_carry)
  );

  mw_fp_csa #(
      .WIDTH(PROD_W)
  ) u_csa4 (
      .x    (level3_sum),
      .y    (level3_carry),
      .z    (odd_row3[PROD_W-1:0]),
      .sum  (level4_sum),
      .carry(level4_carry)
  );

  reg               tree_valid_reg;
  reg               tree_prec_reg;
  reg               tree_sign_reg;
  reg [SCALE_W-1:0] tree_scale_reg;
  reg [ PROD_W-1:0] tree_sum_reg;
  reg [ PROD_W-1:0] tree_carry_reg;
  reg               tree_nan_reg;
  reg               tree_inf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tree_valid_reg <= 1'b0;
    end else begin
      tree_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (part_valid_reg) begin
      tree_prec_reg  <= part_prec_reg;
      tree_sign_reg  <= part_sign_reg;
      tree_scale_reg <= part_scale_reg;
      tree_sum_reg   <= level4_sum;
      tree_carry_reg <= level4_carry;
      tree_nan_reg   <= part_nan_reg;
      tree_inf_reg   <= part_inf_reg;
    end
  end

  // Resolve the product
  wire [  PROD_W-1:0] product;
  wire                scale_positive;
  wire [ SCALE_W-1:0] lead_limit;
  wire [  PROD_W-1:0] limit_mask;
  wire [ SCALE_W-1:0] right_full;
  wire [AMOUNT_W-1:0] right_amount;
  wire [  PROD_W-1:0] right_mask;

  // The product modulo 2^106 is exact because it never reaches 2^106
  assign product = tree_sum_reg + tree_carry_reg;

  // A marker bit at the subnormal boundary caps the leading-zero count
  assign scale_positive = ~tree_scale_reg[SCALE_W-1] & |tree_scale_reg;
  assign lead_limit = tree_scale_reg - 1'b1;
  assign limit_mask = (scale_positive & (lead_limit < PROD_W)) ?
      ({1'b1, {(PROD_W - 1) {1'b0}}} >> lead_limit) : {PROD_W{1'b0}};

  // A scale at or below zero shifts right into the subnormal range
  assign right_full = {{(SCALE_W - 1) {1'b0}}, 1'b1} - tree_scale_reg;
  assign right_amount = (right_full > RIGHT_MAX) ? RIGHT_MAX[AMOUNT_W-1:0] :
      right_full[AMOUNT_W-1:0];
  assign right_mask = ~({PROD_W{1'b1}} << right_amount);

  reg                  prod_valid_reg;
  reg                  prod_prec_reg;
  reg                  prod_sign_reg;
  reg [NORM_EXP_W-1:0] prod_scale_reg;
  reg                  prod_positive_reg;
  reg [  AMOUNT_W-1:0] prod_right_reg;
  reg [    PROD_W-1:0] prod_right_mask_reg;
  reg [    PROD_W-1:0] prod_reg;
  reg [    PROD_W-1:0] prod_limit_reg;
  reg                  prod_nan_reg;
  reg                  prod_inf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= tree_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tree_valid_reg) begin
      prod_prec_reg <= tree_prec_reg;
      prod_sign_reg <= tree_sign_reg;
      prod_scale_reg <= tree_scale_reg[NORM_EXP_W-1:0];
      prod_positive_reg <= scale_positive;
      prod_right_reg <= right_amount;
      prod_right_mask_reg <= right_mask;
      prod_reg <= product;
      prod_limit_reg <= limit_mask;
      prod_nan_reg <= tree_nan_reg;
      prod_inf_reg <= tree_inf_reg;
    end
  end

  // Count leading zeros and normalize
  wire [   COUNT_W-1:0] lead_count;
  wire [NORM_EXP_W-1:0] norm_exp;
  wire [    PROD_W-1:0] left_shifted;
  wire [    PROD_W-1:0] right_shifted;
  wire                  right_lost;
  wire [    PROD_W-1:0] shifted;
  wire [    NORM_W-1:0] normalized;

  mw_fp_lzc #(
      .WIDTH_LOG(7)
  ) u_lzc (
      .value({prod_reg | prod_limit_reg, {PAD_W{1'b1}}}),
      .count(lead_count)
  );

  assign norm_exp = prod_positive_reg ? prod_scale_reg - {4'd0, lead_count} :
      {{(NORM_EXP_W - 1) {1'b0}}, 1'b1};

  // The right shift depends only on the scale, so it runs beside the count
  assign left_shifted = prod_reg << lead_count;
  assign right_shifted = prod_reg >> prod_right_reg;
  assign right_lost = ~prod_positive_reg & |(prod_reg & prod_right_mask_reg);
  assign shifted = prod_positive_reg ? left_shifted : right_shifted;
  assign normalized = {shifted[PROD_W-1-:NORM_W-1], |shifted[STICKY_W-1:0] | right_lost};

  reg                  norm_valid_reg;
  reg                  norm_prec_reg;
  reg                  norm_sign_reg;
  reg [NORM_EXP_W-1:0] norm_exp_reg;
  reg [    NORM_W-1:0] norm_reg;
  reg                  norm_nan_reg;
  reg                  norm_inf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (prod_valid_reg) begin
      norm_prec_reg <= prod_prec_reg;
      norm_sign_reg <= prod_sign_reg;
      norm_exp_reg <= norm_exp;
      norm_reg <= normalized;
      norm_nan_reg <= prod_nan_reg;
      norm_inf_reg <= prod_inf_reg;
    end
  end

  // Round
  wire [`MW_FP_W-1:0] rounded;
  wire [`MW_FP_W-1:0] special;

  mw_fp_round u_round (
      .prec      (norm_prec_reg),
      .sign      (norm_sign_reg),
      .exponent  (norm_exp_reg),
      .normalized(norm_reg),
      .result    (rounded)
  );

  assign special = norm_nan_reg ?
      (norm_prec_reg ? {32'd0, `MW_NAN_B32} : `MW_NAN_B64) :
      (norm_prec_reg ? {32'd0, norm_sign_reg, 8'hFF, 23'd0} : {norm_sign_reg, 11'h7FF, 52'd0});

  reg                out_valid_reg;
  reg [`MW_FP_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= norm_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (norm_valid_reg) begin
      out_data_reg <= (norm_nan_reg | norm_inf_reg) ? special : rounded;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;

endmodule
