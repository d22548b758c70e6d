module cpt_aniso (
    clk,
    rst_n,
    qd_valid,
    qd_data,
    reg_param,
    qa_valid,
    qa_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input qd_valid;
  input [QD_W-1:0] qd_data;
  input [127:0] reg_param;
  output qa_valid;
  output [QA_W-1:0] qa_data;

  localparam STAGES = 9;
  localparam FP32_W = 32;
  localparam LANE_VEC_W = CPT_LANES * FP32_W;
  localparam PARAM_W = 32;
  localparam SIZE_W = 15;
  localparam SIZE_LOG_W = 4;
  localparam LOD_REQ_W = CPT_LOD_W;
  localparam OFFSET_W = 15;
  localparam CLAMP_W = SC_CLAMP_W;
  localparam LAYER_W = QA_LAYER_W;
  localparam LEVEL_W = QA_LEVEL_W;
  localparam LFRAC_W = QA_LFRAC_W;
  localparam [QA_NPROBE_W-1:0] ONE_PROBE = 1;

  // quad fields that only wait for the setup result
  localparam DL_SLOT_LSB = 0;
  localparam DL_U_LSB = DL_SLOT_LSB + CPT_SLOT_W;
  localparam DL_V_LSB = DL_U_LSB + LANE_VEC_W;
  localparam DL_REF_LSB = DL_V_LSB + LANE_VEC_W;
  localparam DL_TCTX_LSB = DL_REF_LSB + LANE_VEC_W;
  localparam DL_SCTX_LSB = DL_TCTX_LSB + TC_W;
  localparam DL_W = DL_SCTX_LSB + SC_W;
  localparam DL_DEPTH = 32;
  localparam DL_PTR_W = 5;
  localparam [DL_PTR_W-1:0] DL_READ_LAG = STAGES - 1;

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

  // s1: quad fields
  wire [SIZE_W-1:0] width_s1 = {1'b0, qd_tctx[TC_WM1_LSB+:TC_WM1_W]} + 15'd1;
  wire [SIZE_W-1:0] height_s1 = {1'b0, qd_tctx[TC_HM1_LSB+:TC_HM1_W]} + 15'd1;
  wire [SC_PSET_W-1:0] pset_s1 = qd_sctx[SC_PSET_LSB+:SC_PSET_W];

  reg [SIZE_W-1:0] width_s1_q;
  reg [SIZE_LOG_W-1:0] width_log_s1_q;
  reg [SIZE_W-1:0] height_s1_q;
  reg [SIZE_LOG_W-1:0] height_log_s1_q;
  reg is_array_s1_q;
  reg [LAYER_W-1:0] layer_max_s1_q;
  reg [QR_LOD_W-1:0] lod_req_s1_q;
  reg [SC_BIAS_W-1:0] lod_bias_s1_q;
  reg [CLAMP_W-1:0] lod_min_s1_q;
  reg [CLAMP_W-1:0] lod_max_s1_q;
  reg [TC_LEVELS_W-1:0] levels_s1_q;
  // one register read per quad, so a parameter write never splits a set; the
  // anisotropic setup that consumes it is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PARAM_W-1:0] param_s1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (qd_valid) begin
      width_s1_q <= width_s1;
      width_log_s1_q <= floor_log2(width_s1);
      height_s1_q <= height_s1;
      height_log_s1_q <= floor_log2(height_s1);
      is_array_s1_q <= (qd_tctx[TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_ARRAY);
      layer_max_s1_q <= qd_tctx[TC_LAYM1_LSB+:TC_LAYM1_W];
      lod_req_s1_q <= qd_req[QR_LOD_LSB+:QR_LOD_W];
      lod_bias_s1_q <= qd_sctx[SC_BIAS_LSB+:SC_BIAS_W];
      lod_min_s1_q <= qd_sctx[SC_MINLOD_LSB+:SC_CLAMP_W];
      lod_max_s1_q <= qd_sctx[SC_MAXLOD_LSB+:SC_CLAMP_W];
      levels_s1_q <= qd_tctx[TC_LEVELS_LSB+:TC_LEVELS_W];
      param_s1_q <= reg_param[pset_s1*PARAM_W+:PARAM_W];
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
  reg lod_explicit_q[1:6];
  reg nearest_q[1:8];
  reg [OFFSET_W-1:0] lod_offset_q[2:6];
  reg [CLAMP_W-1:0] lod_min_q[2:7];
  reg [CLAMP_W-1:0] lod_high_q[2:7];
  integer stage;

  always @(posedge clk) begin
    if (qd_valid) begin
      error_q[1] <= qd_data[QD_ERR_BIT];
      lod_explicit_q[1] <= qd_req[QR_LODEXP_BIT];
      nearest_q[1] <= (qd_sctx[SC_FILTER_LSB+:SC_FILTER_W] == CPT_FILTER_POINT) ||
          (qd_sctx[SC_FILTER_LSB+:SC_FILTER_W] == CPT_FILTER_BILINEAR);
    end
    if (valid_q[1]) begin
      lod_offset_q[2] <= lod_offset_s2;
      lod_min_q[2] <= lod_min_s1_q;
      lod_high_q[2] <= lod_high_s2;
    end
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      if (valid_q[stage-1]) begin
        error_q[stage] <= error_q[stage-1];
        if (stage <= 6) begin
          lod_explicit_q[stage] <= lod_explicit_q[stage-1];
        end
        if (stage <= 8) begin
          nearest_q[stage] <= nearest_q[stage-1];
        end
        if ((stage >= 3) && (stage <= 6)) begin
          lod_offset_q[stage] <= lod_offset_q[stage-1];
        end
        if ((stage >= 3) && (stage <= 7)) begin
          lod_min_q[stage]  <= lod_min_q[stage-1];
          lod_high_q[stage] <= lod_high_q[stage-1];
        end
      end
    end
  end

  // lanes
  wire [LEVEL_W-1:0] level_s9[0:CPT_LANES-1];
  wire [LFRAC_W-1:0] lfrac_s9[0:CPT_LANES-1];
  wire [LAYER_W-1:0] layer_s9[0:CPT_LANES-1];

  genvar lane;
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
          .width_s1(width_s1_q),
          .width_log_s1(width_log_s1_q),
          .height_s1(height_s1_q),
          .height_log_s1(height_log_s1_q),
          .is_array_s1(is_array_s1_q),
          .layer_max_s1(layer_max_s1_q),
          .lod_offset_s6(lod_offset_q[6]),
          .lod_explicit_s6(lod_explicit_q[6]),
          .lod_min_s7(lod_min_q[7]),
          .lod_max_s7(lod_high_q[7]),
          .nearest_s8(nearest_q[8]),
          .error_s8(error_q[8]),
          .level_s9(level_s9[lane]),
          .lfrac_s9(lfrac_s9[lane]),
          .layer_s9(layer_s9[lane])
      );
    end
  endgenerate

  // delay line for the fields that pass through
  reg [DL_PTR_W-1:0] delay_ptr_q;
  wire [DL_W-1:0] delay_wr_data;
  wire [DL_W-1:0] delay_rd_data;

  assign delay_wr_data[DL_SLOT_LSB+:CPT_SLOT_W] = qd_req[QR_SLOT_LSB+:CPT_SLOT_W];
  assign delay_wr_data[DL_U_LSB+:LANE_VEC_W] = qd_req[QR_U_LSB+:LANE_VEC_W];
  assign delay_wr_data[DL_V_LSB+:LANE_VEC_W] = qd_req[QR_V_LSB+:LANE_VEC_W];
  assign delay_wr_data[DL_REF_LSB+:LANE_VEC_W] = qd_req[QR_REF_LSB+:LANE_VEC_W];
  assign delay_wr_data[DL_TCTX_LSB+:TC_W] = qd_tctx;
  assign delay_wr_data[DL_SCTX_LSB+:SC_W] = qd_sctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_ptr_q <= {DL_PTR_W{1'b0}};
    end else begin
      delay_ptr_q <= delay_ptr_q + 1'b1;
    end
  end

  // written at the input edge and read one edge before the output so the
  // registered read lines up with stage 9
  cpt_ram_1r1w #(
      .DEPTH(DL_DEPTH),
      .WIDTH(DL_W)
  ) u_delay (
      .clk(clk),
      .rd_en(valid_q[STAGES-1]),
      .rd_addr(delay_ptr_q - DL_READ_LAG),
      .rd_data(delay_rd_data),
      .wr_en(qd_valid),
      .wr_addr(delay_ptr_q),
      .wr_data(delay_wr_data)
  );

  // output record
  wire error_s9 = error_q[STAGES];
  wire [LANE_VEC_W-1:0] lane_zero = {LANE_VEC_W{1'b0}};

  assign qa_valid = valid_q[STAGES];
  assign qa_data[QA_SLOT_LSB+:CPT_SLOT_W] = delay_rd_data[DL_SLOT_LSB+:CPT_SLOT_W];
  assign qa_data[QA_ERR_BIT] = error_s9;
  assign qa_data[QA_U_LSB+:LANE_VEC_W] = error_s9 ? lane_zero : delay_rd_data[DL_U_LSB+:LANE_VEC_W];
  assign qa_data[QA_V_LSB+:LANE_VEC_W] = error_s9 ? lane_zero : delay_rd_data[DL_V_LSB+:LANE_VEC_W];
  assign qa_data[QA_STEPU_LSB+:LANE_VEC_W] = lane_zero;
  assign qa_data[QA_STEPV_LSB+:LANE_VEC_W] = lane_zero;
  assign qa_data[QA_REF_LSB+:LANE_VEC_W] = error_s9 ? lane_zero :
      delay_rd_data[DL_REF_LSB+:LANE_VEC_W];
  assign qa_data[QA_TCTX_LSB+:TC_W] = delay_rd_data[DL_TCTX_LSB+:TC_W];
  assign qa_data[QA_SCTX_LSB+:SC_W] = delay_rd_data[DL_SCTX_LSB+:SC_W];

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_out
      assign qa_data[QA_LAYER_LSB+lane*LAYER_W+:LAYER_W] = layer_s9[lane];
      assign qa_data[QA_FACE_LSB+lane*QA_FACE_W+:QA_FACE_W] = {QA_FACE_W{1'b0}};
      assign qa_data[QA_LEVEL_LSB+lane*LEVEL_W+:LEVEL_W] = level_s9[lane];
      assign qa_data[QA_LFRAC_LSB+lane*LFRAC_W+:LFRAC_W] = lfrac_s9[lane];
      assign qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] = ONE_PROBE;
      assign qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W] = {QA_WROW_W{1'b0}};
    end
  endgenerate

endmodule
