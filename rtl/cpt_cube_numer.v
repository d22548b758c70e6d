module cpt_cube_numer (
    clk,
    load_s2,
    load_s3,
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
    inf_negative,
    aliased,
    negate,
    exp_offset,
    q,
    deriv
);

  localparam FP32_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 1;
  localparam PROD_W = 2 * MANT_W;
  localparam EXP_SUM_W = EXP_W + 1;
  localparam SHIFT_W = 6;
  localparam GUARD_W = 2;
  localparam WIN_W = PROD_W + GUARD_W;
  localparam SUM_W = WIN_W + 1;
  localparam LZ_W = 6;
  localparam SEXP_W = 11;
  localparam Q_W = 19;
  localparam SCALED_W = MANT_W + Q_W;
  localparam POS_W = 2;
  localparam POSITIONS = 4;
  localparam CLASS_W = 2;

  localparam [CLASS_W-1:0] CLASS_NORMAL = 2'd0;
  localparam [CLASS_W-1:0] CLASS_ZERO = 2'd1;
  localparam [CLASS_W-1:0] CLASS_INF = 2'd2;
  localparam [CLASS_W-1:0] CLASS_NAN = 2'd3;
  localparam [SEXP_W-1:0] EXP_TOP = 11'd255;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [FP32_W-1:0] CANONICAL_NAN = 32'h7fc0_0000;
  localparam [LZ_W-1:0] LZ_EMPTY = SUM_W;
  localparam [LZ_W-1:0] LZ_TOP = SUM_W - 1;

  input clk;
  input load_s2;
  input load_s3;
  input [PROD_W-1:0] mant_one;
  input [PROD_W-1:0] mant_two;
  input [EXP_SUM_W-1:0] exp_large;
  input [SHIFT_W-1:0] shift;
  input sticky;
  input swap;
  input subtract;
  input sign_one;
  input nan_result;
  input inf_result;
  input inf_negative;
  input aliased;
  input negate;
  input [SEXP_W-1:0] exp_offset;
  input [Q_W-1:0] q;
  output reg [FP32_W-1:0] deriv;

  function [LZ_W-1:0] leading_zeros;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      leading_zeros = LZ_EMPTY;
      for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = LZ_TOP - bit_index[LZ_W-1:0];
        end
      end
    end
  endfunction

  // s2: align the smaller product and subtract exactly
  // a shift of two or less loses no bit, and only then can the difference cancel more than one
  // bit, so the lost bits of a longer shift can sit as a sticky in the lowest window bit
  wire [PROD_W-1:0] large_s2 = swap ? mant_two : mant_one;
  wire [PROD_W-1:0] small_s2 = swap ? mant_one : mant_two;
  wire [WIN_W-1:0] large_win_s2 = {large_s2, {GUARD_W{1'b0}}};
  wire [WIN_W-1:0] small_win_s2 = ({small_s2, {GUARD_W{1'b0}}} >> shift) |
      {{(WIN_W - 1) {1'b0}}, sticky};
  wire [SUM_W-1:0] small_term_s2 = subtract ? ~{1'b0, small_win_s2} : {1'b0, small_win_s2};
  wire [SUM_W-1:0] sum_s2 = {1'b0, large_win_s2} + small_term_s2 + {{(SUM_W - 1) {1'b0}}, subtract};
  wire [SUM_W-1:0] reverse_s2 = {1'b0, small_win_s2} - {1'b0, large_win_s2};
  wire negative_s2 = subtract && sum_s2[SUM_W-1];
  wire sign_s2 = sign_one ^ (subtract && (swap ^ negative_s2)) ^ negate;
  wire [SEXP_W-1:0] scale_exp_s2 = {{(SEXP_W - EXP_SUM_W) {1'b0}}, exp_large} + exp_offset;

  reg [SUM_W-1:0] magnitude_s2_q;
  reg sign_s2_q;
  reg [SEXP_W-1:0] scale_exp_s2_q;
  reg nan_s2_q;
  reg inf_s2_q;
  reg inf_sign_s2_q;

  always @(posedge clk) begin
    if (load_s2) begin
      magnitude_s2_q <= negative_s2 ? reverse_s2 : sum_s2;
      sign_s2_q <= sign_s2;
      scale_exp_s2_q <= scale_exp_s2;
      nan_s2_q <= nan_result && !aliased;
      inf_s2_q <= inf_result || aliased;
      inf_sign_s2_q <= !aliased && (inf_negative ^ negate);
    end
  end

  // s3: normalise and decide the rounding increment, which s4 adds inside its multiply
  wire [LZ_W-1:0] lz_s3 = leading_zeros(magnitude_s2_q);
  wire [SUM_W-1:0] norm_s3 = magnitude_s2_q << lz_s3;
  wire [MANT_W-1:0] mant_s3 = norm_s3[SUM_W-1-:MANT_W];
  wire guard_s3 = norm_s3[SUM_W-1-MANT_W];
  wire rest_s3 = (norm_s3[SUM_W-2-MANT_W:0] != {(SUM_W - 1 - MANT_W) {1'b0}});
  wire inc_s3 = guard_s3 && (rest_s3 || mant_s3[0]);
  wire zero_s3 = (magnitude_s2_q == {SUM_W{1'b0}});

  // s3: exponent of the scaled result per product position; the numerator has no range of its own
  wire [SEXP_W-1:0] lz_wide_s3 = {{(SEXP_W - LZ_W) {1'b0}}, lz_s3};
  wire [SEXP_W-1:0] d_exp_s3 = scale_exp_s2_q - lz_wide_s3;
  reg [POSITIONS-1:0] d_over_s3;
  reg [POSITIONS-1:0] d_under_s3;
  reg [SEXP_W-1:0] d_exp_pos_s3;
  integer pos;

  always @(*) begin
    for (pos = 0; pos < POSITIONS; pos = pos + 1) begin
      d_exp_pos_s3 = d_exp_s3 + pos[SEXP_W-1:0];
      d_over_s3[pos] = !d_exp_pos_s3[SEXP_W-1] && (d_exp_pos_s3 >= EXP_TOP);
      d_under_s3[pos] = d_exp_pos_s3[SEXP_W-1] || (d_exp_pos_s3 == {SEXP_W{1'b0}});
    end
  end

  reg [CLASS_W-1:0] class_s3;
  reg sign_s3;

  always @(*) begin
    sign_s3 = sign_s2_q;
    if (nan_s2_q) begin
      class_s3 = CLASS_NAN;
    end else if (inf_s2_q) begin
      class_s3 = CLASS_INF;
      sign_s3  = inf_sign_s2_q;
    end else if (zero_s3) begin
      class_s3 = CLASS_ZERO;
    end else begin
      class_s3 = CLASS_NORMAL;
    end
  end

  reg [MANT_W-1:0] mant_s3_q;
  reg inc_s3_q;
  reg [CLASS_W-1:0] class_s3_q;
  reg sign_s3_q;
  reg [EXP_W-1:0] d_exp_s3_q;
  reg [POSITIONS-1:0] d_over_s3_q;
  reg [POSITIONS-1:0] d_under_s3_q;

  always @(posedge clk) begin
    if (load_s3) begin
      mant_s3_q <= mant_s3;
      inc_s3_q <= inc_s3;
      class_s3_q <= class_s3;
      sign_s3_q <= sign_s3;
      d_exp_s3_q <= d_exp_s3[EXP_W-1:0];
      d_over_s3_q <= d_over_s3;
      d_under_s3_q <= d_under_s3;
    end
  end

  // s4: D = N * q truncated, with the rounding increment of N as one more partial product
  wire [SCALED_W-1:0] inc_term_s4 = inc_s3_q ? {{(SCALED_W - Q_W) {1'b0}}, q} : {SCALED_W{1'b0}};
  wire [SCALED_W-1:0] scaled_s4 = mant_s3_q * q + inc_term_s4;
  reg [POS_W-1:0] pos_s4;
  reg [FRAC_W-1:0] frac_s4;

  always @(*) begin
    if (scaled_s4[SCALED_W-1]) begin
      pos_s4  = 2'd3;
      frac_s4 = scaled_s4[SCALED_W-2-:FRAC_W];
    end else if (scaled_s4[SCALED_W-2]) begin
      pos_s4  = 2'd2;
      frac_s4 = scaled_s4[SCALED_W-3-:FRAC_W];
    end else if (scaled_s4[SCALED_W-3]) begin
      pos_s4  = 2'd1;
      frac_s4 = scaled_s4[SCALED_W-4-:FRAC_W];
    end else begin
      pos_s4  = 2'd0;
      frac_s4 = scaled_s4[SCALED_W-5-:FRAC_W];
    end
  end

  wire [ EXP_W-1:0] exp_s4 = d_exp_s3_q + {{(EXP_W - POS_W) {1'b0}}, pos_s4};
  wire [FP32_W-1:0] inf_s4 = {sign_s3_q, EXP_MAX, {FRAC_W{1'b0}}};

  always @(*) begin
    case (class_s3_q)
      CLASS_NAN:  deriv = CANONICAL_NAN;
      CLASS_INF:  deriv = inf_s4;
      CLASS_ZERO: deriv = {FP32_W{1'b0}};
      default: begin
        if (d_over_s3_q[pos_s4]) begin
          deriv = inf_s4;
        end else if (d_under_s3_q[pos_s4]) begin
          deriv = {FP32_W{1'b0}};
        end else begin
          deriv = {sign_s3_q, exp_s4, frac_s4};
        end
      end
    endcase
  end

endmodule
