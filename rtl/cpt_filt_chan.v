module cpt_filt_chan (
    clk,
    acc_en,
    acc_start,
    texel,
    weight,
    half
);

  // most shared definitions are unused here
  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TERMS = CPT_TEXELS;
  localparam SIG_W = 11;
  localparam EXP_W = 5;
  localparam MANT_W = 10;
  localparam SHIFT_W = 5;
  localparam PRODUCT_W = SIG_W + CPT_CWT_W;
  // the sum is kept in units of 2^-56 (fp16 lsb times weight lsb), and because the
  // weights of a lane sum to at most one it stays below 2^72, so 74 bits are exact
  localparam ACC_W = 74;
  localparam MAG_W = ACC_W - 1;
  localparam COUNT_W = 4;
  localparam NORM_MAX = 30;
  localparam [CPT_FP16_W-1:0] HALF_NAN = 16'h7e00;
  localparam [EXP_W+MANT_W-1:0] HALF_INF = 15'h7c00;

  input clk;
  input acc_en;
  input acc_start;
  input [TERMS*CPT_FP16_W-1:0] texel;
  input [TERMS*CPT_CWT_W-1:0] weight;
  output [CPT_FP16_W-1:0] half;

  genvar term;
  integer i;

  // significand times weight, specials kept aside
  wire [TERMS*PRODUCT_W-1:0] product_s1;
  wire [TERMS*SHIFT_W-1:0] shift_s1;
  wire [TERMS-1:0] negative_s1;
  wire [TERMS-1:0] term_nan_s1;
  wire [TERMS-1:0] term_pinf_s1;
  wire [TERMS-1:0] term_ninf_s1;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      cpt_filt_term #(
          .EXP_W(EXP_W),
          .MANT_W(MANT_W),
          .KEEP_SUBNORMAL(1),
          .LOW_W(CPT_CWT_W)
      ) u_term (
          .clk(clk),
          .value(texel[term*CPT_FP16_W+:CPT_FP16_W]),
          .weight(weight[term*CPT_CWT_W+:CPT_CWT_W]),
          .product(product_s1[term*PRODUCT_W+:PRODUCT_W]),
          .scale(shift_s1[term*SHIFT_W+:SHIFT_W]),
          .negative(negative_s1[term]),
          .nan(term_nan_s1[term]),
          .pinf(term_pinf_s1[term]),
          .ninf(term_ninf_s1[term])
      );
    end
  endgenerate

  wire nan_s1 = |term_nan_s1;
  wire pinf_s1 = |term_pinf_s1;
  wire ninf_s1 = |term_ninf_s1;

  // align and apply the sign
  wire [TERMS*ACC_W-1:0] term_s1;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_align
      wire [PRODUCT_W-1:0] product = product_s1[term*PRODUCT_W+:PRODUCT_W];
      wire [SHIFT_W-1:0] shift = shift_s1[term*SHIFT_W+:SHIFT_W];
      wire [ACC_W-1:0] aligned = {{(ACC_W - PRODUCT_W) {1'b0}}, product} << shift;

      assign term_s1[term*ACC_W+:ACC_W] = negative_s1[term] ? ~aligned : aligned;
    end
  endgenerate

  // each inverted term still owes its +1, added here as one count
  reg [COUNT_W-1:0] negatives_s1;

  always @(*) begin
    negatives_s1 = {COUNT_W{1'b0}};
    for (i = 0; i < TERMS; i = i + 1) begin
      negatives_s1 = negatives_s1 + {{(COUNT_W - 1) {1'b0}}, negative_s1[i]};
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

  // stage 2, the accumulator in carry-save form
  reg [ACC_W-1:0] acc_sum_q;
  reg [ACC_W-1:0] acc_carry_q;
  reg acc_nan_q;
  reg acc_pinf_q;
  reg acc_ninf_q;

  wire [ACC_W-1:0] base_sum = acc_start ? {ACC_W{1'b0}} : acc_sum_q;
  wire [ACC_W-1:0] base_carry = acc_start ? {ACC_W{1'b0}} : acc_carry_q;
  wire [ACC_W-1:0] merge_sum;
  wire [ACC_W-1:0] merge_carry;
  wire [ACC_W-1:0] next_sum;
  wire [ACC_W-1:0] next_carry;

  cpt_filt_csa #(
      .WIDTH(ACC_W)
  ) u_merge (
      .in_a (tree_sum),
      .in_b (tree_carry),
      .in_c (base_sum),
      .sum  (merge_sum),
      .carry(merge_carry)
  );

  cpt_filt_csa #(
      .WIDTH(ACC_W)
  ) u_acc (
      .in_a (merge_sum),
      .in_b (merge_carry),
      .in_c (base_carry),
      .sum  (next_sum),
      .carry(next_carry)
  );

  always @(posedge clk) begin
    if (acc_en) begin
      acc_sum_q   <= next_sum;
      acc_carry_q <= next_carry;
      acc_nan_q   <= (acc_nan_q & ~acc_start) | nan_s1;
      acc_pinf_q  <= (acc_pinf_q & ~acc_start) | pinf_s1;
      acc_ninf_q  <= (acc_ninf_q & ~acc_start) | ninf_s1;
    end
  end

  // stage 3, carry resolve and magnitude
  wire [ACC_W-1:0] total_s2 = acc_sum_q + acc_carry_q;
  // verilator lint_off UNUSEDSIGNAL
  wire [ACC_W-1:0] negated_s2 = ~acc_sum_q + ~acc_carry_q + {{(ACC_W - 2) {1'b0}}, 2'd2};
  // verilator lint_on UNUSEDSIGNAL

  reg [MAG_W-1:0] s3_magnitude_q;
  reg s3_negative_q;
  reg s3_nan_q;
  reg s3_pinf_q;
  reg s3_ninf_q;

  always @(posedge clk) begin
    s3_magnitude_q <= total_s2[ACC_W-1] ? negated_s2[MAG_W-1:0] : total_s2[MAG_W-1:0];
    s3_negative_q <= total_s2[ACC_W-1];
    s3_nan_q <= acc_nan_q;
    s3_pinf_q <= acc_pinf_q;
    s3_ninf_q <= acc_ninf_q;
  end

  // normalize, with the shift capped at the subnormal boundary
  reg [SHIFT_W-1:0] norm_shift_s3;

  always @(*) begin
    norm_shift_s3 = NORM_MAX[SHIFT_W-1:0];
    for (i = NORM_MAX - 1; i >= 0; i = i - 1) begin
      if (s3_magnitude_q[MAG_W-1-i]) norm_shift_s3 = i[SHIFT_W-1:0];
    end
  end

  wire [MAG_W-1:0] normalized_s3 = s3_magnitude_q << norm_shift_s3;
  wire [EXP_W-1:0] exponent_s3 = normalized_s3[MAG_W-1] ? 5'd31 - norm_shift_s3 : {EXP_W{1'b0}};

  reg [EXP_W-1:0] s4_exponent_q;
  reg [MANT_W-1:0] s4_mantissa_q;
  reg s4_guard_q;
  reg s4_sticky_q;
  reg s4_negative_q;
  reg s4_nan_q;
  reg s4_pinf_q;
  reg s4_ninf_q;

  always @(posedge clk) begin
    s4_exponent_q <= exponent_s3;
    s4_mantissa_q <= normalized_s3[MAG_W-2-:MANT_W];
    s4_guard_q <= normalized_s3[MAG_W-2-MANT_W];
    s4_sticky_q <= |normalized_s3[MAG_W-3-MANT_W:0];
    s4_negative_q <= s3_negative_q;
    s4_nan_q <= s3_nan_q;
    s4_pinf_q <= s3_pinf_q;
    s4_ninf_q <= s3_ninf_q;
  end

  // round to nearest even, then the special values
  wire round_up = s4_guard_q & (s4_sticky_q | s4_mantissa_q[0]);
  wire overflow = &s4_exponent_q;
  wire [EXP_W+MANT_W-1:0] rounded = {s4_exponent_q, s4_mantissa_q} +
      {{(EXP_W + MANT_W - 1) {1'b0}}, round_up};

  assign half = s4_nan_q | (s4_pinf_q & s4_ninf_q) ? HALF_NAN :
      s4_pinf_q ? {1'b0, HALF_INF} :
      s4_ninf_q ? {1'b1, HALF_INF} :
      overflow ? {s4_negative_q, HALF_INF} : {s4_negative_q, rounded};

endmodule
