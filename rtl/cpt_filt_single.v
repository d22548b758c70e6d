module cpt_filt_single (
    clk,
    acc_en,
    acc_start,
    texel,
    weight,
    single
);

  // most shared definitions are unused here
  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TERMS = CPT_TEXELS;
  localparam FP32_W = 32;
  localparam SIG_W = 24;
  localparam EXP_W = 8;
  localparam MANT_W = 23;
  localparam SHIFT_W = 8;
  // the weight is split so that each multiply fits its stage, and both halves are
  // aligned and summed as separate terms of the carry-save tree
  localparam LOW_W = 17;
  localparam HIGH_W = CPT_CWT_W - LOW_W;
  localparam LOW_PRODUCT_W = SIG_W + LOW_W;
  localparam HIGH_PRODUCT_W = SIG_W + HIGH_W;
  localparam PRODUCT_W = SIG_W + CPT_CWT_W;
  // the sum is kept in units of 2^-149 (fp32 lsb at the lowest normal exponent) times
  // the weight lsb, and because the weights of a lane sum to at most one and no texel
  // reaches 2^128 it stays below 2^309, so 311 bits are exact
  localparam ACC_W = 311;
  localparam MAG_W = ACC_W - 1;
  localparam COUNT_W = 5;
  localparam HALF_ACC_W = 156;
  // a leading one below bit 54 is under 2^-127 and flushes to zero even after rounding
  localparam NORM_MAX = 255;
  localparam [FP32_W-1:0] SINGLE_NAN = 32'h7fc00000;
  localparam [FP32_W-2:0] SINGLE_INF = 31'h7f800000;

  input clk;
  input acc_en;
  input acc_start;
  input [TERMS*FP32_W-1:0] texel;
  input [TERMS*CPT_CWT_W-1:0] weight;
  output [FP32_W-1:0] single;

  genvar term;
  integer i;

  // significand times weight halves, specials kept aside
  wire [TERMS*LOW_PRODUCT_W-1:0] low_product_s0;
  wire [TERMS*HIGH_PRODUCT_W-1:0] high_product_s0;
  wire [TERMS*SHIFT_W-1:0] shift_s0;
  wire [TERMS-1:0] negative_s0;
  wire [TERMS-1:0] nan_s0;
  wire [TERMS-1:0] pinf_s0;
  wire [TERMS-1:0] ninf_s0;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [FP32_W-1:0] value = texel[term*FP32_W+:FP32_W];
      wire [CPT_CWT_W-1:0] term_weight = weight[term*CPT_CWT_W+:CPT_CWT_W];
      wire [EXP_W-1:0] exponent = value[FP32_W-2-:EXP_W];
      wire special = &exponent;
      wire subnormal = exponent == {EXP_W{1'b0}};
      wire live = |term_weight;
      wire infinite = special & live & ~|value[MANT_W-1:0];
      wire [SIG_W-1:0] significand = (special | subnormal) ? {SIG_W{1'b0}} :
          {1'b1, value[MANT_W-1:0]};

      assign low_product_s0[term*LOW_PRODUCT_W+:LOW_PRODUCT_W] =
          {{LOW_W{1'b0}}, significand} * {{SIG_W{1'b0}}, term_weight[LOW_W-1:0]};
      assign high_product_s0[term*HIGH_PRODUCT_W+:HIGH_PRODUCT_W] =
          {{HIGH_W{1'b0}}, significand} * {{SIG_W{1'b0}}, term_weight[CPT_CWT_W-1:LOW_W]};
      assign shift_s0[term*SHIFT_W+:SHIFT_W] = subnormal ? {SHIFT_W{1'b0}} : exponent - 8'd1;
      assign negative_s0[term] = value[FP32_W-1];
      assign nan_s0[term] = special & live & (|value[MANT_W-1:0]);
      assign pinf_s0[term] = infinite & ~value[FP32_W-1];
      assign ninf_s0[term] = infinite & value[FP32_W-1];
    end
  endgenerate

  // stage 1
  reg [TERMS*LOW_PRODUCT_W-1:0] s1_low_product_q;
  reg [TERMS*HIGH_PRODUCT_W-1:0] s1_high_product_q;
  reg [TERMS*SHIFT_W-1:0] s1_shift_q;
  reg [TERMS-1:0] s1_negative_q;
  reg s1_nan_q;
  reg s1_pinf_q;
  reg s1_ninf_q;

  always @(posedge clk) begin
    s1_low_product_q <= low_product_s0;
    s1_high_product_q <= high_product_s0;
    s1_shift_q <= shift_s0;
    s1_negative_q <= negative_s0;
    s1_nan_q <= |nan_s0;
    s1_pinf_q <= |pinf_s0;
    s1_ninf_q <= |ninf_s0;
  end

  // align and apply the sign
  wire [TERMS*ACC_W-1:0] term_s1;
  wire [TERMS*ACC_W-1:0] high_term_s1;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_align
      wire [LOW_PRODUCT_W-1:0] low_product = s1_low_product_q[term*LOW_PRODUCT_W+:LOW_PRODUCT_W];
      wire [HIGH_PRODUCT_W-1:0] high_product = s1_high_product_q[term*HIGH_PRODUCT_W+:HIGH_PRODUCT_W];
      wire [SHIFT_W-1:0] shift = s1_shift_q[term*SHIFT_W+:SHIFT_W];
      wire [ACC_W-1:0] low_aligned = {{(ACC_W - LOW_PRODUCT_W) {1'b0}}, low_product} << shift;
      wire [ACC_W-1:0] high_aligned = {{(ACC_W - PRODUCT_W) {1'b0}}, high_product, {LOW_W{1'b0}}} << shift;

      assign term_s1[term*ACC_W+:ACC_W] = s1_negative_q[term] ? ~low_aligned : low_aligned;
      assign high_term_s1[term*ACC_W+:ACC_W] = s1_negative_q[term] ? ~high_aligned : high_aligned;
    end
  endgenerate

  // each inverted term still owes its +1, added here as one count of two per texel
  reg [COUNT_W-1:0] negatives_s1;

  always @(*) begin
    negatives_s1 = {COUNT_W{1'b0}};
    for (i = 0; i < TERMS; i = i + 1) begin
      negatives_s1 = negatives_s1 + {{(COUNT_W - 2) {1'b0}}, s1_negative_q[i], 1'b0};
    end
  end

  wire [ACC_W-1:0] count_s1 = {{(ACC_W - COUNT_W) {1'b0}}, negatives_s1};

  // carry-save tree, nine operands to two
  wire [ACC_W-1:0] tree_sum;
  wire [ACC_W-1:0] tree_carry;

  cpt_filt_tree #(
      .WIDTH(ACC_W)
  ) u_tree (
      .terms(term_s1),
      .extra(count_s1),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  // carry-save tree of the high halves, eight operands to two
  wire [ACC_W-1:0] high_sum;
  wire [ACC_W-1:0] high_carry;

  cpt_filt_tree #(
      .WIDTH(ACC_W)
  ) u_high_tree (
      .terms(high_term_s1),
      .extra({ACC_W{1'b0}}),
      .sum  (high_sum),
      .carry(high_carry)
  );

  // stage 2, the accumulator in carry-save form
  reg [ACC_W-1:0] acc_sum_q;
  reg [ACC_W-1:0] acc_carry_q;
  reg acc_nan_q;
  reg acc_pinf_q;
  reg acc_ninf_q;

  wire [ACC_W-1:0] base_sum = acc_start ? {ACC_W{1'b0}} : acc_sum_q;
  wire [ACC_W-1:0] base_carry = acc_start ? {ACC_W{1'b0}} : acc_carry_q;
  wire [ACC_W-1:0] merge_sum0;
  wire [ACC_W-1:0] merge_carry0;
  wire [ACC_W-1:0] merge_sum1;
  wire [ACC_W-1:0] merge_carry1;
  wire [ACC_W-1:0] merge_sum2;
  wire [ACC_W-1:0] merge_carry2;
  wire [ACC_W-1:0] next_sum;
  wire [ACC_W-1:0] next_carry;

  cpt_filt_csa #(
      .WIDTH(ACC_W)
  ) u_merge0 (
      .in_a (tree_sum),
      .in_b (tree_carry),
      .in_c (high_sum),
      .sum  (merge_sum0),
      .carry(merge_carry0)
  );

  cpt_filt_csa #(
      .WIDTH(ACC_W)
  ) u_merge1 (
      .in_a (high_carry),
      .in_b (base_sum),
      .in_c (base_carry),
      .sum  (merge_sum1),
      .carry(merge_carry1)
  );

  cpt_filt_csa #(
      .WIDTH(ACC_W)
  ) u_merge2 (
      .in_a (merge_sum0),
      .in_b (merge_carry0),
      .in_c (merge_sum1),
      .sum  (merge_sum2),
      .carry(merge_carry2)
  );

  cpt_filt_csa #(
      .WIDTH(ACC_W)
  ) u_acc (
      .in_a (merge_sum2),
      .in_b (merge_carry2),
      .in_c (merge_carry1),
      .sum  (next_sum),
      .carry(next_carry)
  );

  always @(posedge clk) begin
    if (acc_en) begin
      acc_sum_q   <= next_sum;
      acc_carry_q <= next_carry;
      acc_nan_q   <= (acc_nan_q & ~acc_start) | s1_nan_q;
      acc_pinf_q  <= (acc_pinf_q & ~acc_start) | s1_pinf_q;
      acc_ninf_q  <= (acc_ninf_q & ~acc_start) | s1_ninf_q;
    end
  end

  // stage 3, carry resolve in two carry-select halves
  wire [HALF_ACC_W:0] low_total_s2 = {1'b0, acc_sum_q[HALF_ACC_W-1:0]} +
      {1'b0, acc_carry_q[HALF_ACC_W-1:0]};
  wire [ACC_W-HALF_ACC_W-1:0] high_total0_s2 = acc_sum_q[ACC_W-1:HALF_ACC_W] +
      acc_carry_q[ACC_W-1:HALF_ACC_W];
  wire [ACC_W-HALF_ACC_W-1:0] high_total1_s2 = acc_sum_q[ACC_W-1:HALF_ACC_W] +
      acc_carry_q[ACC_W-1:HALF_ACC_W] + {{(ACC_W - HALF_ACC_W - 1) {1'b0}}, 1'b1};
  wire [ACC_W-1:0] total_s2 = {
    low_total_s2[HALF_ACC_W] ? high_total1_s2 : high_total0_s2, low_total_s2[HALF_ACC_W-1:0]
  };

  // a negative sum is kept as its ones' complement, which is one below its magnitude,
  // and the missing one is added back at the rounding stage to save a second adder
  reg [MAG_W-1:0] s3_magnitude_q;
  reg s3_negative_q;
  reg s3_nan_q;
  reg s3_pinf_q;
  reg s3_ninf_q;

  always @(posedge clk) begin
    s3_magnitude_q <= total_s2[MAG_W-1:0] ^ {MAG_W{total_s2[ACC_W-1]}};
    s3_negative_q <= total_s2[ACC_W-1];
    s3_nan_q <= acc_nan_q;
    s3_pinf_q <= acc_pinf_q;
    s3_ninf_q <= acc_ninf_q;
  end

  // normalize, with the shift capped below the smallest normal result
  reg [SHIFT_W-1:0] norm_shift_s3;

  always @(*) begin
    norm_shift_s3 = NORM_MAX[SHIFT_W-1:0];
    for (i = NORM_MAX - 1; i >= 0; i = i - 1) begin
      if (s3_magnitude_q[MAG_W-1-i]) norm_shift_s3 = i[SHIFT_W-1:0];
    end
  end

  // a negative magnitude is shifted with ones filling in, so that the owed one still
  // carries up from the bottom of the normalized value
  wire [MAG_W-1:0] fill_s3 = {MAG_W{s3_negative_q}};
  wire [MAG_W-1:0] normalized_s3 = ((s3_magnitude_q ^ fill_s3) << norm_shift_s3) ^ fill_s3;
  wire [EXP_W-1:0] exponent_s3 = 8'd255 - norm_shift_s3;

  reg s4_live_q;
  reg [EXP_W-1:0] s4_exponent_q;
  reg [MANT_W-1:0] s4_mantissa_q;
  reg s4_guard_q;
  reg s4_sticky_q;
  reg s4_below_ones_q;
  reg s4_negative_q;
  reg s4_nan_q;
  reg s4_pinf_q;
  reg s4_ninf_q;

  always @(posedge clk) begin
    s4_live_q <= normalized_s3[MAG_W-1];
    s4_exponent_q <= exponent_s3;
    s4_mantissa_q <= normalized_s3[MAG_W-2-:MANT_W];
    s4_guard_q <= normalized_s3[MAG_W-2-MANT_W];
    s4_sticky_q <= |normalized_s3[MAG_W-3-MANT_W:0];
    s4_below_ones_q <= &normalized_s3[MAG_W-3-MANT_W:0];
    s4_negative_q <= s3_negative_q;
    s4_nan_q <= s3_nan_q;
    s4_pinf_q <= s3_pinf_q;
    s4_ninf_q <= s3_ninf_q;
  end

  // the owed one of a negative sum, then round to nearest even
  wire ones_carry = s4_negative_q & s4_below_ones_q;
  wire guard = s4_guard_q ^ ones_carry;
  wire sticky = s4_negative_q ? !s4_below_ones_q : s4_sticky_q;
  wire increment = (ones_carry & s4_guard_q) | (guard & (sticky | s4_mantissa_q[0]));

  // flush below the normal range, then the special values
  wire [EXP_W+MANT_W-1:0] rounded = {s4_exponent_q, s4_mantissa_q} +
      {{(EXP_W + MANT_W - 1) {1'b0}}, increment};
  wire flushed = !s4_live_q || rounded[EXP_W+MANT_W-1-:EXP_W] == {EXP_W{1'b0}};

  assign single = s4_nan_q | (s4_pinf_q & s4_ninf_q) ? SINGLE_NAN :
      s4_pinf_q ? {1'b0, SINGLE_INF} :
      s4_ninf_q ? {1'b1, SINGLE_INF} :
      flushed ? {FP32_W{1'b0}} : {s4_negative_q, rounded};

endmodule
