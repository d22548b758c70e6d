module cpt_aniso_count (
    clk,
    load_s5,
    load_s6,
    load_s7,
    load_s8,
    radius_exp_s4,
    radius_mant_s4,
    major_exp_s4,
    scaled_major_s4,
    blur_s4,
    length_factor_s6,
    rule_s6,
    max_probes_s6,
    thresholds_s6,
    length_factor_s7,
    rule_s7,
    log_blur_s7,
    clamp_log_s7,
    clamp_factor_s7,
    lod_raw_s8,
    count_s8,
    row_s8,
    factor_s8
);

  localparam VECTORS = 4;
  localparam EXP_W = 8;
  localparam RADIUS_W = 9;
  localparam SCALED_W = 19;
  localparam FACTOR_IN_W = 10;
  localparam RCP_W = 11;
  localparam LOG_W = 18;
  localparam BLURRED_W = RADIUS_W + FACTOR_IN_W;
  localparam RATIO_W = 17;
  localparam RATIO_EXT_W = 28;
  localparam MINOR_W = 20;
  localparam ONE_MINUS_W = 17;
  localparam PART_W = FACTOR_IN_W + ONE_MINUS_W;
  localparam THRESH_N = 17;
  localparam THRESH_W = 25;
  localparam COUNT_W = 5;
  localparam ROW_W = 6;
  localparam STEP_W = 16;
  localparam TWO_W = 17;
  localparam INV_W = 13;
  localparam WIDE_W = 29;
  localparam LTW_W = 11;
  localparam LOD_W = 14;
  localparam [EXP_W-1:0] EXP_BIAS = 8'd128;
  localparam [RADIUS_W-1:0] RADIUS_ONE = 9'd256;
  localparam [RATIO_W-1:0] RATIO_ONE = 17'd1024;
  localparam [RATIO_W-1:0] RATIO_MAX = 17'h1ffff;
  localparam [ONE_MINUS_W-1:0] UNIT = 17'h10000;
  localparam [LOG_W-1:0] LOD_LOW = -18'sd8192;
  localparam [LOG_W-1:0] LOD_HIGH = 18'sd8191;
  localparam STEP_SHIFT = 22;

  input clk;
  input load_s5;
  input load_s6;
  input load_s7;
  input load_s8;
  input [VECTORS*EXP_W-1:0] radius_exp_s4;
  input [VECTORS*RADIUS_W-1:0] radius_mant_s4;
  input [EXP_W-1:0] major_exp_s4;
  input [SCALED_W-1:0] scaled_major_s4;
  input [FACTOR_IN_W-1:0] blur_s4;
  input [FACTOR_IN_W-1:0] length_factor_s6;
  input rule_s6;
  input [COUNT_W-1:0] max_probes_s6;
  input [THRESH_N*THRESH_W-1:0] thresholds_s6;
  input [FACTOR_IN_W-1:0] length_factor_s7;
  input rule_s7;
  input [LOG_W-1:0] log_blur_s7;
  input [LOG_W-1:0] clamp_log_s7;
  input [STEP_W-1:0] clamp_factor_s7;
  output [LOD_W-1:0] lod_raw_s8;
  output [COUNT_W-1:0] count_s8;
  output [ROW_W-1:0] row_s8;
  output [STEP_W-1:0] factor_s8;

  integer vec;

  // s5: candidates raised to one texel
  reg [EXP_W-1:0] cand_exp[0:VECTORS-1];
  reg [RADIUS_W-1:0] cand_mant[0:VECTORS-1];
  reg [BLURRED_W-1:0] cand_blur[0:VECTORS-1];

  always @(*) begin
    for (vec = 0; vec < VECTORS; vec = vec + 1) begin
      if ({radius_exp_s4[vec*EXP_W+:EXP_W], radius_mant_s4[vec*RADIUS_W+:RADIUS_W]} <
          {EXP_BIAS, RADIUS_ONE}) begin
        cand_exp[vec]  = EXP_BIAS;
        cand_mant[vec] = RADIUS_ONE;
      end else begin
        cand_exp[vec]  = radius_exp_s4[vec*EXP_W+:EXP_W];
        cand_mant[vec] = radius_mant_s4[vec*RADIUS_W+:RADIUS_W];
      end
      cand_blur[vec] = {{FACTOR_IN_W{1'b0}}, cand_mant[vec]} * {{RADIUS_W{1'b0}}, blur_s4};
    end
  end

  // s5: minor radius, smallest candidate
  wire pick_x = {cand_exp[0], cand_mant[0]} <= {cand_exp[1], cand_mant[1]};
  wire pick_s = {cand_exp[2], cand_mant[2]} <= {cand_exp[3], cand_mant[3]};
  wire [EXP_W-1:0] pair_xy_exp = pick_x ? cand_exp[0] : cand_exp[1];
  wire [RADIUS_W-1:0] pair_xy_mant = pick_x ? cand_mant[0] : cand_mant[1];
  wire [BLURRED_W-1:0] pair_xy_blur = pick_x ? cand_blur[0] : cand_blur[1];
  wire [EXP_W-1:0] pair_sd_exp = pick_s ? cand_exp[2] : cand_exp[3];
  wire [RADIUS_W-1:0] pair_sd_mant = pick_s ? cand_mant[2] : cand_mant[3];
  wire [BLURRED_W-1:0] pair_sd_blur = pick_s ? cand_blur[2] : cand_blur[3];
  wire pick_xy = {pair_xy_exp, pair_xy_mant} <= {pair_sd_exp, pair_sd_mant};
  wire [EXP_W-1:0] minor_exp_s5 = pick_xy ? pair_xy_exp : pair_sd_exp;
  wire [RADIUS_W-1:0] minor_mant_s5 = pick_xy ? pair_xy_mant : pair_sd_mant;
  wire [BLURRED_W-1:0] minor_blur_s5 = pick_xy ? pair_xy_blur : pair_sd_blur;

  // s5: lengthFactor product normalised, lead at bit 8 to 18
  reg [4:0] scaled_lead;
  integer bit_index;

  always @(*) begin
    scaled_lead = 5'd8;
    for (bit_index = 9; bit_index < SCALED_W; bit_index = bit_index + 1) begin
      if (scaled_major_s4[bit_index]) begin
        scaled_lead = bit_index[4:0];
      end
    end
  end

  // bits above the leading one are zero
  // verilator lint_off UNUSEDSIGNAL
  wire [SCALED_W-1:0] scaled_norm = scaled_major_s4 >> (scaled_lead - 5'd8);
  // verilator lint_on UNUSEDSIGNAL
  wire [EXP_W-1:0] scaled_exp_s5 = major_exp_s4 + {3'b0, scaled_lead} - 8'd16;
  wire [RADIUS_W-1:0] scaled_mant_s5 = scaled_norm[RADIUS_W-1:0];

  // s5: table lookups
  wire [RCP_W-1:0] minor_rcp_s5;
  wire [RCP_W-1:0] scaled_rcp_s5;
  wire [7:0] minor_log_frac_s5;
  wire [7:0] scaled_log_frac_s5;

  cpt_aniso_rcp u_minor_rcp (
      .mantissa  (minor_mant_s5[7:0]),
      .reciprocal(minor_rcp_s5)
  );

  cpt_aniso_rcp u_scaled_rcp (
      .mantissa  (scaled_mant_s5[7:0]),
      .reciprocal(scaled_rcp_s5)
  );

  cpt_aniso_log2 u_minor_log (
      .fraction(minor_mant_s5[7:0]),
      .log2_fraction(minor_log_frac_s5)
  );

  cpt_aniso_log2 u_scaled_log (
      .fraction(scaled_mant_s5[7:0]),
      .log2_fraction(scaled_log_frac_s5)
  );

  reg [EXP_W-1:0] minor_exp_s5_q;
  reg [RADIUS_W-1:0] minor_mant_s5_q;
  reg [BLURRED_W-1:0] minor_blur_s5_q;
  reg [RCP_W-1:0] minor_rcp_s5_q;
  reg [LOG_W-1:0] minor_log_s5_q;
  reg [EXP_W-1:0] scaled_exp_s5_q;
  reg [RADIUS_W-1:0] scaled_mant_s5_q;
  reg [RCP_W-1:0] scaled_rcp_s5_q;
  reg [LOG_W-1:0] scaled_log_s5_q;

  always @(posedge clk) begin
    if (load_s5) begin
      minor_exp_s5_q <= minor_exp_s5;
      minor_mant_s5_q <= minor_mant_s5;
      minor_blur_s5_q <= minor_blur_s5;
      minor_rcp_s5_q <= minor_rcp_s5;
      minor_log_s5_q <= {({2'b0, minor_exp_s5} - {2'b0, EXP_BIAS}), 8'b0} +
          {10'b0, minor_log_frac_s5};
      scaled_exp_s5_q <= scaled_exp_s5;
      scaled_mant_s5_q <= scaled_mant_s5;
      scaled_rcp_s5_q <= scaled_rcp_s5;
      scaled_log_s5_q <= {({2'b0, scaled_exp_s5} - {2'b0, EXP_BIAS}), 8'b0} +
          {10'b0, scaled_log_frac_s5};
    end
  end

  // s6: major radius, ratio and linear minor over major, both choices formed ahead of the compare
  wire scaled_wins = {scaled_exp_s5_q, scaled_mant_s5_q} > {minor_exp_s5_q, minor_mant_s5_q};
  wire [EXP_W-1:0] exp_diff = scaled_exp_s5_q - minor_exp_s5_q;
  wire far_apart = (exp_diff >= 8'd8);
  wire [RATIO_EXT_W-1:0] ratio_product = {
    {(RATIO_EXT_W - 20) {1'b0}}, ({11'b0, scaled_mant_s5_q} * {9'b0, minor_rcp_s5_q})
  };
  // verilator lint_off UNUSEDSIGNAL
  wire [RATIO_EXT_W-1:0] ratio_shifted = ratio_product << exp_diff[2:0];
  // verilator lint_on UNUSEDSIGNAL
  wire [RATIO_EXT_W-9:0] ratio_scaled = ratio_shifted[RATIO_EXT_W-1:8];
  wire [RATIO_W-1:0] ratio_scaled_sat = (far_apart || (ratio_scaled > {3'b0, RATIO_MAX})) ?
      RATIO_MAX : ratio_scaled[RATIO_W-1:0];
  wire [RATIO_W-1:0] ratio_s6 = scaled_wins ? ratio_scaled_sat : RATIO_ONE;

  wire [19:0] minor_by_scaled = {11'b0, minor_mant_s5_q} * {9'b0, scaled_rcp_s5_q};
  wire [19:0] minor_by_minor = {11'b0, minor_mant_s5_q} * {9'b0, minor_rcp_s5_q};
  wire [29:0] blur_by_scaled = {11'b0, minor_blur_s5_q} * {19'b0, scaled_rcp_s5_q};
  wire [29:0] blur_by_minor = {11'b0, minor_blur_s5_q} * {19'b0, minor_rcp_s5_q};
  // shifts of 32 or more leave nothing, so the difference saturates there
  wire [5:0] near_shift = (exp_diff >= 8'd30) ? 6'd32 : {1'b0, exp_diff[4:0]} + 6'd2;
  wire [5:0] blur_shift = (exp_diff >= 8'd22) ? 6'd32 : {1'b0, exp_diff[4:0]} + 6'd10;
  wire [MINOR_W-1:0] ratio_minor_s6 = scaled_wins ? minor_by_scaled >> near_shift :
      minor_by_minor >> 2;
  // the quotient stays below 2^20, because the blurred radius is below 2^19
  // verilator lint_off UNUSEDSIGNAL
  wire [29:0] blur_scaled_shifted = blur_by_scaled >> blur_shift;
  wire [29:0] blur_minor_shifted = blur_by_minor >> 10;
  // verilator lint_on UNUSEDSIGNAL
  wire [MINOR_W-1:0] ratio_blur_s6 = scaled_wins ? blur_scaled_shifted[MINOR_W-1:0] :
      blur_minor_shifted[MINOR_W-1:0];
  wire [LOG_W-1:0] major_log_s6 = scaled_wins ? scaled_log_s5_q : minor_log_s5_q;

  reg [RATIO_W-1:0] ratio_s6_q;
  reg [MINOR_W-1:0] ratio_minor_s6_q;
  reg [MINOR_W-1:0] ratio_blur_s6_q;
  reg [LOG_W-1:0] major_log_s6_q;
  reg [LOG_W-1:0] minor_log_s6_q;

  always @(posedge clk) begin
    if (load_s6) begin
      ratio_s6_q <= ratio_s6;
      ratio_minor_s6_q <= ratio_minor_s6;
      ratio_blur_s6_q <= ratio_blur_s6;
      major_log_s6_q <= major_log_s6;
      minor_log_s6_q <= minor_log_s5_q;
    end
  end

  // s7: round-to-nearest count
  wire [RATIO_W:0] nearest_x = {ratio_s6_q, 1'b0} - 18'd512;
  wire [7:0] nearest_n = nearest_x[RATIO_W:10];
  wire nearest_over = (nearest_n > {3'b0, max_probes_s6});
  wire nearest_widen = nearest_over || (nearest_x[9:0] > 10'd512);
  wire [COUNT_W-1:0] nearest_count = nearest_over ? max_probes_s6 : nearest_n[COUNT_W-1:0];

  // s7: ceiling count, the compares form a thermometer code
  wire [THRESH_W-1:0] ratio_wide = {1'b0, ratio_s6_q, 7'b0};
  reg [COUNT_W-1:0] ceiling_c;
  integer k;

  always @(*) begin
    ceiling_c = 5'd0;
    for (k = 0; k < THRESH_N; k = k + 1) begin
      if (thresholds_s6[k*THRESH_W+:THRESH_W] < ratio_wide) begin
        ceiling_c = ceiling_c + 5'd1;
      end
    end
  end

  wire ceiling_clamped = (ceiling_c > max_probes_s6);
  wire [COUNT_W-1:0] ceiling_count = ceiling_clamped ? max_probes_s6 :
      ((ceiling_c == 5'd0) ? 5'd1 : ceiling_c);
  wire [COUNT_W-1:0] count_s7 = rule_s6 ? ceiling_count : nearest_count;
  wire adjust_s7 = rule_s6 ? ceiling_clamped : nearest_widen;

  // s7: weight row, fProbes in quarters held to the count's four rows
  wire [9:0] quarters = ratio_s6_q[RATIO_W-1:7] - 10'd4;
  wire [9:0] row_low = {3'b0, count_s7, 2'b0} - 10'd3;
  wire [9:0] row_high = {3'b0, count_s7, 2'b0};
  wire [9:0] row_held = (quarters < row_low) ? row_low : ((quarters > row_high) ? row_high :
      quarters);
  // verilator lint_off UNUSEDSIGNAL
  wire [9:0] row_full = row_held - 10'd4;
  // verilator lint_on UNUSEDSIGNAL
  wire [ROW_W-1:0] row_s7 = row_full[ROW_W-1:0];

  // s7: lengthFactor times one minus each linear ratio
  wire [ONE_MINUS_W-1:0] minor_left = (ratio_minor_s6_q >= {3'b0, UNIT}) ?
      {ONE_MINUS_W{1'b0}} : UNIT - ratio_minor_s6_q[ONE_MINUS_W-1:0];
  wire [ONE_MINUS_W-1:0] blur_left = (ratio_blur_s6_q >= {3'b0, UNIT}) ? {ONE_MINUS_W{1'b0}} :
      UNIT - ratio_blur_s6_q[ONE_MINUS_W-1:0];

  reg [COUNT_W-1:0] count_s7_q;
  reg adjust_s7_q;
  reg [ROW_W-1:0] row_s7_q;
  reg [PART_W-1:0] minor_part_s7_q;
  reg [PART_W-1:0] blur_part_s7_q;
  reg [MINOR_W-1:0] ratio_blur_s7_q;
  reg [LOG_W-1:0] major_log_s7_q;
  reg [LOG_W-1:0] minor_log_s7_q;

  always @(posedge clk) begin
    if (load_s7) begin
      count_s7_q <= count_s7;
      adjust_s7_q <= adjust_s7;
      row_s7_q <= row_s7;
      minor_part_s7_q <= {{ONE_MINUS_W{1'b0}}, length_factor_s6} *
          {{FACTOR_IN_W{1'b0}}, minor_left};
      blur_part_s7_q <= {{ONE_MINUS_W{1'b0}}, length_factor_s6} * {{FACTOR_IN_W{1'b0}}, blur_left};
      ratio_blur_s7_q <= ratio_blur_s6_q;
      major_log_s7_q <= major_log_s6_q;
      minor_log_s7_q <= minor_log_s6_q;
    end
  end

  // s8: tables of the count
  wire [ TWO_W-1:0] two_over;
  wire [ INV_W-1:0] inverse;
  wire [WIDE_W-1:0] wide_factor;
  wire [ LTW_W-1:0] log_two_over;

  cpt_aniso_two_over u_two_over (
      .count(count_s7_q),
      .two_over(two_over)
  );

  cpt_aniso_inv u_inv (
      .count  (count_s7_q),
      .inverse(inverse)
  );

  cpt_aniso_wide_step u_wide_step (
      .count (count_s7_q),
      .factor(wide_factor)
  );

  cpt_aniso_log_two_over u_log_two_over (
      .count(count_s7_q),
      .log_two_over(log_two_over)
  );

  // s8: step factor for each widening case, truncated to 13 fraction bits
  // verilator lint_off UNUSEDSIGNAL
  wire [PART_W+INV_W-1:0] minor_step = {{INV_W{1'b0}}, minor_part_s7_q} * {{PART_W{1'b0}}, inverse};
  wire [PART_W+INV_W-1:0] blur_step = {{INV_W{1'b0}}, blur_part_s7_q} * {{PART_W{1'b0}}, inverse};
  wire [FACTOR_IN_W+WIDE_W-1:0] wide_step = {{WIDE_W{1'b0}}, length_factor_s7} *
      {{FACTOR_IN_W{1'b0}}, wide_factor};
  // verilator lint_on UNUSEDSIGNAL
  wire [STEP_W-1:0] minor_step_k = minor_step[STEP_SHIFT+:STEP_W];
  wire [STEP_W-1:0] blur_step_k = blur_step[STEP_SHIFT+:STEP_W];
  wire [STEP_W-1:0] wide_step_k = wide_step[STEP_SHIFT+:STEP_W];
  wire two_over_smaller = ({3'b0, two_over} <= ratio_blur_s7_q);
  reg [STEP_W-1:0] factor_pick;

  always @(*) begin
    if (!rule_s7) begin
      factor_pick = adjust_s7_q ? wide_step_k : minor_step_k;
    end else if (adjust_s7_q) begin
      factor_pick = clamp_factor_s7;
    end else begin
      factor_pick = two_over_smaller ? wide_step_k : blur_step_k;
    end
  end

  // s8: log2 of the widened minor radius
  wire [LOG_W-1:0] log_two_over_wide = {{(LOG_W - LTW_W) {log_two_over[LTW_W-1]}}, log_two_over};
  wire signed [LOG_W-1:0] widened_log = major_log_s7_q + log_two_over_wide;
  wire signed [LOG_W-1:0] blurred_log = minor_log_s7_q + log_blur_s7;
  wire signed [LOG_W-1:0] clamped_log = major_log_s7_q + clamp_log_s7;
  reg signed [LOG_W-1:0] minor_lod;

  always @(*) begin
    if (!rule_s7) begin
      minor_lod = adjust_s7_q ? widened_log : minor_log_s7_q;
    end else if (adjust_s7_q) begin
      minor_lod = clamped_log;
    end else begin
      minor_lod = (widened_log <= blurred_log) ? widened_log : blurred_log;
    end
  end

  wire lod_low = (minor_lod < $signed(LOD_LOW));
  wire lod_high = (minor_lod > $signed(LOD_HIGH));
  // the saturated value fits the LOD width
  // verilator lint_off UNUSEDSIGNAL
  wire [LOG_W-1:0] lod_raw_sat = lod_low ? LOD_LOW : (lod_high ? LOD_HIGH : minor_lod);
  // verilator lint_on UNUSEDSIGNAL

  reg [LOD_W-1:0] lod_raw_s8_q;
  reg [COUNT_W-1:0] count_s8_q;
  reg [ROW_W-1:0] row_s8_q;
  reg [STEP_W-1:0] factor_s8_q;

  always @(posedge clk) begin
    if (load_s8) begin
      lod_raw_s8_q <= lod_raw_sat[LOD_W-1:0];
      count_s8_q <= count_s7_q;
      row_s8_q <= row_s7_q;
      factor_s8_q <= factor_pick;
    end
  end

  assign lod_raw_s8 = lod_raw_s8_q;
  assign count_s8 = count_s8_q;
  assign row_s8 = row_s8_q;
  assign factor_s8 = factor_s8_q;

endmodule
