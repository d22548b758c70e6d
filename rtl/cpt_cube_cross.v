module cpt_cube_cross (
    clk,
    load,
    pa,
    pb,
    qa,
    qb,
    mant_one,
    mant_two,
    exp_large,
    shift,
    sticky,
    swap,
    subtract,
    sign_one,
    nan_result,
    inf_result,
    inf_negative
);

  localparam FP32_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 1;
  localparam PROD_W = 2 * MANT_W;
  localparam EXP_SUM_W = EXP_W + 1;
  localparam DIST_W = EXP_SUM_W + 1;
  localparam SHIFT_W = 6;
  localparam TZ_W = 5;
  localparam TZ_SUM_W = TZ_W + 1;
  localparam [TZ_SUM_W:0] GUARD_BITS = 2;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [SHIFT_W-1:0] SHIFT_MAX = {SHIFT_W{1'b1}};
  localparam [DIST_W-1:0] DIST_LIMIT = {{(DIST_W - SHIFT_W) {1'b0}}, SHIFT_MAX};

  input clk;
  input load;
  input [FP32_W-1:0] pa;
  input [FP32_W-1:0] pb;
  input [FP32_W-1:0] qa;
  input [FP32_W-1:0] qb;
  output [PROD_W-1:0] mant_one;
  output [PROD_W-1:0] mant_two;
  output [EXP_SUM_W-1:0] exp_large;
  output [SHIFT_W-1:0] shift;
  output sticky;
  output swap;
  output subtract;
  output sign_one;
  output nan_result;
  output inf_result;
  output inf_negative;

  function [MANT_W-1:0] significand;
    input [EXP_W-1:0] exponent;
    input [FRAC_W-1:0] fraction;
    reg normal;
    begin
      normal = (exponent != {EXP_W{1'b0}});
      significand = {normal, fraction & {FRAC_W{normal}}};
    end
  endfunction

  function [TZ_W-1:0] trailing_zeros;
    input [MANT_W-1:0] mant;
    integer bit_index;
    begin
      trailing_zeros = {TZ_W{1'b0}};
      for (bit_index = MANT_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mant[bit_index]) begin
          trailing_zeros = bit_index[TZ_W-1:0];
        end
      end
    end
  endfunction

  // operands, subnormals read as zero
  wire [EXP_W-1:0] pa_exp = pa[FP32_W-2:FRAC_W];
  wire [EXP_W-1:0] pb_exp = pb[FP32_W-2:FRAC_W];
  wire [EXP_W-1:0] qa_exp = qa[FP32_W-2:FRAC_W];
  wire [EXP_W-1:0] qb_exp = qb[FP32_W-2:FRAC_W];
  wire pa_zero = (pa_exp == {EXP_W{1'b0}});
  wire pb_zero = (pb_exp == {EXP_W{1'b0}});
  wire qa_zero = (qa_exp == {EXP_W{1'b0}});
  wire qb_zero = (qb_exp == {EXP_W{1'b0}});
  wire pa_inf = (pa_exp == EXP_MAX) && (pa[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire pb_inf = (pb_exp == EXP_MAX) && (pb[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire qa_inf = (qa_exp == EXP_MAX) && (qa[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire qb_inf = (qb_exp == EXP_MAX) && (qb[FRAC_W-1:0] == {FRAC_W{1'b0}});
  wire pa_nan = (pa_exp == EXP_MAX) && !pa_inf;
  wire pb_nan = (pb_exp == EXP_MAX) && !pb_inf;
  wire qa_nan = (qa_exp == EXP_MAX) && !qa_inf;
  wire qb_nan = (qb_exp == EXP_MAX) && !qb_inf;
  wire [MANT_W-1:0] pa_mant = significand(pa_exp, pa[FRAC_W-1:0]);
  wire [MANT_W-1:0] pb_mant = significand(pb_exp, pb[FRAC_W-1:0]);
  wire [MANT_W-1:0] qa_mant = significand(qa_exp, qa[FRAC_W-1:0]);
  wire [MANT_W-1:0] qb_mant = significand(qb_exp, qb[FRAC_W-1:0]);

  // products pa * qb and pb * qa, exact
  wire [PROD_W-1:0] product_one_s1 = pa_mant * qb_mant;
  wire [PROD_W-1:0] product_two_s1 = pb_mant * qa_mant;
  wire zero_one_s1 = pa_zero || qb_zero;
  wire zero_two_s1 = pb_zero || qa_zero;
  wire [EXP_SUM_W-1:0] exp_one_s1 = {1'b0, pa_exp} + {1'b0, qb_exp};
  wire [EXP_SUM_W-1:0] exp_two_s1 = {1'b0, pb_exp} + {1'b0, qa_exp};
  wire [TZ_SUM_W-1:0] tz_one_s1 = {1'b0, trailing_zeros(pa_mant)} + {1'b0, trailing_zeros(qb_mant)};
  wire [TZ_SUM_W-1:0] tz_two_s1 = {1'b0, trailing_zeros(pb_mant)} + {1'b0, trailing_zeros(qa_mant)};
  wire sign_one_s1 = pa[FP32_W-1] ^ qb[FP32_W-1];
  wire sign_two_s1 = pb[FP32_W-1] ^ qa[FP32_W-1];

  // the product with the larger exponent leads, and a zero product never does
  wire [DIST_W-1:0] dist_one_s1 = {1'b0, exp_one_s1} - {1'b0, exp_two_s1};
  wire [DIST_W-1:0] dist_two_s1 = {1'b0, exp_two_s1} - {1'b0, exp_one_s1};
  wire swap_s1 = zero_one_s1 || (!zero_two_s1 && dist_one_s1[DIST_W-1]);
  wire [DIST_W-1:0] dist_s1 = swap_s1 ? dist_two_s1 : dist_one_s1;
  wire [SHIFT_W-1:0] shift_s1 = (dist_s1[DIST_W-1] || (dist_s1 > DIST_LIMIT)) ? SHIFT_MAX :
      dist_s1[SHIFT_W-1:0];

  // sticky of the bits that leave the window below its guard bits
  wire [TZ_SUM_W-1:0] tz_small_s1 = swap_s1 ? tz_one_s1 : tz_two_s1;
  wire zero_small_s1 = swap_s1 ? zero_one_s1 : zero_two_s1;
  wire sticky_s1 = !zero_small_s1 && ({1'b0, shift_s1} > ({1'b0, tz_small_s1} + GUARD_BITS));

  // special operands
  wire nan_one_s1 = pa_nan || qb_nan || (pa_inf && qb_zero) || (pa_zero && qb_inf);
  wire nan_two_s1 = pb_nan || qa_nan || (pb_inf && qa_zero) || (pb_zero && qa_inf);
  wire inf_one_s1 = (pa_inf || qb_inf) && !nan_one_s1;
  wire inf_two_s1 = (pb_inf || qa_inf) && !nan_two_s1;
  wire subtract_s1 = (sign_one_s1 == sign_two_s1);

  reg [PROD_W-1:0] mant_one_s1_q;
  reg [PROD_W-1:0] mant_two_s1_q;
  reg [EXP_SUM_W-1:0] exp_large_s1_q;
  reg [SHIFT_W-1:0] shift_s1_q;
  reg sticky_s1_q;
  reg swap_s1_q;
  reg subtract_s1_q;
  reg sign_one_s1_q;
  reg nan_s1_q;
  reg inf_s1_q;
  reg inf_sign_s1_q;

  always @(posedge clk) begin
    if (load) begin
      mant_one_s1_q <= product_one_s1;
      mant_two_s1_q <= product_two_s1;
      exp_large_s1_q <= swap_s1 ? exp_two_s1 : exp_one_s1;
      shift_s1_q <= shift_s1;
      sticky_s1_q <= sticky_s1;
      swap_s1_q <= swap_s1;
      subtract_s1_q <= subtract_s1;
      sign_one_s1_q <= sign_one_s1;
      nan_s1_q <= nan_one_s1 || nan_two_s1 || (inf_one_s1 && inf_two_s1 && subtract_s1);
      inf_s1_q <= inf_one_s1 || inf_two_s1;
      inf_sign_s1_q <= inf_one_s1 ? sign_one_s1 : !sign_two_s1;
    end
  end

  assign mant_one = mant_one_s1_q;
  assign mant_two = mant_two_s1_q;
  assign exp_large = exp_large_s1_q;
  assign shift = shift_s1_q;
  assign sticky = sticky_s1_q;
  assign swap = swap_s1_q;
  assign subtract = subtract_s1_q;
  assign sign_one = sign_one_s1_q;
  assign nan_result = nan_s1_q;
  assign inf_result = inf_s1_q;
  assign inf_negative = inf_sign_s1_q;

endmodule
