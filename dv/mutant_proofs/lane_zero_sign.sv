module lane_zero_sign (
    clk,
    stage_load,
    deriv,
    deriv_flip,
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
    error_s8
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam PARTS = 4;

  input clk;
  input [8:0] stage_load;
  // dudx, dvdx, dudy and dvdy of the lane
  input [PARTS*32-1:0] deriv;
  input [PARTS-1:0] deriv_flip;
  input [31:0] coord_r;
  input cube_s1;
  input [QC_FACE_W-1:0] cube_face_s1;
  input [31:0] cube_dsdx_s1;
  input [31:0] cube_dtdx_s1;
  input [31:0] cube_dsdy_s1;
  input [31:0] cube_dtdy_s1;
  input [14:0] width_s1;
  input [14:0] height_s1;
  input [3:0] width_log_s1;
  input [3:0] height_log_s1;
  input is_array_s1;
  input [QA_LAYER_W-1:0] layer_max_s1;
  input [9:0] length_factor_s3;
  input [9:0] blur_s4;
  input [9:0] length_factor_s6;
  input rule_s6;
  input [QA_NPROBE_W-1:0] max_probes_s6;
  input [17*25-1:0] thresholds_s6;
  input [9:0] length_factor_s7;
  input rule_s7;
  input [17:0] log_blur_s7;
  input [17:0] clamp_log_s7;
  input [15:0] clamp_factor_s7;
  input aniso_s8;
  input [3:0] top_level_s8;
  input [14:0] lod_offset_s8;
  input lod_explicit_s8;
  input [SC_CLAMP_W-1:0] lod_min_s8;
  input [SC_CLAMP_W-1:0] lod_max_s8;
  input nearest_s8;
  input error_s8;

  wire [QA_LEVEL_W-1:0] gold_level_s9;
  wire [QA_LFRAC_W-1:0] gold_lfrac_s9;
  wire [QA_LAYER_W-1:0] gold_layer_s9;
  wire [QA_NPROBE_W-1:0] gold_count_s9;
  wire [QA_WROW_W-1:0] gold_row_s9;
  wire [31:0] gold_step_u_s9;
  wire [31:0] gold_step_v_s9;
  wire [QA_LEVEL_W-1:0] gate_level_s9;
  wire [QA_LFRAC_W-1:0] gate_lfrac_s9;
  wire [QA_LAYER_W-1:0] gate_layer_s9;
  wire [QA_NPROBE_W-1:0] gate_count_s9;
  wire [QA_WROW_W-1:0] gate_row_s9;
  wire [31:0] gate_step_u_s9;
  wire [31:0] gate_step_v_s9;

  // the second copy may see the other sign of a derivative that is an exact zero
  wire [PARTS*32-1:0] deriv_other;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_deriv
      wire [31:0] word = deriv[part*32+:32];
      assign deriv_other[part*32+:32] = {word[31] ^ (deriv_flip[part] && word[30:0] == 31'd0), word[30:0]};
    end
  endgenerate

  cpt_aniso_lane gold (
      .clk(clk),
      .stage_load(stage_load),
      .dudx(deriv[0*32+:32]),
      .dvdx(deriv[1*32+:32]),
      .dudy(deriv[2*32+:32]),
      .dvdy(deriv[3*32+:32]),
      .coord_r(coord_r),
      .cube_s1(cube_s1),
      .cube_face_s1(cube_face_s1),
      .cube_dsdx_s1(cube_dsdx_s1),
      .cube_dtdx_s1(cube_dtdx_s1),
      .cube_dsdy_s1(cube_dsdy_s1),
      .cube_dtdy_s1(cube_dtdy_s1),
      .width_s1(width_s1),
      .height_s1(height_s1),
      .width_log_s1(width_log_s1),
      .height_log_s1(height_log_s1),
      .is_array_s1(is_array_s1),
      .layer_max_s1(layer_max_s1),
      .length_factor_s3(length_factor_s3),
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
      .aniso_s8(aniso_s8),
      .top_level_s8(top_level_s8),
      .lod_offset_s8(lod_offset_s8),
      .lod_explicit_s8(lod_explicit_s8),
      .lod_min_s8(lod_min_s8),
      .lod_max_s8(lod_max_s8),
      .nearest_s8(nearest_s8),
      .error_s8(error_s8),
      .level_s9(gold_level_s9),
      .lfrac_s9(gold_lfrac_s9),
      .layer_s9(gold_layer_s9),
      .count_s9(gold_count_s9),
      .row_s9(gold_row_s9),
      .step_u_s9(gold_step_u_s9),
      .step_v_s9(gold_step_v_s9)
  );

  cpt_aniso_lane gate (
      .clk(clk),
      .stage_load(stage_load),
      .dudx(deriv_other[0*32+:32]),
      .dvdx(deriv_other[1*32+:32]),
      .dudy(deriv_other[2*32+:32]),
      .dvdy(deriv_other[3*32+:32]),
      .coord_r(coord_r),
      .cube_s1(cube_s1),
      .cube_face_s1(cube_face_s1),
      .cube_dsdx_s1(cube_dsdx_s1),
      .cube_dtdx_s1(cube_dtdx_s1),
      .cube_dsdy_s1(cube_dsdy_s1),
      .cube_dtdy_s1(cube_dtdy_s1),
      .width_s1(width_s1),
      .height_s1(height_s1),
      .width_log_s1(width_log_s1),
      .height_log_s1(height_log_s1),
      .is_array_s1(is_array_s1),
      .layer_max_s1(layer_max_s1),
      .length_factor_s3(length_factor_s3),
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
      .aniso_s8(aniso_s8),
      .top_level_s8(top_level_s8),
      .lod_offset_s8(lod_offset_s8),
      .lod_explicit_s8(lod_explicit_s8),
      .lod_min_s8(lod_min_s8),
      .lod_max_s8(lod_max_s8),
      .nearest_s8(nearest_s8),
      .error_s8(error_s8),
      .level_s9(gate_level_s9),
      .lfrac_s9(gate_lfrac_s9),
      .layer_s9(gate_layer_s9),
      .count_s9(gate_count_s9),
      .row_s9(gate_row_s9),
      .step_u_s9(gate_step_u_s9),
      .step_v_s9(gate_step_v_s9)
  );
  // both copies start from one common state
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // a step component {sign, exponent, seven fraction bits, sticky} may differ only in the sign of a zero
  function automatic zero_sign_only;
    input [16:0] first_comp;
    input [16:0] second_comp;
    begin
      zero_sign_only = first_comp[15:0] == second_comp[15:0] &&
          (first_comp[16] == second_comp[16] || first_comp[15:0] == 16'd0);
    end
  endfunction

  // registers that hold the sign of a part, beside its magnitude
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire same_capture =
          gold.frac_s1_q[part] == gate.frac_s1_q[part] &&
          gold.exp_s1_q[part] == gate.exp_s1_q[part] &&
          gold.zero_s1_q[part] == gate.zero_s1_q[part] &&
          gold.inf_s1_q[part] == gate.inf_s1_q[part] &&
          (gold.sign_s1_q[part] == gate.sign_s1_q[part] ||
           (gold.exp_s1_q[part] == 8'd0 && gold.frac_s1_q[part] == 23'd0 && gold.zero_s1_q[part])) &&
          zero_sign_only(gold.comp_s1_q[part], gate.comp_s1_q[part]);
      wire same_setup =
          gold.setup_e_s2_q[part] == gate.setup_e_s2_q[part] &&
          gold.setup_w_s2_q[part] == gate.setup_w_s2_q[part] &&
          (gold.setup_sign_s2_q[part] == gate.setup_sign_s2_q[part] ||
           (gold.setup_e_s2_q[part] == 8'd0 && gold.setup_w_s2_q[part] == 24'd0));
      wire same_major_parts =
          zero_sign_only(gold.comp_q[2][part], gate.comp_q[2][part]) &&
          zero_sign_only(gold.comp_q[3][part], gate.comp_q[3][part]);
      wire same_diagonal =
          gold.diag_e_s3_q[part] == gate.diag_e_s3_q[part] &&
          gold.diag_m_s3_q[part] == gate.diag_m_s3_q[part];

      always @(*) begin
        if (first) begin
          assume (same_capture);
          assume (same_setup);
          assume (same_major_parts);
          assume (same_diagonal);
        end
        assert (same_capture);
        assert (same_setup);
        assert (same_major_parts);
        assert (same_diagonal);
      end
    end
  endgenerate

  // step components of the major vector and its LOD, s5 to s8
  genvar stage;
  generate
    for (stage = 5; stage <= 8; stage = stage + 1) begin : g_step_stage
      wire same_step =
          zero_sign_only(gold.comp_u_q[stage], gate.comp_u_q[stage]) &&
          zero_sign_only(gold.comp_v_q[stage], gate.comp_v_q[stage]) &&
          gold.major_lod_q[stage] == gate.major_lod_q[stage];

      always @(*) begin
        if (first) assume (same_step);
        assert (same_step);
      end
    end

    for (stage = 2; stage <= 9; stage = stage + 1) begin : g_layer_stage
      always @(*) begin
        if (first) assume (gold.layer_q[stage] == gate.layer_q[stage]);
        assert (gold.layer_q[stage] == gate.layer_q[stage]);
      end
    end
  endgenerate

  // the other registers of the lane
  wire same_lane =
      gold.coord_r_s1_q == gate.coord_r_s1_q &&
      gold.radius_exp_s3_q[0] == gate.radius_exp_s3_q[0] &&
      gold.radius_exp_s3_q[1] == gate.radius_exp_s3_q[1] &&
      gold.radius_mant_s3_q[0] == gate.radius_mant_s3_q[0] &&
      gold.radius_mant_s3_q[1] == gate.radius_mant_s3_q[1] &&
      gold.radius_exp_s4_q == gate.radius_exp_s4_q &&
      gold.radius_mant_s4_q == gate.radius_mant_s4_q &&
      gold.major_exp_s4_q == gate.major_exp_s4_q &&
      gold.major_mant_s4_q == gate.major_mant_s4_q &&
      gold.major_one_exp_s4_q == gate.major_one_exp_s4_q &&
      gold.scaled_major_s4_q == gate.scaled_major_s4_q &&
      zero_sign_only(gold.comp_u_s4_q, gate.comp_u_s4_q) &&
      zero_sign_only(gold.comp_v_s4_q, gate.comp_v_s4_q) &&
      gold.level_s9_q == gate.level_s9_q &&
      gold.lfrac_s9_q == gate.lfrac_s9_q &&
      gold.count_s9_q == gate.count_s9_q &&
      gold.row_s9_q == gate.row_s9_q &&
      gold.step_u_s9_q == gate.step_u_s9_q &&
      gold.step_v_s9_q == gate.step_v_s9_q;
  // the products of equal operands are equal, and the script cuts every product of the
  // setup to a free value, so that the solver never compares two multipliers
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_product
      always @(*) begin
        if (gold.frac_s2[part] == gate.frac_s2[part]) assume (gold.prod_s2[part] == gate.prod_s2[part]);
      end
    end
  endgenerate

  always @(*) begin
    if (gold.comp_u_q[8][7:1] == gate.comp_u_q[8][7:1] && gold.feline_factor_s8 == gate.feline_factor_s8)
      assume (gold.u_step_u.product == gate.u_step_u.product);
    if (gold.comp_v_q[8][7:1] == gate.comp_v_q[8][7:1] && gold.feline_factor_s8 == gate.feline_factor_s8)
      assume (gold.u_step_v.product == gate.u_step_v.product);
  end

  // no sign reaches the probe count unit, whose inputs are asserted equal above, so one free
  // value stands for its outputs in both copies (the script cuts them)
  always @(*) begin
    assume (gold.feline_lod_s8 == gate.feline_lod_s8);
    assume (gold.feline_count_s8 == gate.feline_count_s8);
    assume (gold.feline_row_s8 == gate.feline_row_s8);
    assume (gold.feline_factor_s8 == gate.feline_factor_s8);
  end

  always @(*) begin
    if (first) begin
      assume (same_lane);
    end
    assert (same_lane);

    // what cpt_aniso writes into the quad record, in every cycle
    assert (gold_level_s9 == gate_level_s9);
    assert (gold_lfrac_s9 == gate_lfrac_s9);
    assert (gold_layer_s9 == gate_layer_s9);
    assert (gold_count_s9 == gate_count_s9);
    assert (gold_row_s9 == gate_row_s9);
    assert (gold_step_u_s9 == gate_step_u_s9);
    assert (gold_step_v_s9 == gate_step_v_s9);
  end

endmodule
