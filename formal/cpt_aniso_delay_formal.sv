module cpt_aniso_delay_formal (
    clk,
    rst_n,
    qd_valid,
    qd_data,
    reg_param,
    cube_valid,
    cube_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input qd_valid;
  input [QD_W-1:0] qd_data;
  input [CPT_PARAMS_W-1:0] reg_param;
  input cube_valid;
  input [QC_W-1:0] cube_data;

  localparam LANE_VEC_W = 128;

  // narrow delay line: the fields that only pass through the delay RAM are held at zero but for a
  // few bits spread over its macro columns (slot bits 0 and 1, bit 0 of u, v and the shadow
  // reference, bit 127 of u and the reference, the texture type, and the first and last sampler
  // bits). Every column of the RAM is written, read and selected alike, so a column that goes
  // wrong in one copy goes wrong in the free ones too
  reg [QD_W-1:0] qd_narrow;

  always @(*) begin
    qd_narrow = qd_data;
    qd_narrow[QD_REQ_LSB+QR_SLOT_LSB+2+:CPT_SLOT_W-2] = {(CPT_SLOT_W - 2) {1'b0}};
    qd_narrow[QD_REQ_LSB+QR_U_LSB+1+:LANE_VEC_W-2] = {(LANE_VEC_W - 2) {1'b0}};
    qd_narrow[QD_REQ_LSB+QR_V_LSB+1+:LANE_VEC_W-1] = {(LANE_VEC_W - 1) {1'b0}};
    qd_narrow[QD_REQ_LSB+QR_REF_LSB+1+:LANE_VEC_W-2] = {(LANE_VEC_W - 2) {1'b0}};
    qd_narrow[QD_TCTX_LSB+:TC_W] = {TC_W{1'b0}};
    qd_narrow[QD_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W] = qd_data[QD_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W];
    qd_narrow[QD_SCTX_LSB+1+:SC_W-2] = {(SC_W - 2) {1'b0}};
  end

  wire prior_cube_pop;
  wire prior_qa_valid;
  wire [QA_W-1:0] prior_qa_data;
  wire cube_pop;
  wire qa_valid;
  wire [QA_W-1:0] qa_data;

  cpt_aniso_prior u_prior (
      .clk(clk),
      .rst_n(rst_n),
      .qd_valid(qd_valid),
      .qd_data(qd_narrow),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(prior_cube_pop),
      .qa_valid(prior_qa_valid),
      .qa_data(prior_qa_data)
  );

  cpt_aniso u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .qd_valid(qd_valid),
      .qd_data(qd_narrow),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(cube_pop),
      .qa_valid(qa_valid),
      .qa_data(qa_data)
  );

  // start in reset
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // every output in every cycle. From a free initial state the record is compared while it is
  // valid, because flops that no reset clears may start apart in the two copies. From a common
  // zero state (ZERO_START) it is compared in every cycle
  always @(*) begin
    assert (qa_valid == prior_qa_valid);
    assert (cube_pop == prior_cube_pop);
`ifdef ZERO_START
    assert (qa_data == prior_qa_data);
`else
    if (qa_valid) begin
      assert (qa_data == prior_qa_data);
    end
`endif
  end

  // a record read from a row that was written twice, 32 quads apart, in a run of back-to-back
  // quads (reset, 41 quads, output), reached within the bound
  reg [5:0] run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 6'd0;
    end else if (!qd_valid) begin
      run_q <= 6'd0;
    end else if (run_q != 6'd63) begin
      run_q <= run_q + 6'd1;
    end
  end
  always @(*) begin
    cover (qa_valid && (run_q >= 6'd41));
  end

endmodule

// the Feline lanes and the centre dividers are the same in both copies and take no part in the
// delay line, so both copies get these stubs in their place. Each output is a fixed function of
// the inputs, so the two copies agree on it and the output mux of stage 9 still selects between
// different values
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
  localparam SIZE_W = 15;
  localparam SIZE_LOG_W = 4;
  localparam FACTOR_IN_W = 10;
  localparam LOG_W = 18;
  localparam THRESH_N = 17;
  localparam THRESH_W = 25;
  localparam STEP_W = 16;
  localparam OFFSET_W = 15;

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
  input [QA_LAYER_W-1:0] layer_max_s1;
  input [FACTOR_IN_W-1:0] length_factor_s3;
  input [FACTOR_IN_W-1:0] blur_s4;
  input [FACTOR_IN_W-1:0] length_factor_s6;
  input rule_s6;
  input [QA_NPROBE_W-1:0] max_probes_s6;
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
  input [SC_CLAMP_W-1:0] lod_min_s8;
  input [SC_CLAMP_W-1:0] lod_max_s8;
  input nearest_s8;
  input error_s8;
  output [QA_LEVEL_W-1:0] level_s9;
  output [QA_LFRAC_W-1:0] lfrac_s9;
  output [QA_LAYER_W-1:0] layer_s9;
  output [QA_NPROBE_W-1:0] count_s9;
  output [QA_WROW_W-1:0] row_s9;
  output [FP32_W-1:0] step_u_s9;
  output [FP32_W-1:0] step_v_s9;

  assign level_s9 = dudx[QA_LEVEL_W-1:0];
  assign lfrac_s9 = dvdx[QA_LFRAC_W-1:0];
  assign layer_s9 = coord_r[QA_LAYER_W-1:0] ^ {{(QA_LAYER_W - QC_FACE_W) {1'b0}}, cube_face_s1};
  assign count_s9 = dudy[QA_NPROBE_W-1:0];
  assign row_s9 = dvdy[QA_WROW_W-1:0];
  assign step_u_s9 = cube_dsdx_s1 ^ cube_dtdx_s1;
  assign step_v_s9 = cube_dsdy_s1 ^ cube_dtdy_s1;

endmodule

module cpt_aniso_centre (
    clk,
    stage_load,
    coord,
    major,
    centre
);

  input clk;
  input [9:2] stage_load;
  input [31:0] coord;
  input [31:0] major;
  output [31:0] centre;

  assign centre = coord ^ major;

endmodule
