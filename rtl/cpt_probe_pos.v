module cpt_probe_pos (
    clk,
    load,
    centre,
    step,
    offset_sign,
    offset_mag,
    position
);

  localparam FP32_W = 32;
  localparam MANT_W = 24;
  localparam WIDE_W = 28;
  localparam ALIGN_W = WIDE_W + 3;
  localparam SUM_W = 32;
  localparam EXP_W = 10;
  localparam RES_EXP_W = 11;
  localparam OFFSET_W = 4;
  localparam TZ_W = 5;
  localparam [FP32_W-1:0] QNAN = 32'h7fc00000;

  input clk;
  input load;
  input [FP32_W-1:0] centre;
  input [FP32_W-1:0] step;
  input offset_sign;
  input [OFFSET_W-1:0] offset_mag;
  output reg [FP32_W-1:0] position;

  // centre + (offset / 2) * step with a single rounding

  // operand classes, subnormals read as zero
  wire centre_sign = centre[31];
  wire [7:0] centre_exp = centre[30:23];
  wire centre_zero = (centre_exp == 8'd0);
  wire centre_inf = (centre_exp == 8'd255) && (centre[22:0] == 23'd0);
  wire centre_nan = (centre_exp == 8'd255) && (centre[22:0] != 23'd0);
  wire [7:0] step_exp = step[30:23];
  wire step_zero = (step_exp == 8'd0);
  wire step_inf = (step_exp == 8'd255) && (step[22:0] == 23'd0);
  wire step_nan = (step_exp == 8'd255) && (step[22:0] != 23'd0);
  wire offset_none = (offset_mag == 4'd0) || step_zero;

  // exact offset, not normalised: bit 27 of the product weighs 2^(step_exp - 124), so the
  // operands are ordered by exponent while the product forms
  // the product is taken as two base-4 digits of the magnitude, with three times the
  // mantissa formed beside the magnitude, so that only one add follows it
  wire [WIDE_W-1:0] step_mant = {4'b0, 1'b1, step[22:0]};
  wire [WIDE_W-1:0] step_mant3 = step_mant + {step_mant[WIDE_W-2:0], 1'b0};
  reg [WIDE_W-1:0] off_low;
  reg [WIDE_W-1:0] off_high;

  always @(*) begin
    case (offset_mag[1:0])
      2'd0: off_low = {WIDE_W{1'b0}};
      2'd1: off_low = step_mant;
      2'd2: off_low = {step_mant[WIDE_W-2:0], 1'b0};
      default: off_low = step_mant3;
    endcase
    case (offset_mag[3:2])
      2'd0: off_high = {WIDE_W{1'b0}};
      2'd1: off_high = {step_mant[WIDE_W-3:0], 2'b0};
      2'd2: off_high = {step_mant[WIDE_W-4:0], 3'b0};
      default: off_high = {step_mant3[WIDE_W-3:0], 2'b0};
    endcase
  end

  wire [WIDE_W-1:0] off_mant = off_low + off_high;
  wire off_sign = step[31] ^ offset_sign;
  wire [EXP_W-1:0] off_exp = {2'b0, step_exp} + 10'd3;
  wire [EXP_W-1:0] centre_exp_wide = {2'b0, centre_exp};
  wire [WIDE_W-1:0] centre_mant = centre_zero ? {WIDE_W{1'b0}} : {1'b1, centre[22:0], 4'b0};

  // order by exponent, align the smaller with a sticky bit; bits are only lost when the
  // smaller operand is below 1/8 of the larger, so a sticky in the lowest bit rounds exactly
  wire off_big = off_exp > centre_exp_wide;
  wire [EXP_W-1:0] big_exp = off_big ? off_exp : centre_exp_wide;
  wire [EXP_W-1:0] exp_gap = off_big ? off_exp - centre_exp_wide : centre_exp_wide - off_exp;
  wire [WIDE_W-1:0] big_mant = off_big ? off_mant : centre_mant;
  wire [WIDE_W-1:0] small_mant = off_big ? centre_mant : off_mant;
  wire big_sign = off_big ? off_sign : centre_sign;
  wire small_sign = off_big ? centre_sign : off_sign;
  wire [5:0] align_shift = (exp_gap > 10'd32) ? 6'd32 : exp_gap[5:0];
  wire [ALIGN_W+SUM_W-1:0] small_wide = {small_mant, 3'b0, {SUM_W{1'b0}}} >> align_shift;
  // sticky bit from trailing zeros, so that it does not wait for the product and the
  // shift. bit j of the smaller operand falls below the kept bits when j + 4 <= shift, and
  // the trailing zeros of the offset are those of the step mantissa plus those of the
  // offset magnitude.
  reg [TZ_W-1:0] step_tz;
  reg [TZ_W-1:0] centre_tz;
  reg [TZ_W-1:0] mag_tz;
  integer tz_index;

  always @(*) begin
    step_tz = 5'd23;
    centre_tz = 5'd23;
    for (tz_index = 22; tz_index >= 0; tz_index = tz_index - 1) begin
      if (step[tz_index]) begin
        step_tz = tz_index[TZ_W-1:0];
      end
      if (centre[tz_index]) begin
        centre_tz = tz_index[TZ_W-1:0];
      end
    end
    mag_tz = 5'd0;
    for (tz_index = OFFSET_W - 1; tz_index >= 0; tz_index = tz_index - 1) begin
      if (offset_mag[tz_index]) begin
        mag_tz = tz_index[TZ_W-1:0];
      end
    end
  end

  wire [TZ_W:0] off_tz = {1'b0, step_tz} + {1'b0, mag_tz};
  wire [TZ_W:0] centre_wide_tz = {1'b0, centre_tz} + 6'd4;
  wire small_nonzero = off_big ? !centre_zero : (offset_mag != 4'd0);
  wire [TZ_W:0] small_tz = off_big ? centre_wide_tz : off_tz;
  wire small_sticky = small_nonzero && (small_tz + 6'd4 <= align_shift);
  wire [ALIGN_W-1:0] small_aligned = {
    small_wide[ALIGN_W+SUM_W-1:SUM_W+1], small_wide[SUM_W] | small_sticky
  };

  // special results
  wire off_inf = step_inf && (offset_mag != 4'd0);
  wire off_nan = step_nan && (offset_mag != 4'd0);
  wire special_nan = centre_nan || off_nan || (centre_inf && off_inf && (centre_sign != off_sign));
  wire special_inf = centre_inf || off_inf;
  wire special_inf_sign = centre_inf ? centre_sign : off_sign;
  wire [FP32_W-1:0] centre_flushed = centre_zero ? {centre_sign, 31'b0} : centre;

  // stage register
  reg [WIDE_W-1:0] big_mant_q;
  reg [ALIGN_W-1:0] small_aligned_q;
  reg [EXP_W-1:0] big_exp_q;
  reg big_sign_q;
  reg subtract_q;
  reg pass_q;
  reg nan_q;
  reg inf_q;
  reg inf_sign_q;
  reg [FP32_W-1:0] centre_q;

  always @(posedge clk) begin
    if (load) begin
      big_mant_q <= big_mant;
      small_aligned_q <= small_aligned;
      big_exp_q <= big_exp;
      big_sign_q <= big_sign;
      subtract_q <= big_sign ^ small_sign;
      pass_q <= offset_none && !special_nan && !special_inf;
      nan_q <= special_nan;
      inf_q <= special_inf;
      inf_sign_q <= special_inf_sign;
      centre_q <= centre_flushed;
    end
  end

  // the offset can be the smaller operand although its exponent is larger, so the
  // difference is formed both ways
  wire [SUM_W-1:0] big_wide = {1'b0, big_mant_q, 3'b0};
  wire [SUM_W-1:0] small_sum = {1'b0, small_aligned_q};
  wire [SUM_W-1:0] sum_add = big_wide + small_sum;
  wire [SUM_W-1:0] sum_sub = big_wide - small_sum;
  wire [SUM_W-1:0] sum_rev = small_sum - big_wide;
  wire sum_negative = subtract_q && sum_sub[SUM_W-1];
  wire [SUM_W-1:0] sum_mag = !subtract_q ? sum_add : (sum_negative ? sum_rev : sum_sub);
  wire sum_sign = big_sign_q ^ sum_negative;

  // normalise
  reg [4:0] sum_lead;
  integer bit_index;

  always @(*) begin
    sum_lead = 5'd0;
    for (bit_index = 1; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (sum_mag[bit_index]) begin
        sum_lead = bit_index[4:0];
      end
    end
  end

  wire [SUM_W-1:0] sum_norm = sum_mag << (5'd31 - sum_lead);

  // round to nearest even, exponent range unbounded until the flush below
  wire round_bit = sum_norm[7];
  wire sticky_bit = |sum_norm[6:0];
  wire round_up = round_bit && (sticky_bit || sum_norm[8]);
  wire [MANT_W:0] mant_rounded = {1'b0, sum_norm[SUM_W-1:8]} + {{MANT_W{1'b0}}, round_up};
  wire [RES_EXP_W-1:0] res_exp = {1'b0, big_exp_q} + {6'b0, sum_lead} +
      {10'b0, mant_rounded[MANT_W]} - 11'd30;
  wire res_zero = (sum_mag == {SUM_W{1'b0}});
  wire res_underflow = res_exp[RES_EXP_W-1] || (res_exp == {RES_EXP_W{1'b0}});
  wire res_overflow = !res_exp[RES_EXP_W-1] && (res_exp >= 11'd255);
  wire [22:0] res_fraction = mant_rounded[MANT_W] ? 23'd0 : mant_rounded[22:0];

  always @(*) begin
    if (nan_q) begin
      position = QNAN;
    end else if (inf_q) begin
      position = {inf_sign_q, 8'hff, 23'd0};
    end else if (pass_q) begin
      position = centre_q;
    end else if (res_zero) begin
      position = {FP32_W{1'b0}};
    end else if (res_underflow) begin
      position = {sum_sign, 31'b0};
    end else if (res_overflow) begin
      position = {sum_sign, 8'hff, 23'd0};
    end else begin
      position = {sum_sign, res_exp[7:0], res_fraction};
    end
  end

endmodule
