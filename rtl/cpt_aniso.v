module cpt_aniso (
    clk,
    rst_n,
    qd_valid,
    qd_data,
    reg_param,
    cube_valid,
    cube_data,
    cube_pop,
    qa_valid,
    qa_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input qd_valid;
  input [QD_W-1:0] qd_data;
  input [CPT_PARAMS_W-1:0] reg_param;
  // the queue state and the record slot are only read by the checker
  // verilator lint_off UNUSEDSIGNAL
  input cube_valid;
  input [QC_W-1:0] cube_data;
  // verilator lint_on UNUSEDSIGNAL
  output cube_pop;
  output qa_valid;
  output [QA_W-1:0] qa_data;

  localparam STAGES = 9;
  localparam FP32_W = 32;
  localparam LANE_VEC_W = CPT_LANES * FP32_W;
  localparam PARAM_W = CPT_PARAM_W;
  localparam SIZE_W = 15;
  localparam SIZE_LOG_W = 4;
  localparam LOD_REQ_W = CPT_LOD_W;
  localparam OFFSET_W = 15;
  localparam CLAMP_W = SC_CLAMP_W;
  localparam LAYER_W = QA_LAYER_W;
  localparam LEVEL_W = QA_LEVEL_W;
  localparam LFRAC_W = QA_LFRAC_W;
  localparam COUNT_W = QA_NPROBE_W;
  localparam ROW_W = QA_WROW_W;
  localparam FACTOR_IN_W = 10;
  localparam PRODUCT_W = 2 * FACTOR_IN_W;
  localparam LOG_W = 18;
  localparam RCP_W = 11;
  localparam TWO_W = 17;
  localparam INV_W = 13;
  localparam LTW_W = 11;
  localparam CLAMP_RATIO_W = 28;
  localparam ONE_MINUS_W = 17;
  localparam LC_W = FACTOR_IN_W + INV_W;
  localparam STEP_W = 16;
  localparam STEP_SHIFT = 22;
  localparam THRESH_N = 17;
  localparam THRESH_W = 25;
  localparam [ONE_MINUS_W-1:0] UNIT = 17'h10000;

  // parameter set fields
  localparam PARAM_LENGTH_LSB = 0;
  localparam PARAM_BLUR_LSB = 10;
  localparam PARAM_ALIAS_LSB = 20;
  localparam PARAM_RULE_BIT = 31;

  // quad fields that only wait for the setup result
  localparam DL_SLOT_LSB = 0;
  localparam DL_U_LSB = DL_SLOT_LSB + CPT_SLOT_W;
  localparam DL_V_LSB = DL_U_LSB + LANE_VEC_W;
  localparam DL_REF_LSB = DL_V_LSB + LANE_VEC_W;
  localparam DL_TCTX_LSB = DL_REF_LSB + LANE_VEC_W;
  localparam DL_SCTX_LSB = DL_TCTX_LSB + TC_W;
  localparam DL_W = DL_SCTX_LSB + SC_W;
  localparam DL_DEPTH = 32;

  // request and context fields
  wire [QR_W-1:0] qd_req = qd_data[QD_REQ_LSB+:QR_W];
  wire [TC_W-1:0] qd_tctx = qd_data[QD_TCTX_LSB+:TC_W];
  wire [SC_W-1:0] qd_sctx = qd_data[QD_SCTX_LSB+:SC_W];

  function [SIZE_LOG_W-1:0] floor_log2;
    input [SIZE_W-1:0] size;
    integer bit_index;
    begin
      floor_log2 = {SIZE_LOG_W{1'b0}};
      for (bit_index = 1; bit_index < SIZE_W; bit_index = bit_index + 1) begin
        if (size[bit_index]) begin
          floor_log2 = bit_index[SIZE_LOG_W-1:0];
        end
      end
    end
  endfunction

  // stage valids
  reg  [  STAGES:1] valid_q;
  wire [STAGES-1:0] stage_load = {valid_q[STAGES-1:1], qd_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-1:1], qd_valid};
    end
  end

  // s1: quad fields, a cube face is as high as the level 0 width
  wire cube_s0 = (qd_tctx[TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_CUBE) && !qd_data[QD_ERR_BIT];
  wire [SIZE_W-1:0] width_s0 = {1'b0, qd_tctx[TC_WM1_LSB+:TC_WM1_W]} + 15'd1;
  wire [SIZE_W-1:0] height_s0 = cube_s0 ? width_s0 : {1'b0, qd_tctx[TC_HM1_LSB+:TC_HM1_W]} + 15'd1;
  wire [SC_PSET_W-1:0] pset_s0 = qd_sctx[SC_PSET_LSB+:SC_PSET_W];
  // one register read per quad, so a parameter write never splits a set
  wire [PARAM_W-1:0] param_s0 = reg_param[pset_s0*PARAM_W+:PARAM_W];
  wire [SC_FILTER_W-1:0] filter_s0 = qd_sctx[SC_FILTER_LSB+:SC_FILTER_W];

  reg [SIZE_W-1:0] width_s1_q;
  reg [SIZE_W-1:0] height_s1_q;
  reg [SIZE_LOG_W-1:0] width_log_s1_q;
  reg [SIZE_LOG_W-1:0] height_log_s1_q;
  reg is_array_s1_q;
  reg [LAYER_W-1:0] layer_max_s1_q;
  reg [QR_LOD_W-1:0] lod_req_s1_q;
  reg [SC_BIAS_W-1:0] lod_bias_s1_q;
  reg [CLAMP_W-1:0] lod_min_s1_q;
  reg [CLAMP_W-1:0] lod_max_s1_q;
  reg [TC_LEVELS_W-1:0] levels_s1_q;
  reg [FACTOR_IN_W-1:0] alias_s1_q;

  always @(posedge clk) begin
    if (qd_valid) begin
      width_s1_q <= width_s0;
      height_s1_q <= height_s0;
      width_log_s1_q <= floor_log2(width_s0);
      height_log_s1_q <= floor_log2(height_s0);
      is_array_s1_q <= (qd_tctx[TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_ARRAY);
      layer_max_s1_q <= qd_tctx[TC_LAYM1_LSB+:TC_LAYM1_W];
      lod_req_s1_q <= qd_req[QR_LOD_LSB+:QR_LOD_W];
      lod_bias_s1_q <= qd_sctx[SC_BIAS_LSB+:SC_BIAS_W];
      lod_min_s1_q <= qd_sctx[SC_MINLOD_LSB+:SC_CLAMP_W];
      lod_max_s1_q <= qd_sctx[SC_MAXLOD_LSB+:SC_CLAMP_W];
      levels_s1_q <= qd_tctx[TC_LEVELS_LSB+:TC_LEVELS_W];
      alias_s1_q <= param_s0[PARAM_ALIAS_LSB+:FACTOR_IN_W];
    end
  end

  // s2: request LOD to s.8, truncated toward zero
  wire lod_sign_s2 = lod_req_s1_q[15];
  wire [4:0] lod_exp_s2 = lod_req_s1_q[14:10];
  wire [12:0] lod_mant_s2 = {1'b1, lod_req_s1_q[9:0], 2'b0};
  wire [4:0] lod_shift_s2 = 5'd19 - lod_exp_s2;
  wire [12:0] lod_mag_s2 = lod_mant_s2 >> lod_shift_s2;
  reg [LOD_REQ_W-1:0] lod_fixed_s2;

  always @(*) begin
    if ((lod_exp_s2 == 5'd31) && (lod_req_s1_q[9:0] != 10'd0)) begin
      lod_fixed_s2 = {LOD_REQ_W{1'b0}};
    end else if (lod_exp_s2 >= 5'd20) begin
      lod_fixed_s2 = lod_sign_s2 ? 14'h2000 : 14'h1fff;
    end else if (lod_exp_s2 == 5'd0) begin
      lod_fixed_s2 = {LOD_REQ_W{1'b0}};
    end else begin
      lod_fixed_s2 = lod_sign_s2 ? -{1'b0, lod_mag_s2} : {1'b0, lod_mag_s2};
    end
  end

  // s2: bias sum and LOD range
  wire [OFFSET_W-1:0] lod_offset_s2 = {lod_fixed_s2[LOD_REQ_W-1], lod_fixed_s2} +
      {{(OFFSET_W - SC_BIAS_W) {lod_bias_s1_q[SC_BIAS_W-1]}}, lod_bias_s1_q};
  wire [TC_LEVELS_W-1:0] last_level_s2 = (levels_s1_q == 4'd0) ? 4'd0 : levels_s1_q - 4'd1;
  wire [CLAMP_W-1:0] level_limit_s2 = {last_level_s2, 8'b0};
  wire [CLAMP_W-1:0] lod_high_s2 = (lod_max_s1_q < level_limit_s2) ? lod_max_s1_q : level_limit_s2;

  // per-quad carries, indexed by stage
  reg error_q[1:9];
  reg cube_q[1:9];
  reg lod_explicit_q[1:8];
  reg nearest_q[1:8];
  reg aniso_q[1:8];
  reg [SIZE_LOG_W-1:0] top_level_q[2:8];
  reg [FACTOR_IN_W-1:0] length_factor_q[1:7];
  reg [FACTOR_IN_W-1:0] blur_q[1:4];
  reg rule_q[1:7];
  reg [COUNT_W-1:0] max_probes_q[1:6];
  reg [OFFSET_W-1:0] lod_offset_q[2:8];
  reg [CLAMP_W-1:0] lod_min_q[2:8];
  reg [CLAMP_W-1:0] lod_high_q[2:8];
  integer stage;

  always @(posedge clk) begin
    if (qd_valid) begin
      error_q[1] <= qd_data[QD_ERR_BIT];
      cube_q[1] <= cube_s0;
      lod_explicit_q[1] <= qd_req[QR_LODEXP_BIT];
      nearest_q[1] <= (filter_s0 == CPT_FILTER_POINT) || (filter_s0 == CPT_FILTER_BILINEAR);
      aniso_q[1] <= (filter_s0 == CPT_FILTER_ANISO);
      length_factor_q[1] <= param_s0[PARAM_LENGTH_LSB+:FACTOR_IN_W];
      blur_q[1] <= param_s0[PARAM_BLUR_LSB+:FACTOR_IN_W];
      rule_q[1] <= param_s0[PARAM_RULE_BIT];
      max_probes_q[1] <= {1'b0, qd_sctx[SC_MAXP_LSB+:SC_MAXP_W]} + 5'd1;
    end
    if (valid_q[1]) begin
      top_level_q[2] <= (width_log_s1_q >= height_log_s1_q) ? width_log_s1_q : height_log_s1_q;
      lod_offset_q[2] <= lod_offset_s2;
      lod_min_q[2] <= lod_min_s1_q;
      lod_high_q[2] <= lod_high_s2;
    end
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      if (valid_q[stage-1]) begin
        error_q[stage] <= error_q[stage-1];
        cube_q[stage]  <= cube_q[stage-1];
        if (stage <= 8) begin
          lod_explicit_q[stage] <= lod_explicit_q[stage-1];
          nearest_q[stage] <= nearest_q[stage-1];
          aniso_q[stage] <= aniso_q[stage-1];
          if (stage >= 3) begin
            top_level_q[stage] <= top_level_q[stage-1];
          end
        end
        if (stage <= 7) begin
          length_factor_q[stage] <= length_factor_q[stage-1];
          rule_q[stage] <= rule_q[stage-1];
        end
        if (stage <= 6) begin
          max_probes_q[stage] <= max_probes_q[stage-1];
        end
        if (stage <= 4) begin
          blur_q[stage] <= blur_q[stage-1];
        end
        if (stage >= 3) begin
          lod_offset_q[stage] <= lod_offset_q[stage-1];
          lod_min_q[stage] <= lod_min_q[stage-1];
          lod_high_q[stage] <= lod_high_q[stage-1];
        end
      end
    end
  end

  // s2: logs of the blur and alias factors, reciprocal of the alias factor
  reg [3:0] alias_lead_s2;
  reg [3:0] blur_lead_s2;
  integer bit_index;

  always @(*) begin
    alias_lead_s2 = 4'd0;
    blur_lead_s2  = 4'd0;
    for (bit_index = 1; bit_index < FACTOR_IN_W; bit_index = bit_index + 1) begin
      if (alias_s1_q[bit_index]) begin
        alias_lead_s2 = bit_index[3:0];
      end
      if (blur_q[1][bit_index]) begin
        blur_lead_s2 = bit_index[3:0];
      end
    end
  end

  // only the bits below the leading one are looked up
  // verilator lint_off UNUSEDSIGNAL
  wire [17:0] alias_wide_s2 = {alias_s1_q, 8'b0} >> alias_lead_s2;
  wire [17:0] blur_wide_s2 = {blur_q[1], 8'b0} >> blur_lead_s2;
  // verilator lint_on UNUSEDSIGNAL
  wire [7:0] alias_log_frac_s2;
  wire [7:0] blur_log_frac_s2;
  wire [RCP_W-1:0] alias_rcp_s2;

  cpt_aniso_log2 u_alias_log (
      .fraction(alias_wide_s2[7:0]),
      .log2_fraction(alias_log_frac_s2)
  );

  cpt_aniso_log2 u_blur_log (
      .fraction(blur_wide_s2[7:0]),
      .log2_fraction(blur_log_frac_s2)
  );

  cpt_aniso_rcp u_alias_rcp (
      .mantissa  (alias_wide_s2[7:0]),
      .reciprocal(alias_rcp_s2)
  );

  reg [PRODUCT_W-1:0] blur_alias_q[2:5];
  reg [LOG_W-1:0] alias_log_s2_q;
  reg [LOG_W-1:0] blur_log_q[2:7];
  reg [RCP_W-1:0] alias_rcp_s2_q;
  reg [3:0] alias_lead_s2_q;

  always @(posedge clk) begin
    if (valid_q[1]) begin
      blur_alias_q[2] <= {{FACTOR_IN_W{1'b0}}, blur_q[1]} * {{FACTOR_IN_W{1'b0}}, alias_s1_q};
      alias_log_s2_q  <= {{6{1'b0}}, alias_lead_s2, 8'b0} - 18'd2048 + {10'b0, alias_log_frac_s2};
      blur_log_q[2]   <= {{6{1'b0}}, blur_lead_s2, 8'b0} - 18'd2048 + {10'b0, blur_log_frac_s2};
      alias_rcp_s2_q  <= alias_rcp_s2;
      alias_lead_s2_q <= alias_lead_s2;
    end
    for (stage = 3; stage <= 7; stage = stage + 1) begin
      if (valid_q[stage-1]) begin
        blur_log_q[stage] <= blur_log_q[stage-1];
        if (stage <= 5) begin
          blur_alias_q[stage] <= blur_alias_q[stage-1];
        end
      end
    end
  end

  // s3: widened minor of a clamped ceiling count, from maxProbes and aliasFactor alone
  wire [TWO_W-1:0] clamp_two_over_s3;
  wire [LTW_W-1:0] clamp_log_two_over_s3;

  cpt_aniso_two_over u_clamp_two_over (
      .count(max_probes_q[2]),
      .two_over(clamp_two_over_s3)
  );

  cpt_aniso_log_two_over u_clamp_log_two_over (
      .count(max_probes_q[2]),
      .log_two_over(clamp_log_two_over_s3)
  );

  wire [CLAMP_RATIO_W-1:0] clamp_product_s3 = {{RCP_W{1'b0}}, clamp_two_over_s3} *
      {{TWO_W{1'b0}}, alias_rcp_s2_q};
  wire [CLAMP_RATIO_W-1:0] clamp_ratio_s3 = clamp_product_s3 >> (alias_lead_s2_q + 4'd2);

  reg [CLAMP_RATIO_W-1:0] clamp_ratio_s3_q;
  reg [LOG_W-1:0] clamp_log_q[3:7];

  always @(posedge clk) begin
    if (valid_q[2]) begin
      clamp_ratio_s3_q <= clamp_ratio_s3;
      clamp_log_q[3] <= {{(LOG_W - LTW_W) {clamp_log_two_over_s3[LTW_W-1]}},
                         clamp_log_two_over_s3} - alias_log_s2_q;
    end
    for (stage = 4; stage <= 7; stage = stage + 1) begin
      if (valid_q[stage-1]) begin
        clamp_log_q[stage] <= clamp_log_q[stage-1];
      end
    end
  end

  // s4 and s5: step factor of a clamped ceiling count
  wire [INV_W-1:0] clamp_inverse_s4;

  cpt_aniso_inv u_clamp_inverse (
      .count  (max_probes_q[3]),
      .inverse(clamp_inverse_s4)
  );

  reg [ONE_MINUS_W-1:0] clamp_left_s4_q;
  reg [LC_W-1:0] clamp_part_s4_q;
  reg [STEP_W-1:0] clamp_factor_q[5:7];
  // verilator lint_off UNUSEDSIGNAL
  wire [LC_W+ONE_MINUS_W-1:0] clamp_step_s5 = {{ONE_MINUS_W{1'b0}}, clamp_part_s4_q} *
      {{LC_W{1'b0}}, clamp_left_s4_q};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (valid_q[3]) begin
      clamp_left_s4_q <= (clamp_ratio_s3_q >= {11'b0, UNIT}) ? {ONE_MINUS_W{1'b0}} :
          UNIT - clamp_ratio_s3_q[ONE_MINUS_W-1:0];
      clamp_part_s4_q <= {{INV_W{1'b0}}, length_factor_q[3]} *
          {{FACTOR_IN_W{1'b0}}, clamp_inverse_s4};
    end
    if (valid_q[4]) begin
      clamp_factor_q[5] <= clamp_step_s5[STEP_SHIFT+:STEP_W];
    end
    for (stage = 6; stage <= 7; stage = stage + 1) begin
      if (valid_q[stage-1]) begin
        clamp_factor_q[stage] <= clamp_factor_q[stage-1];
      end
    end
  end

  // s6: ceiling thresholds k * blurFactor * aliasFactor, k = 1 to 17
  reg [THRESH_N*THRESH_W-1:0] thresholds_s6_q;
  genvar multiple;

  generate
    for (multiple = 0; multiple < THRESH_N; multiple = multiple + 1) begin : g_threshold
      localparam [4:0] MULTIPLE = multiple + 1;

      always @(posedge clk) begin
        if (valid_q[5]) begin
          thresholds_s6_q[multiple*THRESH_W+:THRESH_W] <=
              {{(THRESH_W - PRODUCT_W) {1'b0}}, blur_alias_q[5]} * {20'b0, MULTIPLE};
        end
      end
    end
  endgenerate

  // lanes
  wire [LEVEL_W-1:0] level_s9[0:CPT_LANES-1];
  wire [LFRAC_W-1:0] lfrac_s9[0:CPT_LANES-1];
  wire [LAYER_W-1:0] layer_s9[0:CPT_LANES-1];
  wire [COUNT_W-1:0] count_s9[0:CPT_LANES-1];
  wire [ROW_W-1:0] row_s9[0:CPT_LANES-1];
  wire [FP32_W-1:0] step_u_s9[0:CPT_LANES-1];
  wire [FP32_W-1:0] step_v_s9[0:CPT_LANES-1];

  genvar lane;
  genvar stage_index;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      cpt_aniso_lane u_lane (
          .clk(clk),
          .stage_load(stage_load),
          .dudx(qd_req[QR_DUDX_LSB+lane*FP32_W+:FP32_W]),
          .dvdx(qd_req[QR_DVDX_LSB+lane*FP32_W+:FP32_W]),
          .dudy(qd_req[QR_DUDY_LSB+lane*FP32_W+:FP32_W]),
          .dvdy(qd_req[QR_DVDY_LSB+lane*FP32_W+:FP32_W]),
          .coord_r(qd_req[QR_R_LSB+lane*FP32_W+:FP32_W]),
          .cube_s1(cube_q[1]),
          .cube_face_s1(cube_data[lane*QC_LANE_W+QC_FACE_LSB+:QC_FACE_W]),
          .cube_dsdx_s1(cube_data[lane*QC_LANE_W+QC_DSDX_LSB+:FP32_W]),
          .cube_dtdx_s1(cube_data[lane*QC_LANE_W+QC_DTDX_LSB+:FP32_W]),
          .cube_dsdy_s1(cube_data[lane*QC_LANE_W+QC_DSDY_LSB+:FP32_W]),
          .cube_dtdy_s1(cube_data[lane*QC_LANE_W+QC_DTDY_LSB+:FP32_W]),
          .width_s1(width_s1_q),
          .height_s1(height_s1_q),
          .width_log_s1(width_log_s1_q),
          .height_log_s1(height_log_s1_q),
          .is_array_s1(is_array_s1_q),
          .layer_max_s1(layer_max_s1_q),
          .length_factor_s3(length_factor_q[3]),
          .blur_s4(blur_q[4]),
          .length_factor_s6(length_factor_q[6]),
          .rule_s6(rule_q[6]),
          .max_probes_s6(max_probes_q[6]),
          .thresholds_s6(thresholds_s6_q),
          .length_factor_s7(length_factor_q[7]),
          .rule_s7(rule_q[7]),
          .log_blur_s7(blur_log_q[7]),
          .clamp_log_s7(clamp_log_q[7]),
          .clamp_factor_s7(clamp_factor_q[7]),
          .aniso_s8(aniso_q[8]),
          .top_level_s8(top_level_q[8]),
          .lod_offset_s8(lod_offset_q[8]),
          .lod_explicit_s8(lod_explicit_q[8]),
          .lod_min_s8(lod_min_q[8]),
          .lod_max_s8(lod_high_q[8]),
          .nearest_s8(nearest_q[8]),
          .error_s8(error_q[8]),
          .level_s9(level_s9[lane]),
          .lfrac_s9(lfrac_s9[lane]),
          .layer_s9(layer_s9[lane]),
          .count_s9(count_s9[lane]),
          .row_s9(row_s9[lane]),
          .step_u_s9(step_u_s9[lane]),
          .step_v_s9(step_v_s9[lane])
      );
    end
  endgenerate

  // face coordinates of cube lanes, s2 to s9 beside the setup
  // the dividers load only for cube quads, so they hold still for other textures
  wire [  STAGES:2] centre_load;
  wire [FP32_W-1:0] centre_s_s9 [0:CPT_LANES-1];
  wire [FP32_W-1:0] centre_t_s9 [0:CPT_LANES-1];

  generate
    for (stage_index = 2; stage_index <= STAGES; stage_index = stage_index + 1) begin : g_load
      assign centre_load[stage_index] = valid_q[stage_index-1] && cube_q[stage_index-1];
    end

    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_centre
      cpt_aniso_centre u_centre_s (
          .clk(clk),
          .stage_load(centre_load),
          .coord(cube_data[lane*QC_LANE_W+QC_SC_LSB+:FP32_W]),
          .major(cube_data[lane*QC_LANE_W+QC_MA_LSB+:FP32_W]),
          .centre(centre_s_s9[lane])
      );

      cpt_aniso_centre u_centre_t (
          .clk(clk),
          .stage_load(centre_load),
          .coord(cube_data[lane*QC_LANE_W+QC_TC_LSB+:FP32_W]),
          .major(cube_data[lane*QC_LANE_W+QC_MA_LSB+:FP32_W]),
          .centre(centre_t_s9[lane])
      );
    end
  endgenerate

  // the record at the queue head belongs to the quad in stage 1
  assign cube_pop = valid_q[1];

  // delay line for the fields that pass through
  wire [DL_W-1:0] delay_wr_data;
  wire [DL_W-1:0] delay_rd_data;

  assign delay_wr_data[DL_SLOT_LSB+:CPT_SLOT_W] = qd_req[QR_SLOT_LSB+:CPT_SLOT_W];
  assign delay_wr_data[DL_U_LSB+:LANE_VEC_W] = qd_req[QR_U_LSB+:LANE_VEC_W];
  assign delay_wr_data[DL_V_LSB+:LANE_VEC_W] = qd_req[QR_V_LSB+:LANE_VEC_W];
  assign delay_wr_data[DL_REF_LSB+:LANE_VEC_W] = qd_req[QR_REF_LSB+:LANE_VEC_W];
  assign delay_wr_data[DL_TCTX_LSB+:TC_W] = qd_tctx;
  assign delay_wr_data[DL_SCTX_LSB+:SC_W] = qd_sctx;

  // written from a register a cycle after the input edge and read one edge before the output,
  // so the registered read lines up with stage 9
  cpt_aniso_delay #(
      .WIDTH(DL_W),
      .DEPTH(DL_DEPTH),
      .LAG  (STAGES - 1)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(qd_valid),
      .wr_data(delay_wr_data),
      .rd_en(valid_q[STAGES-1]),
      .rd_data(delay_rd_data)
  );

  // output record
  wire error_s9 = error_q[STAGES];
  wire [LANE_VEC_W-1:0] lane_zero = {LANE_VEC_W{1'b0}};

  assign qa_valid = valid_q[STAGES];
  assign qa_data[QA_SLOT_LSB+:CPT_SLOT_W] = delay_rd_data[DL_SLOT_LSB+:CPT_SLOT_W];
  assign qa_data[QA_ERR_BIT] = error_s9;
  wire cube_s9 = cube_q[STAGES];
  assign qa_data[QA_REF_LSB+:LANE_VEC_W] = error_s9 ? lane_zero :
      delay_rd_data[DL_REF_LSB+:LANE_VEC_W];
  assign qa_data[QA_TCTX_LSB+:TC_W] = delay_rd_data[DL_TCTX_LSB+:TC_W];
  assign qa_data[QA_SCTX_LSB+:SC_W] = delay_rd_data[DL_SCTX_LSB+:SC_W];

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_out
      assign qa_data[QA_LAYER_LSB+lane*LAYER_W+:LAYER_W] = layer_s9[lane];
      assign qa_data[QA_U_LSB+lane*FP32_W+:FP32_W] = error_s9 ? {FP32_W{1'b0}} :
          (cube_s9 ? centre_s_s9[lane] : delay_rd_data[DL_U_LSB+lane*FP32_W+:FP32_W]);
      assign qa_data[QA_V_LSB+lane*FP32_W+:FP32_W] = error_s9 ? {FP32_W{1'b0}} :
          (cube_s9 ? centre_t_s9[lane] : delay_rd_data[DL_V_LSB+lane*FP32_W+:FP32_W]);
      assign qa_data[QA_FACE_LSB+lane*QA_FACE_W+:QA_FACE_W] = cube_s9 ?
          layer_s9[lane][QA_FACE_W-1:0] : {QA_FACE_W{1'b0}};
      assign qa_data[QA_LEVEL_LSB+lane*LEVEL_W+:LEVEL_W] = level_s9[lane];
      assign qa_data[QA_LFRAC_LSB+lane*LFRAC_W+:LFRAC_W] = lfrac_s9[lane];
      assign qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] = count_s9[lane];
      assign qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W] = row_s9[lane];
      assign qa_data[QA_STEPU_LSB+lane*FP32_W+:FP32_W] = step_u_s9[lane];
      assign qa_data[QA_STEPV_LSB+lane*FP32_W+:FP32_W] = step_v_s9[lane];
    end
  endgenerate

endmodule
