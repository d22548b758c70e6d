module cpt_aniso_chk (
    clk,
    rst_n,
    qd_valid,
    qd_data,
    cube_valid,
    cube_data,
    cube_pop,
    qa_valid,
    qa_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input logic clk;
  input logic rst_n;
  input logic qd_valid;
  input logic [QD_W-1:0] qd_data;
  input logic cube_valid;
  input logic [QC_W-1:0] cube_data;
  input logic cube_pop;
  input logic qa_valid;
  input logic [QA_W-1:0] qa_data;

  localparam int LATENCY = 9;
  localparam int LANE_VEC_W = 128;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // cycles since reset, so $past never reaches back across a reset
  logic [3:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 4'(LATENCY)) begin
      settled <= settled + 1'b1;
    end
  end

  wire ready = (settled == 4'(LATENCY));
  wire qa_error = qa_data[QA_ERR_BIT];
  wire [TC_W-1:0] qa_tctx = qa_data[QA_TCTX_LSB+:TC_W];
  wire [SC_W-1:0] qa_sctx = qa_data[QA_SCTX_LSB+:SC_W];
  wire [TC_LEVELS_W-1:0] qa_levels = qa_tctx[TC_LEVELS_LSB+:TC_LEVELS_W];
  wire [TC_LAYM1_W-1:0] qa_laym1 = qa_tctx[TC_LAYM1_LSB+:TC_LAYM1_W];
  wire [SC_FILTER_W-1:0] qa_filter = qa_sctx[SC_FILTER_LSB+:SC_FILTER_W];
  wire qa_nearest = (qa_filter == CPT_FILTER_POINT) || (qa_filter == CPT_FILTER_BILINEAR);
  wire qa_cube = (qa_tctx[TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_CUBE);
  wire qd_cube = qd_valid && !qd_data[QD_ERR_BIT] &&
      (qd_data[QD_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_CUBE);

  logic [CPT_LANES-1:0] level_ok;
  logic [CPT_LANES-1:0] lfrac_ok;
  logic [CPT_LANES-1:0] layer_ok;
  logic [CPT_LANES-1:0] count_ok;
  logic [CPT_LANES-1:0] lane_zero;
  logic [CPT_LANES-1:0] max_ok;
  logic [CPT_LANES-1:0] row_ok;
  logic [CPT_LANES-1:0] single_ok;
  logic [CPT_LANES-1:0] lane_single;
  logic [CPT_LANES-1:0] face_ok;
  logic [CPT_LANES-1:0] centre_ok;
  logic [CPT_LANES-1:0] record_ok;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      level_ok[lane] = (qa_levels == 0) ||
          (qa_data[QA_LEVEL_LSB+lane*QA_LEVEL_W+:QA_LEVEL_W] <= qa_levels - 1);
      lfrac_ok[lane] = !qa_nearest || (qa_data[QA_LFRAC_LSB+lane*QA_LFRAC_W+:QA_LFRAC_W] == 0);
      layer_ok[lane] = (qa_data[QA_LAYER_LSB+lane*QA_LAYER_W+:QA_LAYER_W] <= qa_laym1) &&
          ((qa_tctx[TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_ARRAY) || qa_cube ||
           (qa_data[QA_LAYER_LSB+lane*QA_LAYER_W+:QA_LAYER_W] == 0));
      count_ok[lane] = (qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] >= 1) &&
          (qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] <= 16);
      max_ok[lane] = qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] <=
          QA_NPROBE_W'(qa_sctx[SC_MAXP_LSB+:SC_MAXP_W]) + 1'b1;
      // a row belongs to one probe count, row 0 to the single probe
      row_ok[lane] = (qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W] <= 60) &&
          ((qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] == 1) ?
           (qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W] == 0) :
           ((7'(qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W]) + 7'd7) >> 2 ==
            7'(qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W])));
      single_ok[lane] = (qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] != 1) ||
          ((qa_data[QA_STEPU_LSB+lane*32+:32] == 0) && (qa_data[QA_STEPV_LSB+lane*32+:32] == 0));
      lane_single[lane] = (qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] == 1) &&
          (qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W] == 0);
      lane_zero[lane] = (qa_data[QA_LAYER_LSB+lane*QA_LAYER_W+:QA_LAYER_W] == 0) &&
          (qa_data[QA_FACE_LSB+lane*QA_FACE_W+:QA_FACE_W] == 0) &&
          (qa_data[QA_LEVEL_LSB+lane*QA_LEVEL_W+:QA_LEVEL_W] == 0) &&
          (qa_data[QA_LFRAC_LSB+lane*QA_LFRAC_W+:QA_LFRAC_W] == 0) &&
          (qa_data[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] == 1) &&
          (qa_data[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W] == 0);
      // a cube lane is on a face named by its layer, other lanes have face 0
      face_ok[lane] = qa_cube && !qa_error ?
          (qa_data[QA_LAYER_LSB+lane*QA_LAYER_W+:QA_LAYER_W] <= 5) &&
          (QA_LAYER_W'(qa_data[QA_FACE_LSB+lane*QA_FACE_W+:QA_FACE_W]) ==
           qa_data[QA_LAYER_LSB+lane*QA_LAYER_W+:QA_LAYER_W]) :
          (qa_data[QA_FACE_LSB+lane*QA_FACE_W+:QA_FACE_W] == 0);
      // face coordinates lie in [0, 1], and fp32 magnitudes order as integers
      centre_ok[lane] = (qa_data[QA_U_LSB+lane*32+:32] <= 32'h3f800000) &&
          (qa_data[QA_V_LSB+lane*32+:32] <= 32'h3f800000);
      // a cube record has a positive normal A with |sc| and |tc| at most A
      record_ok[lane] = !cube_data[lane*QC_LANE_W+QC_MA_LSB+31] &&
          (cube_data[lane*QC_LANE_W+QC_MA_LSB+23+:8] != 8'd0) &&
          (cube_data[lane*QC_LANE_W+QC_MA_LSB+23+:8] != 8'd255) &&
          (cube_data[lane*QC_LANE_W+QC_SC_LSB+:31] <= cube_data[lane*QC_LANE_W+QC_MA_LSB+:31]) &&
          (cube_data[lane*QC_LANE_W+QC_TC_LSB+:31] <= cube_data[lane*QC_LANE_W+QC_MA_LSB+:31]) &&
          (cube_data[lane*QC_LANE_W+QC_FACE_LSB+:QC_FACE_W] <= 5);
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  // fixed latency, one quad per clock
  a_latency :
  assert property (qd_valid |-> ##LATENCY qa_valid);
  a_no_spurious :
  assert property (qa_valid && ready |-> $past(qd_valid, LATENCY));
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !qa_valid);

  // fields carried through the delay line
  a_slot :
  assert property (qa_valid && ready |-> qa_data[QA_SLOT_LSB+:CPT_SLOT_W] == $past(
      qd_data[QD_REQ_LSB+QR_SLOT_LSB+:CPT_SLOT_W], LATENCY
  ));
  a_error :
  assert property (qa_valid && ready |-> qa_error == $past(qd_data[QD_ERR_BIT], LATENCY));
  a_context :
  assert property (qa_valid && ready |-> qa_tctx == $past(
      qd_data[QD_TCTX_LSB+:TC_W], LATENCY
  ) && qa_sctx == $past(
      qd_data[QD_SCTX_LSB+:SC_W], LATENCY
  ));
  a_centre :
  assert property (qa_valid && ready && !qa_error && !qa_cube |-> qa_data[QA_U_LSB+:LANE_VEC_W] == $past(
      qd_data[QD_REQ_LSB+QR_U_LSB+:LANE_VEC_W], LATENCY
  ) && qa_data[QA_V_LSB+:LANE_VEC_W] == $past(
      qd_data[QD_REQ_LSB+QR_V_LSB+:LANE_VEC_W], LATENCY
  ) && qa_data[QA_REF_LSB+:LANE_VEC_W] == $past(
      qd_data[QD_REQ_LSB+QR_REF_LSB+:LANE_VEC_W], LATENCY
  ));
  a_cube_reference :
  assert property (qa_valid && ready && !qa_error && qa_cube |-> qa_data[QA_REF_LSB+:LANE_VEC_W] ==
                   $past(
      qd_data[QD_REQ_LSB+QR_REF_LSB+:LANE_VEC_W], LATENCY
  ));

  // cube queue: one pop per quad, as it leaves stage 1, from a queue holding its record
  // the quad in stage 1 is held in a register here, because in Verilator $past of qd_data
  // disagreed with a register capture of it on the first quad after a reset
  logic stage1_valid;
  logic stage1_cube;
  logic [CPT_SLOT_W-1:0] stage1_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= qd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qd_valid) begin
      stage1_cube <= qd_cube;
      stage1_slot <= qd_data[QD_REQ_LSB+QR_SLOT_LSB+:CPT_SLOT_W];
    end
  end

  a_cube_pop :
  assert property (cube_pop == stage1_valid);
  a_cube_head_valid :
  assert property (cube_pop |-> cube_valid);
  a_cube_head_slot :
  assert property (cube_pop |-> cube_data[QC_SLOT_LSB+:CPT_SLOT_W] == stage1_slot);
  a_cube_record :
  assert property (cube_pop && stage1_cube |-> &record_ok);
  a_cube_face :
  assert property (qa_valid |-> &face_ok);
  a_cube_centre_range :
  assert property (qa_valid && qa_cube && !qa_error |-> &centre_ok);

  // field ranges
  a_level_range :
  assert property (qa_valid && !qa_error |-> &level_ok && &lfrac_ok);
  a_layer_range :
  assert property (qa_valid && !qa_error |-> &layer_ok);
  a_count_range :
  assert property (qa_valid |-> &count_ok);

  // probe counts and weight rows
  a_count_max :
  assert property (qa_valid && !qa_error |-> &max_ok);
  a_row_count :
  assert property (qa_valid |-> &row_ok);
  a_single_no_step :
  assert property (qa_valid |-> &single_ok);
  a_other_filters_single :
  assert property (qa_valid && (qa_filter != CPT_FILTER_ANISO) |-> &lane_single);

  // an error quad carries no lane data and one probe
  a_error_lanes :
  assert property (qa_valid && qa_error |-> &lane_zero &&
      qa_data[QA_U_LSB+:LANE_VEC_W] == 0 && qa_data[QA_V_LSB+:LANE_VEC_W] == 0 &&
      qa_data[QA_STEPU_LSB+:LANE_VEC_W] == 0 && qa_data[QA_STEPV_LSB+:LANE_VEC_W] == 0 &&
      qa_data[QA_REF_LSB+:LANE_VEC_W] == 0);

  c_back_to_back :
  cover property (qa_valid [* 4]);
  c_error :
  cover property (qa_valid && qa_error);
  c_aniso_many :
  cover property (qa_valid && !qa_error && (qa_filter == CPT_FILTER_ANISO) &&
                  qa_data[QA_NPROBE_LSB+:QA_NPROBE_W] > 1);
  c_aniso_sixteen :
  cover property (qa_valid && !qa_error && qa_data[QA_NPROBE_LSB+:QA_NPROBE_W] == 16);
  c_cube :
  cover property (qa_valid && qa_cube && !qa_error);
  c_cube_aniso :
  cover property (qa_valid && qa_cube && !qa_error && qa_data[QA_NPROBE_LSB+:QA_NPROBE_W] > 1);
  c_trilinear :
  cover property (qa_valid && !qa_error && !qa_nearest && qa_data[QA_LFRAC_LSB+:QA_LFRAC_W] != 0);

endmodule

bind cpt_aniso cpt_aniso_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .qd_valid(qd_valid),
    .qd_data(qd_data),
    .cube_valid(cube_valid),
    .cube_data(cube_data),
    .cube_pop(cube_pop),
    .qa_valid(qa_valid),
    .qa_data(qa_data)
);
