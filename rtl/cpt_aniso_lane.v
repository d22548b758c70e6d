module cpt_aniso_lane (
    clk,
    stage_load,
    dudx,
    dvdx,
    dudy,
    dvdy,
    coord_r,
    cube_s1,
    cube_face_s1,
    cube_dsdx_s1,
    cube_dtdx_s1,
    cube_dsdy_s1,
    cube_dtdy_s1,
    width_s1,
    height_s1,
    width_log_s1,
    height_log_s1,
    is_array_s1,
    layer_max_s1,
    length_factor_s3,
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
    aniso_s8,
    top_level_s8,
    lod_offset_s8,
    lod_explicit_s8,
    lod_min_s8,
    lod_max_s8,
    nearest_s8,
    error_s8,
    level_s9,
    lfrac_s9,
    layer_s9,
    count_s9,
    row_s9,
    step_u_s9,
    step_v_s9
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam STAGES = 9;
  localparam FP32_W = 32;
  localparam MANT_W = 24;
  localparam SIZE_W = 15;
  localparam SIZE_LOG_W = 4;
  localparam [SIZE_LOG_W-1:0] SIZE_TOP = SIZE_W - 1;
  localparam PROD_W = MANT_W + SIZE_W;
  localparam EXP_W = 8;
  localparam SETUP_EXP_W = EXP_W + 2;
  localparam SETUP_PAD_W = SETUP_EXP_W - EXP_W;
  localparam SETUP_MANT_W = 12;
  localparam WIDE_W = 24;
  localparam RADIUS_W = 9;
  localparam VECTORS = 4;
  localparam FACTOR_IN_W = 10;
  localparam SCALED_W = RADIUS_W + FACTOR_IN_W;
  localparam COMP_W = 17;
  localparam LOG_W = 18;
  localparam THRESH_N = 17;
  localparam THRESH_W = 25;
  localparam STEP_W = 16;
  localparam OFFSET_W = 15;
  localparam LOD_SUM_W = 16;
  localparam CLAMP_W = SC_CLAMP_W;
  localparam LAYER_W = QA_LAYER_W;
  localparam LEVEL_W = QA_LEVEL_W;
  localparam LFRAC_W = QA_LFRAC_W;
  localparam COUNT_W = QA_NPROBE_W;
  localparam ROW_W = QA_WROW_W;
  localparam PARTS = 4;

  // setup and radius exponents are held with a bias of 128, and 0 marks a zero value
  localparam [EXP_W-1:0] SETUP_EXP_BIAS = 8'd128;
  localparam [EXP_W-1:0] SETUP_EXP_SAT = 8'd191;
  localparam [SETUP_EXP_W-1:0] SETUP_EXP_LIMIT = {{SETUP_PAD_W{1'b0}}, SETUP_EXP_SAT};
  localparam [WIDE_W-1:0] SETUP_WIDE_SAT = {WIDE_W{1'b1}};
  localparam [RADIUS_W-1:0] RADIUS_ONE = 9'd256;
  localparam [LOG_W-1:0] LOG_LOW = -18'sd8192;
  localparam [LOG_W-1:0] LOG_HIGH = 18'sd8191;
  localparam [LOD_SUM_W-1:0] LOD_LOW = -16'sd8192;
  localparam [LOD_SUM_W-1:0] LOD_HIGH = 16'sd8191;
  localparam [COUNT_W-1:0] ONE_PROBE = 1;

  // fp32 to setup exponent, one more when the product has its leading one in the top bit
  localparam [EXP_W-1:0] FP32_EXP_BIAS = 127;
  localparam [SETUP_EXP_W-1:0] REBIAS = {{SETUP_PAD_W{1'b0}}, SETUP_EXP_BIAS - FP32_EXP_BIAS};
  localparam [SETUP_EXP_W-1:0] REBIAS_HIGH = REBIAS + 1;

  input clk;
  input [STAGES-1:0] stage_load;
  input [FP32_W-1:0] dudx;
  input [FP32_W-1:0] dvdx;
  input [FP32_W-1:0] dudy;
  input [FP32_W-1:0] dvdy;
  input [FP32_W-1:0] coord_r;
  input cube_s1;
  input [QC_FACE_W-1:0] cube_face_s1;
  input [FP32_W-1:0] cube_dsdx_s1;
  input [FP32_W-1:0] cube_dtdx_s1;
  input [FP32_W-1:0] cube_dsdy_s1;
  input [FP32_W-1:0] cube_dtdy_s1;
  input [SIZE_W-1:0] width_s1;
  input [SIZE_W-1:0] height_s1;
  input [SIZE_LOG_W-1:0] width_log_s1;
  input [SIZE_LOG_W-1:0] height_log_s1;
  input is_array_s1;
  input [LAYER_W-1:0] layer_max_s1;
  input [FACTOR_IN_W-1:0] length_factor_s3;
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
  input aniso_s8;
  input [SIZE_LOG_W-1:0] top_level_s8;
  input [OFFSET_W-1:0] lod_offset_s8;
  input lod_explicit_s8;
  input [CLAMP_W-1:0] lod_min_s8;
  input [CLAMP_W-1:0] lod_max_s8;
  input nearest_s8;
  input error_s8;
  output [LEVEL_W-1:0] level_s9;
  output [LFRAC_W-1:0] lfrac_s9;
  output [LAYER_W-1:0] layer_s9;
  output [COUNT_W-1:0] count_s9;
  output [ROW_W-1:0] row_s9;
  output [FP32_W-1:0] step_u_s9;
  output [FP32_W-1:0] step_v_s9;

  integer part;
  integer stage;

  // derivative decode, zero and NaN read as a zero part
  function deriv_zero;
    input [FP32_W-2:0] value;
    begin
      deriv_zero = (value[30:23] == 8'd0) || ((value[30:23] == 8'd255) && (value[22:0] != 23'd0));
    end
  endfunction

  function deriv_inf;
    input [FP32_W-2:0] value;
    begin
      deriv_inf = (value[30:23] == 8'd255) && (value[22:0] == 23'd0);
    end
  endfunction

  // step component: sign, exponent, top seven fraction bits and a sticky bit
  function [COMP_W-1:0] deriv_comp;
    input [FP32_W-1:0] value;
    begin
      deriv_comp = {value[31:16], (value[15:0] != 16'd0)};
    end
  endfunction

  // s1: capture, parts ax, bx, ay, by
  wire [FP32_W-1:0] deriv[0:PARTS-1];

  assign deriv[0] = dudx;
  assign deriv[1] = dvdx;
  assign deriv[2] = dudy;
  assign deriv[3] = dvdy;

  reg [22:0] frac_s1_q[0:PARTS-1];
  reg [7:0] exp_s1_q[0:PARTS-1];
  reg sign_s1_q[0:PARTS-1];
  reg zero_s1_q[0:PARTS-1];
  reg inf_s1_q[0:PARTS-1];
  reg [COMP_W-1:0] comp_s1_q[0:PARTS-1];
  reg [FP32_W-1:0] coord_r_s1_q;

  always @(posedge clk) begin
    if (stage_load[0]) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        frac_s1_q[part] <= deriv[part][22:0];
        exp_s1_q[part]  <= deriv[part][30:23];
        sign_s1_q[part] <= deriv[part][31];
        zero_s1_q[part] <= deriv_zero(deriv[part][30:0]);
        inf_s1_q[part]  <= deriv_inf(deriv[part][30:0]);
        comp_s1_q[part] <= deriv_comp(deriv[part]);
      end
      coord_r_s1_q <= coord_r;
    end
  end

  // s2: a cube lane takes its face-space derivatives from the cube record instead
  wire [FP32_W-1:0] cube_deriv[0:PARTS-1];

  assign cube_deriv[0] = cube_dsdx_s1;
  assign cube_deriv[1] = cube_dtdx_s1;
  assign cube_deriv[2] = cube_dsdy_s1;
  assign cube_deriv[3] = cube_dtdy_s1;

  reg [22:0] frac_s2[0:PARTS-1];
  reg [7:0] exp_s2[0:PARTS-1];
  reg sign_s2[0:PARTS-1];
  reg zero_s2[0:PARTS-1];
  reg inf_s2[0:PARTS-1];
  reg [COMP_W-1:0] comp_s2[0:PARTS-1];

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      if (cube_s1) begin
        frac_s2[part] = cube_deriv[part][22:0];
        exp_s2[part]  = cube_deriv[part][30:23];
        sign_s2[part] = cube_deriv[part][31];
        zero_s2[part] = deriv_zero(cube_deriv[part][30:0]);
        inf_s2[part]  = deriv_inf(cube_deriv[part][30:0]);
        comp_s2[part] = deriv_comp(cube_deriv[part]);
      end else begin
        frac_s2[part] = frac_s1_q[part];
        exp_s2[part]  = exp_s1_q[part];
        sign_s2[part] = sign_s1_q[part];
        zero_s2[part] = zero_s1_q[part];
        inf_s2[part]  = inf_s1_q[part];
        comp_s2[part] = comp_s1_q[part];
      end
    end
  end

  // s2: texel-space products at setup precision, with their wide mantissas
  // sizes are normalised beside the derivative select, so no shift follows the multiply
  reg [SIZE_W-1:0] size_norm_s2[0:PARTS-1];
  reg [PROD_W-1:0] prod_s2[0:PARTS-1];
  reg setup_high_s2[0:PARTS-1];
  reg [SETUP_EXP_W-1:0] setup_exp_s2[0:PARTS-1];
  reg [SETUP_EXP_W-1:0] setup_exp_high_s2[0:PARTS-1];
  reg setup_sat_s2[0:PARTS-1];
  reg [EXP_W-1:0] setup_e_s2[0:PARTS-1];
  reg [WIDE_W-1:0] setup_w_s2[0:PARTS-1];
  reg [EXP_W-1:0] setup_e_s2_q[0:PARTS-1];
  reg [WIDE_W-1:0] setup_w_s2_q[0:PARTS-1];
  reg setup_sign_s2_q[0:PARTS-1];
  reg [SIZE_LOG_W-1:0] size_log[0:PARTS-1];

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      size_log[part] = (part % 2 == 0) ? width_log_s1 : height_log_s1;
      size_norm_s2[part] = ((part % 2 == 0) ? width_s1 : height_s1) << (SIZE_TOP - size_log[part]);
      prod_s2[part] = {{SIZE_W{1'b0}}, 1'b1, frac_s2[part]} * {{MANT_W{1'b0}}, size_norm_s2[part]};
      setup_high_s2[part] = prod_s2[part][PROD_W-1];

      // both exponents and their saturation tests are formed before the product is known
      setup_exp_s2[part] = {{SETUP_PAD_W{1'b0}}, exp_s2[part]} +
          {{(SETUP_EXP_W - SIZE_LOG_W) {1'b0}}, size_log[part]} + REBIAS;
      setup_exp_high_s2[part] = {{SETUP_PAD_W{1'b0}}, exp_s2[part]} +
          {{(SETUP_EXP_W - SIZE_LOG_W) {1'b0}}, size_log[part]} + REBIAS_HIGH;
      setup_sat_s2[part] = inf_s2[part] || (setup_high_s2[part] ?
          (setup_exp_high_s2[part] > SETUP_EXP_LIMIT) : (setup_exp_s2[part] > SETUP_EXP_LIMIT));

      if (zero_s2[part]) begin
        setup_e_s2[part] = {EXP_W{1'b0}};
        setup_w_s2[part] = {WIDE_W{1'b0}};
      end else if (setup_sat_s2[part]) begin
        setup_e_s2[part] = SETUP_EXP_SAT;
        setup_w_s2[part] = SETUP_WIDE_SAT;
      end else if (setup_high_s2[part]) begin
        setup_e_s2[part] = setup_exp_high_s2[part][EXP_W-1:0];
        setup_w_s2[part] = prod_s2[part][PROD_W-1-:WIDE_W];
      end else begin
        setup_e_s2[part] = setup_exp_s2[part][EXP_W-1:0];
        setup_w_s2[part] = prod_s2[part][PROD_W-2-:WIDE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (stage_load[1]) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        setup_e_s2_q[part] <= setup_e_s2[part];
        setup_w_s2_q[part] <= setup_w_s2[part];
        setup_sign_s2_q[part] <= sign_s2[part];
      end
    end
  end

  // s2: array layer, floor(r + 0.5) clamped to the layer range, or the cube face
  wire [7:0] layer_exp_s2 = coord_r_s1_q[30:23];
  wire layer_nan_s2 = (layer_exp_s2 == 8'd255) && (coord_r_s1_q[22:0] != 23'd0);
  // 150 - exponent, only used for exponents 126 to 137, so five bits are enough
  wire [4:0] layer_shift_s2 = 5'd22 - layer_exp_s2[4:0];
  wire [MANT_W:0] layer_round_s2 = {1'b0, 1'b1, coord_r_s1_q[22:0]} +
      ({{MANT_W{1'b0}}, 1'b1} << (layer_shift_s2 - 5'd1));
  wire [MANT_W:0] layer_whole_s2 = layer_round_s2 >> layer_shift_s2;
  wire layer_high_s2 = (layer_exp_s2 >= 8'd138) ||
      (layer_whole_s2 > {{(MANT_W + 1 - LAYER_W) {1'b0}}, layer_max_s1});
  reg [LAYER_W-1:0] layer_s2;

  always @(*) begin
    if (cube_s1) begin
      layer_s2 = {{(LAYER_W - QC_FACE_W) {1'b0}}, cube_face_s1};
    end else if (!is_array_s1 || layer_nan_s2 || coord_r_s1_q[31] || (layer_exp_s2 < 8'd126)) begin
      layer_s2 = {LAYER_W{1'b0}};
    end else if (layer_high_s2) begin
      layer_s2 = layer_max_s1;
    end else begin
      layer_s2 = layer_whole_s2[LAYER_W-1:0];
    end
  end

  reg [LAYER_W-1:0] layer_q[2:9];

  always @(posedge clk) begin
    if (stage_load[1]) begin
      layer_q[2] <= layer_s2;
    end
    for (stage = 3; stage <= 8; stage = stage + 1) begin
      if (stage_load[stage-1]) begin
        layer_q[stage] <= layer_q[stage-1];
      end
    end
    if (stage_load[8]) begin
      layer_q[9] <= error_s8 ? {LAYER_W{1'b0}} : layer_q[8];
    end
  end

  // major components wait for the major vector
  reg [COMP_W-1:0] comp_q[2:3][0:PARTS-1];

  always @(posedge clk) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      if (stage_load[1]) begin
        comp_q[2][part] <= comp_s2[part];
      end
      if (stage_load[2]) begin
        comp_q[3][part] <= comp_q[2][part];
      end
    end
  end

  // s3: setup mantissas, the top bits of the wide ones
  wire [SETUP_MANT_W-1:0] setup_m_s3[0:PARTS-1];

  // s3: lengths of the x and y vectors
  wire [EXP_W-1:0] radius_exp_s3[0:1];
  wire [RADIUS_W-1:0] radius_mant_s3[0:1];

  // s3: diagonal parts us, vs, ud, vd
  wire [EXP_W-1:0] diag_e_s3[0:PARTS-1];
  wire [SETUP_MANT_W-1:0] diag_m_s3[0:PARTS-1];

  genvar gvec;
  generate
    for (gvec = 0; gvec < PARTS; gvec = gvec + 1) begin : g_part
      assign setup_m_s3[gvec] = setup_w_s2_q[gvec][WIDE_W-1-:SETUP_MANT_W];
    end

    for (gvec = 0; gvec < 2; gvec = gvec + 1) begin : g_xy
      cpt_aniso_length u_length (
          .first_exp  (setup_e_s2_q[2*gvec]),
          .first_mant (setup_m_s3[2*gvec]),
          .second_exp (setup_e_s2_q[2*gvec+1]),
          .second_mant(setup_m_s3[2*gvec+1]),
          .radius_exp (radius_exp_s3[gvec]),
          .radius_mant(radius_mant_s3[gvec])
      );
    end

    // sums then differences, ax with ay and bx with by
    for (gvec = 0; gvec < PARTS; gvec = gvec + 1) begin : g_diag
      cpt_aniso_diag u_diag (
          .first_sign(setup_sign_s2_q[gvec%2]),
          .first_exp(setup_e_s2_q[gvec%2]),
          .first_wide(setup_w_s2_q[gvec%2]),
          .second_sign(setup_sign_s2_q[gvec%2+2]),
          .second_exp(setup_e_s2_q[gvec%2+2]),
          .second_wide(setup_w_s2_q[gvec%2+2]),
          .subtract(gvec >= 2),
          .sum_exp(diag_e_s3[gvec]),
          .sum_mant(diag_m_s3[gvec])
      );
    end
  endgenerate

  reg [EXP_W-1:0] radius_exp_s3_q[0:1];
  reg [RADIUS_W-1:0] radius_mant_s3_q[0:1];
  reg [EXP_W-1:0] diag_e_s3_q[0:PARTS-1];
  reg [SETUP_MANT_W-1:0] diag_m_s3_q[0:PARTS-1];
  integer vec;

  always @(posedge clk) begin
    if (stage_load[2]) begin
      for (vec = 0; vec < 2; vec = vec + 1) begin
        radius_exp_s3_q[vec]  <= radius_exp_s3[vec];
        radius_mant_s3_q[vec] <= radius_mant_s3[vec];
      end
      for (part = 0; part < PARTS; part = part + 1) begin
        diag_e_s3_q[part] <= diag_e_s3[part];
        diag_m_s3_q[part] <= diag_m_s3[part];
      end
    end
  end

  // s4: lengths of the diagonals
  wire [EXP_W-1:0] radius_exp_s4[0:1];
  wire [RADIUS_W-1:0] radius_mant_s4[0:1];

  generate
    for (gvec = 0; gvec < 2; gvec = gvec + 1) begin : g_sd
      cpt_aniso_length u_length (
          .first_exp  (diag_e_s3_q[2*gvec]),
          .first_mant (diag_m_s3_q[2*gvec]),
          .second_exp (diag_e_s3_q[2*gvec+1]),
          .second_mant(diag_m_s3_q[2*gvec+1]),
          .radius_exp (radius_exp_s4[gvec]),
          .radius_mant(radius_mant_s4[gvec])
      );
    end
  endgenerate

  // s4: major vector, x on a tie, then raised to one texel and scaled by lengthFactor
  wire x_major_s4 = {radius_exp_s3_q[0], radius_mant_s3_q[0]} >=
      {radius_exp_s3_q[1], radius_mant_s3_q[1]};
  wire [EXP_W-1:0] major_exp_s4 = x_major_s4 ? radius_exp_s3_q[0] : radius_exp_s3_q[1];
  wire [RADIUS_W-1:0] major_mant_s4 = x_major_s4 ? radius_mant_s3_q[0] : radius_mant_s3_q[1];
  wire major_small_s4 = {major_exp_s4, major_mant_s4} < {SETUP_EXP_BIAS, RADIUS_ONE};
  wire [EXP_W-1:0] major_one_exp_s4 = major_small_s4 ? SETUP_EXP_BIAS : major_exp_s4;
  wire [RADIUS_W-1:0] major_one_mant_s4 = major_small_s4 ? RADIUS_ONE : major_mant_s4;

  reg [VECTORS*EXP_W-1:0] radius_exp_s4_q;
  reg [VECTORS*RADIUS_W-1:0] radius_mant_s4_q;
  reg [EXP_W-1:0] major_exp_s4_q;
  // the leading one is implied
  // verilator lint_off UNUSEDSIGNAL
  reg [RADIUS_W-1:0] major_mant_s4_q;
  // verilator lint_on UNUSEDSIGNAL
  reg [EXP_W-1:0] major_one_exp_s4_q;
  reg [SCALED_W-1:0] scaled_major_s4_q;
  reg [COMP_W-1:0] comp_u_s4_q;
  reg [COMP_W-1:0] comp_v_s4_q;

  always @(posedge clk) begin
    if (stage_load[3]) begin
      radius_exp_s4_q <= {
        radius_exp_s4[1], radius_exp_s4[0], radius_exp_s3_q[1], radius_exp_s3_q[0]
      };
      radius_mant_s4_q <= {
        radius_mant_s4[1], radius_mant_s4[0], radius_mant_s3_q[1], radius_mant_s3_q[0]
      };
      major_exp_s4_q <= major_exp_s4;
      major_mant_s4_q <= major_mant_s4;
      major_one_exp_s4_q <= major_one_exp_s4;
      scaled_major_s4_q <= {{FACTOR_IN_W{1'b0}}, major_one_mant_s4} *
          {{RADIUS_W{1'b0}}, length_factor_s3};
      comp_u_s4_q <= x_major_s4 ? comp_q[3][0] : comp_q[3][2];
      comp_v_s4_q <= x_major_s4 ? comp_q[3][1] : comp_q[3][3];
    end
  end

  // s5: log2 of the major vector, the LOD of the other filters
  wire [7:0] major_log_frac_s5;

  cpt_aniso_log2 u_major_log (
      .fraction(major_mant_s4_q[7:0]),
      .log2_fraction(major_log_frac_s5)
  );

  wire signed [LOG_W-1:0] major_log_s5 = {
    ({2'b0, major_exp_s4_q} - {2'b0, SETUP_EXP_BIAS}), major_log_frac_s5
  };
  reg [LOG_W-1:0] major_lod_s5;

  // a zero vector counts as minus infinity
  always @(*) begin
    if ((major_exp_s4_q == 8'd0) || (major_log_s5 < $signed(LOG_LOW))) begin
      major_lod_s5 = LOG_LOW;
    end else if (major_log_s5 > $signed(LOG_HIGH)) begin
      major_lod_s5 = LOG_HIGH;
    end else begin
      major_lod_s5 = major_log_s5;
    end
  end

  reg [LOG_W-1:0] major_lod_q[5:8];
  reg [COMP_W-1:0] comp_u_q[5:8];
  reg [COMP_W-1:0] comp_v_q[5:8];

  always @(posedge clk) begin
    if (stage_load[4]) begin
      major_lod_q[5] <= major_lod_s5;
      comp_u_q[5] <= comp_u_s4_q;
      comp_v_q[5] <= comp_v_s4_q;
    end
    for (stage = 6; stage <= 8; stage = stage + 1) begin
      if (stage_load[stage-1]) begin
        major_lod_q[stage] <= major_lod_q[stage-1];
        comp_u_q[stage] <= comp_u_q[stage-1];
        comp_v_q[stage] <= comp_v_q[stage-1];
      end
    end
  end

  // s5 to s8: Feline radii, probe count, row and step factor
  wire [CPT_LOD_W-1:0] feline_lod_s8;
  wire [COUNT_W-1:0] feline_count_s8;
  wire [ROW_W-1:0] feline_row_s8;
  wire [STEP_W-1:0] feline_factor_s8;

  cpt_aniso_count u_count (
      .clk(clk),
      .load_s5(stage_load[4]),
      .load_s6(stage_load[5]),
      .load_s7(stage_load[6]),
      .load_s8(stage_load[7]),
      .radius_exp_s4(radius_exp_s4_q),
      .radius_mant_s4(radius_mant_s4_q),
      .major_exp_s4(major_one_exp_s4_q),
      .scaled_major_s4(scaled_major_s4_q),
      .blur_s4(blur_s4),
      .length_factor_s6(length_factor_s6),
      .rule_s6(rule_s6),
      .max_probes_s6(max_probes_s6),
      .thresholds_s6(thresholds_s6),
      .length_factor_s7(length_factor_s7),
      .rule_s7(rule_s7),
      .log_blur_s7(log_blur_s7),
      .clamp_log_s7(clamp_log_s7),
      .clamp_factor_s7(clamp_factor_s7),
      .lod_raw_s8(feline_lod_s8),
      .count_s8(feline_count_s8),
      .row_s8(feline_row_s8),
      .factor_s8(feline_factor_s8)
  );

  // s9: bias, then the sampler and level clamps
  wire signed [LOD_SUM_W-1:0] lod_raw_s9 = aniso_s8 ?
      {{(LOD_SUM_W - CPT_LOD_W) {feline_lod_s8[CPT_LOD_W-1]}}, feline_lod_s8} :
      major_lod_q[8][LOD_SUM_W-1:0];
  wire signed [LOD_SUM_W-1:0] lod_sum_s9 = {lod_offset_s8[OFFSET_W-1], lod_offset_s8} +
      (lod_explicit_s8 ? 16'sd0 : lod_raw_s9);
  wire signed [LOD_SUM_W-1:0] lod_s9 = (lod_sum_s9 < $signed(
      LOD_LOW
  )) ? LOD_LOW : ((lod_sum_s9 > $signed(
      LOD_HIGH
  )) ? LOD_HIGH : lod_sum_s9);
  wire signed [LOD_SUM_W-1:0] lod_floor_s9 = (lod_s9 < $signed(
      {4'b0, lod_min_s8}
  )) ? $signed(
      {4'b0, lod_min_s8}
  ) : lod_s9;
  wire [CLAMP_W-1:0] lod_clamped_s9 = (lod_floor_s9 > $signed(
      {4'b0, lod_max_s8}
  )) ? lod_max_s8 : lod_floor_s9[CLAMP_W-1:0];
  wire [LEVEL_W-1:0] level_nearest_s9 = lod_clamped_s9[CLAMP_W-1:8] + {3'b0, lod_clamped_s9[7]};

  // s9: one probe once the LOD reaches the 1x1 level
  wire single_s9 = !aniso_s8 || error_s8 || (lod_s9 >= $signed({4'b0, top_level_s8, 8'b0}));

  // s9: step components, cleared at the end for a single probe
  wire [FP32_W-1:0] step_u_full;
  wire [FP32_W-1:0] step_v_full;

  cpt_aniso_step u_step_u (
      .component(comp_u_q[8]),
      .factor(feline_factor_s8),
      .step(step_u_full)
  );

  cpt_aniso_step u_step_v (
      .component(comp_v_q[8]),
      .factor(feline_factor_s8),
      .step(step_v_full)
  );

  reg [LEVEL_W-1:0] level_s9_q;
  reg [LFRAC_W-1:0] lfrac_s9_q;
  reg [COUNT_W-1:0] count_s9_q;
  reg [  ROW_W-1:0] row_s9_q;
  reg [ FP32_W-1:0] step_u_s9_q;
  reg [ FP32_W-1:0] step_v_s9_q;

  always @(posedge clk) begin
    if (stage_load[8]) begin
      if (error_s8) begin
        level_s9_q <= {LEVEL_W{1'b0}};
        lfrac_s9_q <= {LFRAC_W{1'b0}};
      end else if (nearest_s8) begin
        level_s9_q <= level_nearest_s9;
        lfrac_s9_q <= {LFRAC_W{1'b0}};
      end else begin
        level_s9_q <= lod_clamped_s9[CLAMP_W-1:8];
        lfrac_s9_q <= lod_clamped_s9[7:0];
      end
      count_s9_q <= single_s9 ? ONE_PROBE : feline_count_s8;
      row_s9_q <= single_s9 ? {ROW_W{1'b0}} : feline_row_s8;
      step_u_s9_q <= single_s9 ? {FP32_W{1'b0}} : step_u_full;
      step_v_s9_q <= single_s9 ? {FP32_W{1'b0}} : step_v_full;
    end
  end

  assign level_s9 = level_s9_q;
  assign lfrac_s9 = lfrac_s9_q;
  assign layer_s9 = layer_q[9];
  assign count_s9 = count_s9_q;
  assign row_s9 = row_s9_q;
  assign step_u_s9 = step_u_s9_q;
  assign step_v_s9 = step_v_s9_q;

endmodule
