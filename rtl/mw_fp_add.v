// Floating-point adder

`include "mw_defs.vh"

module mw_fp_add (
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
  localparam EXT_W = SIG_W + 3;
  localparam SUM_W = EXT_W + 1;
  localparam ALIGN_W = SIG_W + 63;
  localparam SHIFT_W = 6;
  localparam COUNT_W = 7;
  localparam NORM_EXP_W = 12;
  localparam PAD_W = 64 - EXT_W;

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
  wire             a_inf;
  wire             a_nan;
  wire             b_sign;
  wire [EXP_W-1:0] b_exp;
  wire [SIG_W-1:0] b_sig;
  wire             b_inf;
  wire             b_nan;

  /* verilator lint_off PINCONNECTEMPTY */
  mw_fp_unpack u_unpack_a (
      .prec       (in_prec_reg),
      .value      (in_a_reg),
      .sign       (a_sign),
      .exponent   (a_exp),
      .significand(a_sig),
      .is_zero    (),
      .is_inf     (a_inf),
      .is_nan     (a_nan)
  );

  mw_fp_unpack u_unpack_b (
      .prec       (in_prec_reg),
      .value      (in_b_reg),
      .sign       (b_sign),
      .exponent   (b_exp),
      .significand(b_sig),
      .is_zero    (),
      .is_inf     (b_inf),
      .is_nan     (b_nan)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Order operands by exponent
  wire             b_larger;
  wire [EXP_W-1:0] diff_ab;
  wire [EXP_W-1:0] diff_ba;

  assign b_larger = b_exp > a_exp;
  assign diff_ab  = a_exp - b_exp;
  assign diff_ba  = b_exp - a_exp;

  reg             swap_valid_reg;
  reg             swap_prec_reg;
  reg             swap_big_sign_reg;
  reg             swap_small_sign_reg;
  reg [EXP_W-1:0] swap_exp_reg;
  reg [EXP_W-1:0] swap_diff_reg;
  reg [SIG_W-1:0] swap_big_sig_reg;
  reg [SIG_W-1:0] swap_small_sig_reg;
  reg             swap_nan_reg;
  reg             swap_inf_reg;
  reg             swap_inf_sign_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      swap_valid_reg <= 1'b0;
    end else begin
      swap_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      swap_prec_reg <= in_prec_reg;
      swap_big_sign_reg <= b_larger ? b_sign : a_sign;
      swap_small_sign_reg <= b_larger ? a_sign : b_sign;
      swap_exp_reg <= b_larger ? b_exp : a_exp;
      swap_diff_reg <= b_larger ? diff_ba : diff_ab;
      swap_big_sig_reg <= b_larger ? b_sig : a_sig;
      swap_small_sig_reg <= b_larger ? a_sig : b_sig;
      swap_nan_reg <= a_nan | b_nan | (a_inf & b_inf & (a_sign ^ b_sign));
      swap_inf_reg <= a_inf | b_inf;
      swap_inf_sign_reg <= a_inf ? a_sign : b_sign;
    end
  end

  // Align the smaller operand
  wire [SHIFT_W-1:0] shift_amount;
  wire [ALIGN_W-1:0] shifted;
  wire [  EXT_W-1:0] aligned;
  wire               same_exp;
  wire               reorder;

  assign shift_amount = |swap_diff_reg[EXP_W-1:SHIFT_W] ? {SHIFT_W{1'b1}} :
      swap_diff_reg[SHIFT_W-1:0];
  assign shifted = {swap_small_sig_reg, {(ALIGN_W - SIG_W) {1'b0}}} >> shift_amount;
  assign aligned = {shifted[ALIGN_W-1-:EXT_W-1], |shifted[ALIGN_W-EXT_W:0]};

  // Equal exponents can still leave the second operand larger
  assign same_exp = ~|swap_diff_reg;
  assign reorder = same_exp & (swap_small_sig_reg > swap_big_sig_reg);

  reg             align_valid_reg;
  reg             align_prec_reg;
  reg             align_sign_reg;
  reg             align_subtract_reg;
  reg [EXP_W-1:0] align_exp_reg;
  reg [EXT_W-1:0] align_x_reg;
  reg [EXT_W-1:0] align_y_reg;
  reg             align_nan_reg;
  reg             align_inf_reg;
  reg             align_inf_sign_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      align_valid_reg <= 1'b0;
    end else begin
      align_valid_reg <= swap_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (swap_valid_reg) begin
      align_prec_reg <= swap_prec_reg;
      align_sign_reg <= reorder ? swap_small_sign_reg : swap_big_sign_reg;
      align_subtract_reg <= swap_big_sign_reg ^ swap_small_sign_reg;
      align_exp_reg <= swap_exp_reg;
      align_x_reg <= reorder ? {swap_small_sig_reg, 3'b000} : {swap_big_sig_reg, 3'b000};
      align_y_reg <= reorder ? {swap_big_sig_reg, 3'b000} : aligned;
      align_nan_reg <= swap_nan_reg;
      align_inf_reg <= swap_inf_reg;
      align_inf_sign_reg <= swap_inf_sign_reg;
    end
  end

  // Add or subtract magnitudes
  wire [SUM_W-1:0] magnitude;
  wire [EXP_W-1:0] lead_limit;
  wire [EXT_W-1:0] limit_mask;

  assign magnitude = align_subtract_reg ? {1'b0, align_x_reg} - {1'b0, align_y_reg} :
      {1'b0, align_x_reg} + {1'b0, align_y_reg};

  // A marker bit at the subnormal boundary caps the leading-zero count, so the
  // normalizing shift never takes the exponent below its minimum
  assign lead_limit = align_exp_reg - {{(EXP_W - 1) {1'b0}}, 1'b1};
  assign limit_mask = (lead_limit < EXT_W) ? ({1'b1, {(EXT_W - 1) {1'b0}}} >> lead_limit) :
      {EXT_W{1'b0}};

  reg             sum_valid_reg;
  reg             sum_prec_reg;
  reg             sum_sign_reg;
  reg             sum_subtract_reg;
  reg [EXP_W-1:0] sum_exp_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [EXT_W-1:0] sum_limit_reg;
  reg             sum_nan_reg;
  reg             sum_inf_reg;
  reg             sum_inf_sign_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= align_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (align_valid_reg) begin
      sum_prec_reg <= align_prec_reg;
      sum_sign_reg <= align_sign_reg;
      sum_subtract_reg <= align_subtract_reg;
      sum_exp_reg <= align_exp_reg;
      sum_reg <= magnitude;
      sum_limit_reg <= limit_mask;
      sum_nan_reg <= align_nan_reg;
      sum_inf_reg <= align_inf_reg;
      sum_inf_sign_reg <= align_inf_sign_reg;
    end
  end

  // Count leading zeros and normalize
  wire                  carry;
  wire [   COUNT_W-1:0] lead_count;
  wire [NORM_EXP_W-1:0] norm_exp;
  wire [     EXT_W-1:0] normalized;
  wire                  exact_zero;

  assign carry = sum_reg[SUM_W-1];

  mw_fp_lzc #(
      .WIDTH_LOG(6)
  ) u_lzc (
      .value({sum_reg[EXT_W-1:0] | sum_limit_reg, {PAD_W{1'b1}}}),
      .count(lead_count)
  );

  assign norm_exp = carry ? {1'b0, sum_exp_reg} + 1'b1 : {1'b0, sum_exp_reg} - {5'd0, lead_count};
  assign exact_zero = ~|sum_reg;

  // Shift left by the capped count, or right by one on a carry out
  assign normalized = carry ? {sum_reg[SUM_W-1:2], sum_reg[1] | sum_reg[0]} :
      sum_reg[EXT_W-1:0] << lead_count[SHIFT_W-1:0];

  reg                  norm_valid_reg;
  reg                  norm_prec_reg;
  reg                  norm_sign_reg;
  reg [NORM_EXP_W-1:0] norm_exp_reg;
  reg [     EXT_W-1:0] norm_reg;
  reg                  norm_nan_reg;
  reg                  norm_inf_reg;
  reg                  norm_inf_sign_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= sum_valid_reg;
    end
  end

  // An exact zero is +0 unless both operands were -0
  always @(posedge clk) begin
    if (sum_valid_reg) begin
      norm_prec_reg <= sum_prec_reg;
      norm_sign_reg <= exact_zero ? sum_sign_reg & ~sum_subtract_reg : sum_sign_reg;
      norm_exp_reg <= norm_exp;
      norm_reg <= normalized;
      norm_nan_reg <= sum_nan_reg;
      norm_inf_reg <= sum_inf_reg;
      norm_inf_sign_reg <= sum_inf_sign_reg;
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
      (norm_prec_reg ? {32'd0, norm_inf_sign_reg, 8'hFF, 23'd0} :
                       {norm_inf_sign_reg, 11'h7FF, 52'd0});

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
