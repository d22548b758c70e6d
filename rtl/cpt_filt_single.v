module cpt_filt_single (
    clk,
    rst_n,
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
  localparam LOW_W = 17;
  localparam PRODUCT_W = SIG_W + CPT_CWT_W;
  localparam ZEROS_W = 6;
  localparam WINDOW_W = 64;
  localparam LEAD_W = 6;
  localparam COUNT_W = 4;
  localparam ROUND_EXP_W = 10;
  localparam ROUND_W = ROUND_EXP_W + MANT_W;
  localparam GUARD_BIT = WINDOW_W - 2 - MANT_W;
  // the window exponent is the largest biased exponent minus one, so bit k of the
  // window with its sticky bit appended is worth 2^(exponent + k - 182)
  localparam [ROUND_EXP_W-1:0] EXP_BIAS = 10'd8;
  localparam [FP32_W-1:0] SINGLE_NAN = 32'h7fc00000;
  localparam [FP32_W-2:0] SINGLE_INF = 31'h7f800000;
  localparam [FP32_W-1:0] NEGATIVE_ZERO = 32'h80000000;

  input clk;
  input rst_n;
  input acc_en;
  input acc_start;
  input [TERMS*FP32_W-1:0] texel;
  input [TERMS*CPT_CWT_W-1:0] weight;
  output [FP32_W-1:0] single;

  genvar term;
  integer i;
  integer j;

  function [ZEROS_W-1:0] weight_zeros;
    input [CPT_CWT_W-1:0] value;
    integer b;
    begin
      weight_zeros = {ZEROS_W{1'b0}};
      for (b = CPT_CWT_W - 1; b >= 0; b = b - 1) begin
        if (value[b]) weight_zeros = b[ZEROS_W-1:0];
      end
    end
  endfunction

  function [ZEROS_W-1:0] fraction_zeros;
    input [MANT_W-1:0] value;
    integer b;
    begin
      fraction_zeros = MANT_W[ZEROS_W-1:0];
      for (b = MANT_W - 1; b >= 0; b = b - 1) begin
        if (value[b]) fraction_zeros = b[ZEROS_W-1:0];
      end
    end
  endfunction

  // significand times weight, specials kept aside
  wire [TERMS*PRODUCT_W-1:0] product_s1;
  wire [TERMS*EXP_W-1:0] scale_s1;
  wire [TERMS-1:0] negative_s1;
  wire [TERMS-1:0] term_nan_s1;
  wire [TERMS-1:0] term_pinf_s1;
  wire [TERMS-1:0] term_ninf_s1;

  // rank for the window exponent, trailing zeros of the product, sign of zero
  wire [TERMS*EXP_W-1:0] rank_s0;
  wire [TERMS*ZEROS_W-1:0] zeros_s0;
  wire [TERMS-1:0] counted_s0;
  wire [TERMS-1:0] negative_zero_s0;
  wire [TERMS-1:0] other_s0;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [FP32_W-1:0] value = texel[term*FP32_W+:FP32_W];
      wire [CPT_CWT_W-1:0] term_weight = weight[term*CPT_CWT_W+:CPT_CWT_W];
      wire [EXP_W-1:0] exponent = value[FP32_W-2-:EXP_W];
      wire live = |term_weight;
      wire normal = exponent != {EXP_W{1'b0}} && exponent != {EXP_W{1'b1}};
      wire negative_zero = value[FP32_W-1] && exponent == {EXP_W{1'b0}};
      wire [ZEROS_W-1:0] zeros_of_weight = weight_zeros(term_weight);
      wire [ZEROS_W-1:0] zeros_of_fraction = fraction_zeros(value[MANT_W-1:0]);

      cpt_filt_term #(
          .EXP_W(EXP_W),
          .MANT_W(MANT_W),
          .KEEP_SUBNORMAL(0),
          .LOW_W(LOW_W)
      ) u_term (
          .clk(clk),
          .value(value),
          .weight(term_weight),
          .product(product_s1[term*PRODUCT_W+:PRODUCT_W]),
          .scale(scale_s1[term*EXP_W+:EXP_W]),
          .negative(negative_s1[term]),
          .nan(term_nan_s1[term]),
          .pinf(term_pinf_s1[term]),
          .ninf(term_ninf_s1[term])
      );

      assign rank_s0[term*EXP_W+:EXP_W] = live && normal ? exponent - 8'd1 : {EXP_W{1'b0}};
      assign zeros_s0[term*ZEROS_W+:ZEROS_W] = zeros_of_weight + zeros_of_fraction;
      assign counted_s0[term] = live && normal;
      assign negative_zero_s0[term] = live && negative_zero;
      assign other_s0[term] = live && !negative_zero;
    end
  endgenerate

  // largest rank of the cycle, picked by comparing every pair
  reg [TERMS-1:0] top_s0;
  reg [EXP_W-1:0] cycle_rank_s0;

  always @(*) begin
    for (i = 0; i < TERMS; i = i + 1) begin
      top_s0[i] = 1'b1;
      for (j = 0; j < TERMS; j = j + 1) begin
        if (j < i && rank_s0[i*EXP_W+:EXP_W] <= rank_s0[j*EXP_W+:EXP_W]) top_s0[i] = 1'b0;
        if (j > i && rank_s0[i*EXP_W+:EXP_W] < rank_s0[j*EXP_W+:EXP_W]) top_s0[i] = 1'b0;
      end
    end
    cycle_rank_s0 = {EXP_W{1'b0}};
    for (i = 0; i < TERMS; i = i + 1) begin
      cycle_rank_s0 = cycle_rank_s0 | ({EXP_W{top_s0[i]}} & rank_s0[i*EXP_W+:EXP_W]);
    end
  end

  // stage 1
  reg [EXP_W-1:0] s1_cycle_rank_q;
  reg [TERMS*ZEROS_W-1:0] s1_zeros_q;
  reg [TERMS-1:0] s1_counted_q;
  reg s1_negative_zero_q;
  reg s1_other_q;

  always @(posedge clk) begin
    s1_cycle_rank_q <= cycle_rank_s0;
    s1_zeros_q <= zeros_s0;
    s1_counted_q <= counted_s0;
    s1_negative_zero_q <= |negative_zero_s0;
    s1_other_q <= |other_s0;
  end

  // window exponent as of this probe cycle
  reg [EXP_W-1:0] run_exp_q;

  wire [EXP_W-1:0] next_exp_s1 = acc_start || s1_cycle_rank_q > run_exp_q ? s1_cycle_rank_q :
      run_exp_q;
  wire [EXP_W-1:0] run_shift_s1 = next_exp_s1 - run_exp_q;

  always @(posedge clk) begin
    if (acc_en) run_exp_q <= next_exp_s1;
  end

  // align each product to the window, truncating toward minus infinity
  wire [TERMS*PRODUCT_W-1:0] aligned_s1;
  wire [TERMS-1:0] term_negative_s1;
  wire [TERMS-1:0] lost_s1;
  wire [TERMS-1:0] owed_s1;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_align
      wire [PRODUCT_W-1:0] product = product_s1[term*PRODUCT_W+:PRODUCT_W];
      wire [EXP_W-1:0] shift = next_exp_s1 - scale_s1[term*EXP_W+:EXP_W];
      wire [ZEROS_W-1:0] zeros = s1_zeros_q[term*ZEROS_W+:ZEROS_W];

      assign aligned_s1[term*PRODUCT_W+:PRODUCT_W] = product >> shift;
      assign term_negative_s1[term] = negative_s1[term] & s1_counted_q[term];
      assign lost_s1[term] = s1_counted_q[term] && {{(EXP_W - ZEROS_W) {1'b0}}, zeros} < shift;
      assign owed_s1[term] = term_negative_s1[term] & ~lost_s1[term];
    end
  endgenerate

  // a negative term is inverted and owes its +1, except when bits were lost below
  // the window, where the inverted value already is the floor
  reg [COUNT_W-1:0] owed_count_s1;

  always @(*) begin
    owed_count_s1 = {COUNT_W{1'b0}};
    for (i = 0; i < TERMS; i = i + 1) begin
      owed_count_s1 = owed_count_s1 + {{(COUNT_W - 1) {1'b0}}, owed_s1[i]};
    end
  end

  // stage 2
  reg loop_en_q;
  reg loop_start_q;
  reg [TERMS*PRODUCT_W-1:0] s2_aligned_q;
  reg [TERMS-1:0] s2_negative_q;
  reg [COUNT_W-1:0] s2_owed_q;
  reg s2_lost_q;
  reg [EXP_W-1:0] s2_exp_q;
  reg [EXP_W-1:0] s2_run_shift_q;
  reg s2_nan_q;
  reg s2_pinf_q;
  reg s2_ninf_q;
  reg s2_negative_zero_q;
  reg s2_other_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_en_q <= 1'b0;
      loop_start_q <= 1'b1;
    end else begin
      loop_en_q <= acc_en;
      loop_start_q <= acc_start;
    end
  end

  always @(posedge clk) begin
    s2_aligned_q <= aligned_s1;
    s2_negative_q <= term_negative_s1;
    s2_owed_q <= owed_count_s1;
    s2_lost_q <= |lost_s1;
    s2_exp_q <= next_exp_s1;
    s2_run_shift_q <= run_shift_s1;
    s2_nan_q <= |term_nan_s1;
    s2_pinf_q <= |term_pinf_s1;
    s2_ninf_q <= |term_ninf_s1;
    s2_negative_zero_q <= s1_negative_zero_q;
    s2_other_q <= s1_other_q;
  end

  // terms of the cycle in two's complement
  wire [TERMS*WINDOW_W-1:0] term_s2;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_sign
      wire [WINDOW_W-1:0] aligned = {
        {(WINDOW_W - PRODUCT_W) {1'b0}}, s2_aligned_q[term*PRODUCT_W+:PRODUCT_W]
      };

      assign term_s2[term*WINDOW_W+:WINDOW_W] = aligned ^ {WINDOW_W{s2_negative_q[term]}};
    end
  endgenerate

  // carry-save tree, nine operands to two
  wire [WINDOW_W-1:0] tree_sum;
  wire [WINDOW_W-1:0] tree_carry;

  cpt_filt_tree #(
      .WIDTH(WINDOW_W)
  ) u_tree (
      .terms(term_s2),
      .extra({{(WINDOW_W - COUNT_W) {1'b0}}, s2_owed_q}),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  // the window, realigned when the exponent grows
  reg [WINDOW_W-1:0] window_q;
  reg sticky_q;
  reg [EXP_W-1:0] window_exp_q;
  reg acc_nan_q;
  reg acc_pinf_q;
  reg acc_ninf_q;
  reg acc_negative_zero_q;
  reg acc_other_q;

  wire [WINDOW_W-1:0] shifted_s2 = $signed(window_q) >>> s2_run_shift_q;
  wire [WINDOW_W-1:0] shifted_out_s2 = window_q & ~({WINDOW_W{1'b1}} << s2_run_shift_q);
  wire [WINDOW_W-1:0] base_s2 = loop_start_q ? {WINDOW_W{1'b0}} : shifted_s2;
  wire [WINDOW_W-1:0] merge_sum;
  wire [WINDOW_W-1:0] merge_carry;

  cpt_filt_csa #(
      .WIDTH(WINDOW_W)
  ) u_merge (
      .in_a (tree_sum),
      .in_b (tree_carry),
      .in_c (base_s2),
      .sum  (merge_sum),
      .carry(merge_carry)
  );

  always @(posedge clk) begin
    if (loop_en_q) begin
      window_q <= merge_sum + merge_carry;
      sticky_q <= (~loop_start_q & (sticky_q | (|shifted_out_s2))) | s2_lost_q;
      window_exp_q <= s2_exp_q;
      acc_nan_q <= (acc_nan_q & ~loop_start_q) | s2_nan_q;
      acc_pinf_q <= (acc_pinf_q & ~loop_start_q) | s2_pinf_q;
      acc_ninf_q <= (acc_ninf_q & ~loop_start_q) | s2_ninf_q;
      acc_negative_zero_q <= (acc_negative_zero_q & ~loop_start_q) | s2_negative_zero_q;
      acc_other_q <= (acc_other_q & ~loop_start_q) | s2_other_q;
    end
  end

  // stage 3, normalize the window with its sticky bit below it; a negative value is
  // taken as its ones' complement, one below its magnitude, and the missing one is
  // added back at the rounding stage to save a second adder
  wire negative_s3 = window_q[WINDOW_W-1];
  wire [WINDOW_W-1:0] fill_s3 = {WINDOW_W{negative_s3}};
  wire [WINDOW_W-1:0] bits_s3 = {window_q[WINDOW_W-2:0], sticky_q};
  wire [LEAD_W-1:0] lead_s3;
  wire empty_s3;

  cpt_filt_lzc #(
      .COUNT_W(LEAD_W)
  ) u_lzc (
      .value(bits_s3 ^ fill_s3),
      .zeros(lead_s3),
      .empty(empty_s3)
  );

  // a negative value is shifted with ones filling in, so that the owed one still
  // carries up from the bottom of the normalized value
  wire [WINDOW_W-1:0] normalized_s3 = empty_s3 ? fill_s3 : (bits_s3 << lead_s3) ^ fill_s3;
  wire [ROUND_EXP_W-1:0] exponent_s3 = {{(ROUND_EXP_W - EXP_W) {1'b0}}, window_exp_q} + EXP_BIAS -
      {{(ROUND_EXP_W - LEAD_W - 1) {1'b0}}, empty_s3, lead_s3 & {LEAD_W{~empty_s3}}};

  reg s4_zero_q;
  reg [ROUND_EXP_W-1:0] s4_exponent_q;
  reg [MANT_W-1:0] s4_mantissa_q;
  reg s4_guard_q;
  reg s4_sticky_q;
  reg s4_below_ones_q;
  reg s4_negative_q;
  reg s4_nan_q;
  reg s4_pinf_q;
  reg s4_ninf_q;
  reg s4_negative_zero_q;

  always @(posedge clk) begin
    s4_zero_q <= empty_s3 & ~negative_s3;
    s4_exponent_q <= exponent_s3;
    s4_mantissa_q <= normalized_s3[WINDOW_W-2-:MANT_W];
    s4_guard_q <= normalized_s3[GUARD_BIT];
    s4_sticky_q <= |normalized_s3[GUARD_BIT-1:0];
    s4_below_ones_q <= &normalized_s3[GUARD_BIT-1:0];
    s4_negative_q <= negative_s3;
    s4_nan_q <= acc_nan_q;
    s4_pinf_q <= acc_pinf_q;
    s4_ninf_q <= acc_ninf_q;
    s4_negative_zero_q <= acc_negative_zero_q & ~acc_other_q;
  end

  // the owed one of a negative value, then round to nearest even
  wire ones_carry = s4_negative_q & s4_below_ones_q;
  wire guard = s4_guard_q ^ ones_carry;
  wire sticky = s4_negative_q ? !s4_below_ones_q : s4_sticky_q;
  wire increment = (ones_carry & s4_guard_q) | (guard & (sticky | s4_mantissa_q[0]));

  // flush below the normal range, then the special values; the window cannot
  // reach the top exponent because the weights of a lane sum to at most one
  wire [ROUND_W-1:0] rounded = {s4_exponent_q, s4_mantissa_q} + {{(ROUND_W - 1) {1'b0}}, increment};
  wire [ROUND_EXP_W-1:0] rounded_exp = rounded[ROUND_W-1-:ROUND_EXP_W];
  wire flushed = s4_zero_q || rounded_exp[ROUND_EXP_W-1] || rounded_exp == {ROUND_EXP_W{1'b0}};

  assign single = s4_nan_q | (s4_pinf_q & s4_ninf_q) ? SINGLE_NAN :
      s4_pinf_q ? {1'b0, SINGLE_INF} :
      s4_ninf_q ? {1'b1, SINGLE_INF} :
      s4_negative_zero_q ? NEGATIVE_ZERO :
      flushed ? {FP32_W{1'b0}} : {s4_negative_q, rounded[FP32_W-2:0]};

endmodule
