module cpt_aniso_centre (
    clk,
    stage_load,
    coord,
    major,
    centre
);

  localparam FP32_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = 24;
  localparam SUM_W = 55;
  localparam SPLIT = 30;
  localparam HIGH_W = SUM_W - SPLIT;
  localparam WIDE_W = 80;
  localparam DROP_W = WIDE_W - SUM_W;
  localparam SHIFT_W = 6;
  localparam [SHIFT_W-1:0] SHIFT_MAX = 6'd55;
  localparam DIVIDEND_W = 51;
  localparam REM_W = 27;
  localparam QUOT_W = 28;
  localparam FEED_W = 28;
  localparam LEAD_W = 6;
  localparam STEPS = 5;
  localparam [EXP_W-1:0] EXP_BIAS = 8'd127;

  input clk;
  input [9:2] stage_load;
  input [FP32_W-1:0] coord;
  // major is positive in every cube lane, so its sign is not read
  // verilator lint_off UNUSEDSIGNAL
  input [FP32_W-1:0] major;
  // verilator lint_on UNUSEDSIGNAL
  output [FP32_W-1:0] centre;

  // s2: coord aligned to the major magnitude, then the exact sum coord + major
  // the sum is held in units of 2^(e - 53), e the exponent of major, and bits shifted out
  // below bit 0 are ORed into it
  wire [EXP_W-1:0] major_exp_s1 = major[30:23];
  wire [MANT_W-1:0] major_mant_s1 = {1'b1, major[22:0]};
  wire [EXP_W-1:0] coord_exp_s1 = coord[30:23];
  wire coord_zero_s1 = (coord_exp_s1 == {EXP_W{1'b0}});
  wire [MANT_W-1:0] coord_mant_s1 = coord_zero_s1 ? {MANT_W{1'b0}} : {1'b1, coord[22:0]};
  wire [EXP_W:0] exp_diff_s1 = {1'b0, major_exp_s1} - {1'b0, coord_exp_s1};
  reg [SHIFT_W-1:0] align_shift_s1;

  // a coord above the major magnitude only comes with a quad that is not a cube
  always @(*) begin
    if (exp_diff_s1[EXP_W]) begin
      align_shift_s1 = {SHIFT_W{1'b0}};
    end else if (exp_diff_s1 > {3'b0, SHIFT_MAX}) begin
      align_shift_s1 = SHIFT_MAX;
    end else begin
      align_shift_s1 = exp_diff_s1[SHIFT_W-1:0];
    end
  end

  wire [WIDE_W-1:0] aligned_s1 = {1'b0, coord_mant_s1, {(WIDE_W - MANT_W - 1) {1'b0}}} >>
      align_shift_s1;
  wire [SUM_W-1:0] term_s1 = {
    aligned_s1[WIDE_W-1:DROP_W+1], aligned_s1[DROP_W] | (|aligned_s1[DROP_W-1:0])
  };

  // the low bits of major are zero, so only the high part needs a carry chain
  wire [SPLIT-1:0] term_low_s1 = term_s1[SPLIT-1:0];
  wire [HIGH_W-1:0] term_high_s1 = term_s1[SUM_W-1:SPLIT];
  wire [HIGH_W-1:0] major_high_s1 = {1'b0, major_mant_s1};
  wire borrow_s1 = |term_low_s1;
  wire [SPLIT-1:0] diff_low_s1 = ~term_low_s1 + {{(SPLIT - 1) {1'b0}}, 1'b1};
  wire [HIGH_W-1:0] diff_high_s1 = major_high_s1 - term_high_s1 - {{(HIGH_W - 1) {1'b0}}, borrow_s1};
  wire [HIGH_W-1:0] add_high_s1 = major_high_s1 + term_high_s1;
  wire subtract_s1 = coord[31];

  reg [SUM_W-1:0] sum_s2_q;
  reg [FRAC_W-1:0] divisor_q[2:8];

  always @(posedge clk) begin
    if (stage_load[2]) begin
      sum_s2_q <= subtract_s1 ? {diff_high_s1, diff_low_s1} : {add_high_s1, term_low_s1};
      divisor_q[2] <= major[22:0];
    end
  end

  // s3: sum normalised, first remainder x / 4 with the rest of x fed in later
  function [LEAD_W-1:0] leading_zeros;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      leading_zeros = SUM_W[LEAD_W-1:0];
      for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = SUM_W[LEAD_W-1:0] - 1'b1 - bit_index[LEAD_W-1:0];
        end
      end
    end
  endfunction

  wire [LEAD_W-1:0] lead_s2 = leading_zeros(sum_s2_q);
  wire [SUM_W-1:0] normal_s2 = sum_s2_q << lead_s2;
  wire [DIVIDEND_W-1:0] dividend_s2 = normal_s2[SUM_W-1:SUM_W-DIVIDEND_W];

  reg [REM_W-1:0] first_sum_s3_q;
  reg [FEED_W-1:0] feed_q[3:7];
  reg sticky_q[3:8];
  reg zero_q[3:8];
  reg [EXP_W-1:0] exp_q[3:8];

  always @(posedge clk) begin
    if (stage_load[3]) begin
      first_sum_s3_q <= {{(REM_W - DIVIDEND_W + FEED_W) {1'b0}}, dividend_s2[DIVIDEND_W-1:FEED_W]};
      feed_q[3] <= dividend_s2[FEED_W-1:0];
      sticky_q[3] <= |normal_s2[SUM_W-DIVIDEND_W-1:0];
      zero_q[3] <= (sum_s2_q == {SUM_W{1'b0}});
      exp_q[3] <= EXP_BIAS - {2'b0, lead_s2};
    end
  end

  // s4 to s8: 28 radix-2 SRT iterations, six a cycle then five
  reg [REM_W-1:0] rem_sum_q[4:8];
  reg [REM_W-1:0] rem_carry_q[4:8];
  reg [QUOT_W-1:0] quot_q[4:8];
  reg [QUOT_W-1:0] quot_minus_q[4:8];
  integer stage;

  always @(posedge clk) begin
    for (stage = 3; stage <= 8; stage = stage + 1) begin
      if (stage_load[stage]) begin
        divisor_q[stage] <= divisor_q[stage-1];
      end
    end
    for (stage = 4; stage <= 8; stage = stage + 1) begin
      if (stage_load[stage]) begin
        sticky_q[stage] <= sticky_q[stage-1];
        zero_q[stage] <= zero_q[stage-1];
        exp_q[stage] <= exp_q[stage-1];
        if (stage <= 7) begin
          feed_q[stage] <= feed_q[stage-1];
        end
      end
    end
  end

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_srt
      localparam ITERATIONS = (step < 3) ? 6 : 5;
      localparam DONE = (step < 3) ? 6 * step : 18 + 5 * (step - 3);
      localparam STAGE = step + 3;

      wire [ REM_W-1:0] sum_in;
      wire [ REM_W-1:0] carry_in;
      wire [QUOT_W-1:0] quot_in;
      wire [QUOT_W-1:0] quot_minus_in;
      wire [ REM_W-1:0] sum_out;
      wire [ REM_W-1:0] carry_out;
      wire [QUOT_W-1:0] quot_out;
      wire [QUOT_W-1:0] quot_minus_out;

      if (step == 0) begin : g_first
        assign sum_in = first_sum_s3_q;
        assign carry_in = {REM_W{1'b0}};
        assign quot_in = {QUOT_W{1'b0}};
        assign quot_minus_in = {QUOT_W{1'b0}};
      end else begin : g_next
        assign sum_in = rem_sum_q[STAGE];
        assign carry_in = rem_carry_q[STAGE];
        assign quot_in = quot_q[STAGE];
        assign quot_minus_in = quot_minus_q[STAGE];
      end

      cpt_aniso_centre_srt #(
          .ITERATIONS(ITERATIONS)
      ) u_srt (
          .rem_sum(sum_in),
          .rem_carry(carry_in),
          .quotient(quot_in),
          .quotient_minus(quot_minus_in),
          .feed(feed_q[STAGE][FEED_W-1-DONE-:ITERATIONS]),
          .divisor({4'b0001, divisor_q[STAGE]}),
          .next_sum(sum_out),
          .next_carry(carry_out),
          .next_quotient(quot_out),
          .next_quotient_minus(quot_minus_out)
      );

      always @(posedge clk) begin
        if (stage_load[STAGE+1]) begin
          rem_sum_q[STAGE+1] <= sum_out;
          rem_carry_q[STAGE+1] <= carry_out;
          quot_q[STAGE+1] <= quot_out;
          quot_minus_q[STAGE+1] <= quot_minus_out;
        end
      end
    end
  endgenerate

  // s9: remainder sign and exactness, then rounding of both quotient candidates
  function [FP32_W-1:0] round_quotient;
    input [QUOT_W-1:0] quotient;
    input inexact;
    input [EXP_W-1:0] exp_high;
    reg [MANT_W-1:0] mant;
    reg round_bit;
    reg sticky;
    reg [EXP_W-1:0] exp_value;
    reg [MANT_W:0] rounded;
    begin
      if (quotient[QUOT_W-1]) begin
        mant = quotient[QUOT_W-1:QUOT_W-MANT_W];
        round_bit = quotient[QUOT_W-MANT_W-1];
        sticky = (|quotient[QUOT_W-MANT_W-2:0]) || inexact;
        exp_value = exp_high;
      end else begin
        mant = quotient[QUOT_W-2:QUOT_W-MANT_W-1];
        round_bit = quotient[QUOT_W-MANT_W-2];
        sticky = (|quotient[QUOT_W-MANT_W-3:0]) || inexact;
        exp_value = exp_high - 1'b1;
      end
      rounded = {1'b0, mant} + {{MANT_W{1'b0}}, round_bit && (sticky || mant[0])};
      if (rounded[MANT_W]) begin
        round_quotient = {1'b0, exp_value + 1'b1, {FRAC_W{1'b0}}};
      end else begin
        round_quotient = {1'b0, exp_value, rounded[FRAC_W-1:0]};
      end
    end
  endfunction

  // a + b == 0 modulo 2^n without a carry chain
  function sum_is_zero;
    input [REM_W-1:0] first;
    input [REM_W-1:0] second;
    begin
      sum_is_zero = ((first ^ second) == {first[REM_W-2:0] | second[REM_W-2:0], 1'b0});
    end
  endfunction

  wire [REM_W-1:0] divisor_s8 = {4'b0001, divisor_q[8]};
  wire [REM_W-1:0] rem_s8 = rem_sum_q[8] + rem_carry_q[8];
  wire rem_negative_s8 = rem_s8[REM_W-1];
  wire [REM_W-1:0] plus_sum_s8 = rem_sum_q[8] ^ rem_carry_q[8] ^ divisor_s8;
  wire [REM_W-1:0] plus_carry_s8 = {
    (rem_sum_q[8][REM_W-2:0] & rem_carry_q[8][REM_W-2:0]) |
    (rem_sum_q[8][REM_W-2:0] & divisor_s8[REM_W-2:0]) |
    (rem_carry_q[8][REM_W-2:0] & divisor_s8[REM_W-2:0]),
    1'b0
  };

  // a negative remainder of exactly minus the divisor leaves quot_minus exact
  wire exact_s8 = sum_is_zero(rem_sum_q[8], rem_carry_q[8]);
  wire exact_minus_s8 = sum_is_zero(plus_sum_s8, plus_carry_s8);
  wire [FP32_W-1:0] round_s8 = round_quotient(quot_q[8], !exact_s8 || sticky_q[8], exp_q[8]);
  wire [FP32_W-1:0] round_minus_s8 = round_quotient(
      quot_minus_q[8], !exact_minus_s8 || sticky_q[8], exp_q[8]
  );

  reg [FP32_W-1:0] centre_s9_q;

  always @(posedge clk) begin
    if (stage_load[9]) begin
      if (zero_q[8]) begin
        centre_s9_q <= {FP32_W{1'b0}};
      end else begin
        centre_s9_q <= rem_negative_s8 ? round_minus_s8 : round_s8;
      end
    end
  end

  assign centre = centre_s9_q;

endmodule
