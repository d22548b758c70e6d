module cpt_cover (
    clk,
    rst_n,
    req_valid,
    req_ready,
    resp_valid,
    resp_ready,
    m_axi_arid,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rerror,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    rq_credit,
    qd_valid,
    qd_data,
    qq_credit,
    reg_param,
    qa_valid,
    qa_data,
    pc_valid,
    pq_credit,
    pd_valid,
    pd_credit,
    tx_valid,
    tx_qlast,
    ret_credit,
    slots_used,
    inv_tex,
    inv_smp,
    inv_texel
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input logic clk;
  input logic rst_n;
  input logic req_valid;
  input logic req_ready;
  input logic resp_valid;
  input logic resp_ready;
  input logic [CPT_AXI_ID_W-1:0] m_axi_arid;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [CPT_AXI_ID_W-1:0] m_axi_rid;
  input logic m_axi_rerror;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic rq_credit;
  input logic qd_valid;
  input logic [QD_W-1:0] qd_data;
  input logic qq_credit;
  input logic [CPT_PARAMS_W-1:0] reg_param;
  input logic qa_valid;
  input logic [QA_W-1:0] qa_data;
  input logic pc_valid;
  input logic pq_credit;
  input logic pd_valid;
  input logic pd_credit;
  input logic tx_valid;
  input logic tx_qlast;
  input logic ret_credit;
  input logic [CPT_SLOT_COUNT_W-1:0] slots_used;
  input logic inv_tex;
  input logic inv_smp;
  input logic inv_texel;

  localparam int unsigned FILL_IDS = CPT_TRACKERS;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // quad fields after the descriptor caches
  wire qd_good = qd_valid && !qd_data[QD_ERR_BIT];
  wire [SC_W-1:0] qd_sampler = qd_data[QD_SCTX_LSB+:SC_W];
  wire [SC_FILTER_W-1:0] filter = qd_sampler[SC_FILTER_LSB+:SC_FILTER_W];
  wire [TC_FMT_W-1:0] format = qd_data[QD_TCTX_LSB+TC_FMT_LSB+:TC_FMT_W];
  wire [TC_TYPE_W-1:0] texture_type = qd_data[QD_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W];
  wire [SC_WRAP_W-1:0] wrap_u = qd_sampler[SC_WRAPU_LSB+:SC_WRAP_W];
  wire [SC_WRAP_W-1:0] wrap_v = qd_sampler[SC_WRAPV_LSB+:SC_WRAP_W];
  wire compare = qd_sampler[SC_CMPEN_BIT];
  wire [SC_CMPF_W-1:0] compare_function = qd_sampler[SC_CMPF_LSB+:SC_CMPF_W];
  wire [SC_PSET_W-1:0] parameter_set = qd_sampler[SC_PSET_LSB+:SC_PSET_W];
  wire count_rule = reg_param[parameter_set*CPT_PARAM_W+CPT_PARAM_W-1];
  wire wrapped = qd_good && (texture_type != CPT_TYPE_CUBE);
  wire aniso = qd_good && (filter == CPT_FILTER_ANISO);

  // probe counts and cube faces after setup
  wire qa_good = qa_valid && !qa_data[QA_ERR_BIT];
  wire qa_aniso = qa_good && (qa_data[QA_SCTX_LSB+SC_FILTER_LSB+:SC_FILTER_W] == CPT_FILTER_ANISO);
  wire qa_cube = qa_good && (qa_data[QA_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_CUBE);

  function automatic logic lane_count(input logic [QA_W-1:0] quad, input logic [QA_NPROBE_W-1:0] count);
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      seen |= (quad[QA_NPROBE_LSB+lane*QA_NPROBE_W+:QA_NPROBE_W] == count);
    end
    return seen;
  endfunction

  function automatic logic lane_face(input logic [QA_W-1:0] quad, input logic [QA_FACE_W-1:0] face);
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      seen |= (quad[QA_FACE_LSB+lane*QA_FACE_W+:QA_FACE_W] == face);
    end
    return seen;
  endfunction

  // occupancy of each credit loop and of the AXI ids, from the nets between the units
  logic [4:0] rq_used;
  logic [4:0] qq_used;
  logic [3:0] pq_used;
  logic [7:0] pend_used;
  logic [4:0] ret_used;
  logic ret_first;
  logic [6:0] fills_open;
  logic [5:0] desc_reads_open;

  wire ar_fill = m_axi_arvalid && m_axi_arready && (32'(m_axi_arid) < FILL_IDS);
  wire ar_desc = m_axi_arvalid && m_axi_arready && (32'(m_axi_arid) >= FILL_IDS);
  wire r_beat = m_axi_rvalid && m_axi_rready;
  wire r_fill = r_beat && (32'(m_axi_rid) < FILL_IDS);
  wire r_desc = r_beat && (32'(m_axi_rid) >= FILL_IDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_used <= '0;
      qq_used <= '0;
      pq_used <= '0;
      pend_used <= '0;
      ret_used <= '0;
      ret_first <= 1'b1;
      fills_open <= '0;
      desc_reads_open <= '0;
    end else begin
      rq_used <= rq_used + 5'(req_valid && req_ready) - 5'(rq_credit);
      qq_used <= qq_used + 5'(qd_valid) - 5'(qq_credit);
      pq_used <= pq_used + 4'(pc_valid) - 4'(pq_credit);
      pend_used <= pend_used + 8'(pd_valid) - 8'(pd_credit);
      ret_used <= ret_used + 5'(tx_valid && ret_first) - 5'(ret_credit);
      if (tx_valid) begin
        ret_first <= tx_qlast;
      end
      fills_open <= fills_open + 7'(ar_fill) - 7'(r_fill && m_axi_rlast);
      desc_reads_open <= desc_reads_open + 6'(ar_desc) - 6'(r_desc && m_axi_rlast);
    end
  end

  wire slots_full = 32'(slots_used) == CPT_SLOTS;
  wire rq_full = 32'(rq_used) == CPT_RQ_DEPTH;
  wire qq_full = 32'(qq_used) == CPT_QQ_DEPTH;
  wire pq_full = 32'(pq_used) == CPT_PQ_DEPTH;
  wire pend_full = 32'(pend_used) == CPT_PEND_DEPTH;
  wire ret_full = 32'(ret_used) == CPT_RETQ_DEPTH;
  wire trackers_full = 32'(fills_open) == CPT_TRACKERS;

  // filter modes and probe filters
  c_filter_point : cover property (qd_good && filter == CPT_FILTER_POINT);
  c_filter_bilinear : cover property (qd_good && filter == CPT_FILTER_BILINEAR);
  c_filter_trilinear : cover property (qd_good && filter == CPT_FILTER_TRILINEAR);
  c_filter_aniso : cover property (aniso);
  c_probe_filter_bilinear : cover property (qd_good && filter != CPT_FILTER_POINT && !qd_sampler[SC_PFILT_BIT]);
  c_probe_filter_gauss : cover property (qd_good && filter != CPT_FILTER_POINT && qd_sampler[SC_PFILT_BIT]);

  // formats
  c_format_rgba8_unorm : cover property (qd_good && format == CPT_FMT_RGBA8_UNORM);
  c_format_rgba8_snorm : cover property (qd_good && format == CPT_FMT_RGBA8_SNORM);
  c_format_rgba8_srgb : cover property (qd_good && format == CPT_FMT_RGBA8_SRGB);
  c_format_rgb10a2 : cover property (qd_good && format == CPT_FMT_RGB10A2);
  c_format_rg16 : cover property (qd_good && format == CPT_FMT_RG16);
  c_format_rgba16f : cover property (qd_good && format == CPT_FMT_RGBA16F);
  c_format_r32f : cover property (qd_good && format == CPT_FMT_R32F);
  c_format_bc1 : cover property (qd_good && format == CPT_FMT_BC1);
  c_format_bc3 : cover property (qd_good && format == CPT_FMT_BC3);
  c_format_bc4 : cover property (qd_good && format == CPT_FMT_BC4);
  c_format_bc5 : cover property (qd_good && format == CPT_FMT_BC5);

  // wrap modes of 2D textures and arrays, per axis
  c_wrap_u_repeat : cover property (wrapped && wrap_u == CPT_WRAP_REPEAT);
  c_wrap_u_mirror : cover property (wrapped && wrap_u == CPT_WRAP_MIRROR);
  c_wrap_u_edge : cover property (wrapped && wrap_u == CPT_WRAP_EDGE);
  c_wrap_u_border : cover property (wrapped && wrap_u == CPT_WRAP_BORDER);
  c_wrap_v_repeat : cover property (wrapped && wrap_v == CPT_WRAP_REPEAT);
  c_wrap_v_mirror : cover property (wrapped && wrap_v == CPT_WRAP_MIRROR);
  c_wrap_v_edge : cover property (wrapped && wrap_v == CPT_WRAP_EDGE);
  c_wrap_v_border : cover property (wrapped && wrap_v == CPT_WRAP_BORDER);

  // texture types
  c_type_2d : cover property (qd_good && texture_type == CPT_TYPE_2D);
  c_type_array : cover property (qd_good && texture_type == CPT_TYPE_ARRAY);
  c_type_cube : cover property (qd_good && texture_type == CPT_TYPE_CUBE);

  // probe counts of anisotropic lanes
  c_probes_1 : cover property (qa_aniso && lane_count(qa_data, 5'd1));
  c_probes_2 : cover property (qa_aniso && lane_count(qa_data, 5'd2));
  c_probes_3 : cover property (qa_aniso && lane_count(qa_data, 5'd3));
  c_probes_4 : cover property (qa_aniso && lane_count(qa_data, 5'd4));
  c_probes_5 : cover property (qa_aniso && lane_count(qa_data, 5'd5));
  c_probes_6 : cover property (qa_aniso && lane_count(qa_data, 5'd6));
  c_probes_7 : cover property (qa_aniso && lane_count(qa_data, 5'd7));
  c_probes_8 : cover property (qa_aniso && lane_count(qa_data, 5'd8));
  c_probes_9 : cover property (qa_aniso && lane_count(qa_data, 5'd9));
  c_probes_10 : cover property (qa_aniso && lane_count(qa_data, 5'd10));
  c_probes_11 : cover property (qa_aniso && lane_count(qa_data, 5'd11));
  c_probes_12 : cover property (qa_aniso && lane_count(qa_data, 5'd12));
  c_probes_13 : cover property (qa_aniso && lane_count(qa_data, 5'd13));
  c_probes_14 : cover property (qa_aniso && lane_count(qa_data, 5'd14));
  c_probes_15 : cover property (qa_aniso && lane_count(qa_data, 5'd15));
  c_probes_16 : cover property (qa_aniso && lane_count(qa_data, 5'd16));

  // probe count rules of the parameter set named by the sampler
  c_rule_nearest : cover property (aniso && !count_rule);
  c_rule_ceiling : cover property (aniso && count_rule);

  // cube faces, in layer order
  c_face_pos_x : cover property (qa_cube && lane_face(qa_data, 3'd0));
  c_face_neg_x : cover property (qa_cube && lane_face(qa_data, 3'd1));
  c_face_pos_y : cover property (qa_cube && lane_face(qa_data, 3'd2));
  c_face_neg_y : cover property (qa_cube && lane_face(qa_data, 3'd3));
  c_face_pos_z : cover property (qa_cube && lane_face(qa_data, 3'd4));
  c_face_neg_z : cover property (qa_cube && lane_face(qa_data, 3'd5));

  // depth compare functions
  c_compare_never : cover property (qd_good && compare && compare_function == 3'd0);
  c_compare_less : cover property (qd_good && compare && compare_function == 3'd1);
  c_compare_equal : cover property (qd_good && compare && compare_function == 3'd2);
  c_compare_less_equal : cover property (qd_good && compare && compare_function == 3'd3);
  c_compare_greater : cover property (qd_good && compare && compare_function == 3'd4);
  c_compare_not_equal : cover property (qd_good && compare && compare_function == 3'd5);
  c_compare_greater_equal : cover property (qd_good && compare && compare_function == 3'd6);
  c_compare_always : cover property (qd_good && compare && compare_function == 3'd7);

  // read errors
  c_fill_error_first_beat : cover property (r_fill && m_axi_rerror && !m_axi_rlast);
  c_fill_error_last_beat : cover property (r_fill && m_axi_rerror && m_axi_rlast);
  c_desc_read_error : cover property (r_desc && m_axi_rerror);
  c_error_quad : cover property (qd_valid && qd_data[QD_ERR_BIT]);

  // full queues and pools
  c_slot_table_full : cover property (slots_full);
  c_request_refused : cover property (req_valid && !req_ready);
  c_request_queue_full : cover property (rq_full);
  c_descriptor_reads_all_open : cover property (32'(desc_reads_open) == 2 * CPT_DESC_SLOTS);
  c_quad_queue_full : cover property (qq_full);
  c_pass_queue_full : cover property (pq_full);
  c_pending_queue_full : cover property (pend_full);
  c_return_queue_full : cover property (ret_full);
  c_trackers_full : cover property (trackers_full);
  c_response_backpressure : cover property (resp_valid && !resp_ready);
  c_backpressure_every_queue_full : cover property (
      resp_valid && !resp_ready && slots_full && rq_full && qq_full && pq_full && pend_full && ret_full);

  // invalidation under traffic
  c_invalidate_texels_fills_in_flight : cover property (inv_texel && fills_open != '0);
  c_invalidate_descriptors_reads_in_flight : cover property ((inv_tex || inv_smp) && desc_reads_open != '0);

endmodule

bind cpt_top cpt_cover u_cover (
    .clk(clk),
    .rst_n(rst_sync_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .resp_valid(resp_valid),
    .resp_ready(resp_ready),
    .m_axi_arid(m_axi_arid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rerror(m_axi_rresp[1]),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .rq_credit(rq_credit),
    .qd_valid(qd_valid),
    .qd_data(qd_data),
    .qq_credit(qq_credit),
    .reg_param(reg_param),
    .qa_valid(qa_valid),
    .qa_data(qa_data),
    .pc_valid(pc_valid),
    .pq_credit(pq_credit),
    .pd_valid(pd_valid),
    .pd_credit(pd_credit),
    .tx_valid(tx_valid),
    .tx_qlast(tx_data[TX_QLAST_BIT]),
    .ret_credit(ret_credit),
    .slots_used(slots_used),
    .inv_tex(inv_tex),
    .inv_smp(inv_smp),
    .inv_texel(inv_texel)
);
