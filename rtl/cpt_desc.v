module cpt_desc (
    clk,
    rst_n,
    // request queue write
    rq_valid,
    rq_data,
    rq_credit,
    // to cpt_aniso
    qd_valid,
    qd_data,
    qq_credit,
    // descriptor reads
    dr_valid,
    dr_ready,
    dr_addr,
    dr_kind,
    dd_valid,
    dd_kind,
    dd_data,
    dd_last,
    dd_err,
    // registers
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp,
    err_tex_read,
    err_smp_read,
    err_tex_bad,
    err_smp_bad
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // request queue write
  input rq_valid;
  input [QR_W-1:0] rq_data;
  output rq_credit;
  // to cpt_aniso
  output qd_valid;
  output [QD_W-1:0] qd_data;
  input qq_credit;
  // descriptor reads
  output dr_valid;
  input dr_ready;
  output [CPT_AXI_ADDR_W-1:0] dr_addr;
  output dr_kind;
  input dd_valid;
  input dd_kind;
  input [CPT_AXI_DATA_W-1:0] dd_data;
  input dd_last;
  input dd_err;
  // registers
  input [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  input [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  input inv_tex;
  input inv_smp;
  output err_tex_read;
  output err_smp_read;
  output err_tex_bad;
  output err_smp_bad;

  localparam ENTRIES = 64;
  localparam LINE_W = 6;
  localparam ENTRY_TAG_W = CPT_TEXIDX_W - LINE_W;
  localparam TD_W = 512;
  localparam SD_W = 256;
  localparam BEAT_W = 256;
  localparam QQ_CREDIT_W = 5;
  localparam RQ_COUNT_W = $clog2(CPT_RQ_DEPTH + 3);
  localparam [QQ_CREDIT_W-1:0] QQ_CREDITS = CPT_QQ_DEPTH;
  localparam KIND_TEX = 1'b0;
  localparam KIND_SMP = 1'b1;
  localparam [1:0] TYPE_RESERVED = 2'd3;
  localparam [CPT_TD_LAYM1_W-1:0] CUBE_LAYM1 = 5;

  // request queue
  wire rq_head_valid;
  wire [QR_W-1:0] rq_head;
  // full and count are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_full;
  wire [RQ_COUNT_W-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue_l;

  cpt_fifo_ram #(
      .DEPTH(CPT_RQ_DEPTH),
      .WIDTH(QR_W)
  ) u_rq (
      .clk(clk),
      .rst_n(rst_n),
      .push(rq_valid),
      .push_data(rq_data),
      .pop(issue_l),
      .out_valid(rq_head_valid),
      .out_data(rq_head),
      .full(rq_full),
      .count(rq_count)
  );

  // cache state
  reg [ENTRIES-1:0] tex_valid_q;
  reg [ENTRY_TAG_W-1:0] tex_tag_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] smp_valid_q;
  reg [ENTRY_TAG_W-1:0] smp_tag_q[0:ENTRIES-1];

  // miss state of the head quad
  reg tex_req_q;
  reg smp_req_q;
  reg tex_wait_q;
  reg smp_wait_q;
  reg tex_force_q;
  reg smp_force_q;
  reg tex_read_err_q;
  reg smp_read_err_q;
  reg tex_inv_q;
  reg smp_inv_q;
  reg tex_beat_q;
  reg tex_beat_err_q;
  reg [CPT_TEXIDX_W-1:0] tex_fill_index_q;
  reg [CPT_SMPIDX_W-1:0] smp_fill_index_q;
  reg [CPT_AXI_ADDR_W-1:0] tex_addr_q;
  reg [CPT_AXI_ADDR_W-1:0] smp_addr_q;
  reg [BEAT_W-1:0] tex_beat0_q;
  reg [QQ_CREDIT_W-1:0] qq_credits_q;

  // lookup
  wire [CPT_TEXIDX_W-1:0] tex_index_l = rq_head[QR_TEXIDX_LSB+:CPT_TEXIDX_W];
  wire [CPT_SMPIDX_W-1:0] smp_index_l = rq_head[QR_SMPIDX_LSB+:CPT_SMPIDX_W];
  wire [LINE_W-1:0] tex_line_l = tex_index_l[LINE_W-1:0];
  wire [LINE_W-1:0] smp_line_l = smp_index_l[LINE_W-1:0];
  wire [ENTRY_TAG_W-1:0] tex_entry_tag_l = tex_index_l[CPT_TEXIDX_W-1:LINE_W];
  wire [ENTRY_TAG_W-1:0] smp_entry_tag_l = smp_index_l[CPT_SMPIDX_W-1:LINE_W];
  wire tex_hit_l = tex_valid_q[tex_line_l] && (tex_tag_q[tex_line_l] == tex_entry_tag_l);
  wire smp_hit_l = smp_valid_q[smp_line_l] && (smp_tag_q[smp_line_l] == smp_entry_tag_l);
  wire tex_ready_l = tex_hit_l || tex_force_q;
  wire smp_ready_l = smp_hit_l || smp_force_q;

  wire miss_busy = tex_wait_q || smp_wait_q;
  wire lookup_l = rq_head_valid && !miss_busy;
  wire miss_l = lookup_l && !(tex_ready_l && smp_ready_l);
  wire tex_miss_l = miss_l && !tex_ready_l;
  wire smp_miss_l = miss_l && !smp_ready_l;
  wire qq_credit_held = (qq_credits_q != {QQ_CREDIT_W{1'b0}});
  assign issue_l = lookup_l && tex_ready_l && smp_ready_l && qq_credit_held;

  // table addresses
  wire [CPT_AXI_ADDR_W-1:0] tex_addr_l = {reg_tex_base, {CPT_TABLE_BASE_LSB{1'b0}}} + {{CPT_TD_PAD_W{1'b0}}, tex_index_l, {CPT_TD_BYTES_LOG2{1'b0}}};
  wire [CPT_AXI_ADDR_W-1:0] smp_addr_l = {reg_smp_base, {CPT_TABLE_BASE_LSB{1'b0}}} + {{CPT_SD_PAD_W{1'b0}}, smp_index_l, {CPT_SD_BYTES_LOG2{1'b0}}};

  // read requests, texture first
  wire dr_fire = dr_valid && dr_ready;
  assign dr_valid = tex_req_q || smp_req_q;
  assign dr_kind  = tex_req_q ? KIND_TEX : KIND_SMP;
  assign dr_addr  = tex_req_q ? tex_addr_q : smp_addr_q;

  // read data
  wire tex_beat = dd_valid && (dd_kind == KIND_TEX);
  wire smp_beat = dd_valid && (dd_kind == KIND_SMP);
  wire tex_done = tex_beat && dd_last;
  wire smp_done = smp_beat && dd_last;
  wire tex_fail = tex_beat_err_q || dd_err;
  wire smp_fail = dd_err;
  wire tex_write = tex_done && !tex_fail;
  wire smp_write = smp_done && !smp_fail;

  // a fill that saw an invalidate is used once and not kept
  wire tex_keep = tex_write && !tex_inv_q && !inv_tex;
  wire smp_keep = smp_write && !smp_inv_q && !inv_smp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tex_req_q <= 1'b0;
      smp_req_q <= 1'b0;
      tex_wait_q <= 1'b0;
      smp_wait_q <= 1'b0;
      tex_force_q <= 1'b0;
      smp_force_q <= 1'b0;
      tex_read_err_q <= 1'b0;
      smp_read_err_q <= 1'b0;
      tex_inv_q <= 1'b0;
      smp_inv_q <= 1'b0;
      tex_beat_q <= 1'b0;
      tex_beat_err_q <= 1'b0;
      tex_fill_index_q <= {CPT_TEXIDX_W{1'b0}};
      smp_fill_index_q <= {CPT_SMPIDX_W{1'b0}};
      tex_addr_q <= {CPT_AXI_ADDR_W{1'b0}};
      smp_addr_q <= {CPT_AXI_ADDR_W{1'b0}};
    end else begin
      // texture miss
      if (tex_miss_l) begin
        tex_req_q <= 1'b1;
        tex_wait_q <= 1'b1;
        tex_inv_q <= inv_tex;
        tex_fill_index_q <= tex_index_l;
        tex_addr_q <= tex_addr_l;
      end else begin
        if (dr_fire && (dr_kind == KIND_TEX)) begin
          tex_req_q <= 1'b0;
        end
        if (tex_done) begin
          tex_wait_q <= 1'b0;
        end
        if (inv_tex) begin
          tex_inv_q <= 1'b1;
        end
      end

      if (tex_beat) begin
        tex_beat_q <= !dd_last;
        tex_beat_err_q <= !dd_last && tex_fail;
      end

      // sampler miss
      if (smp_miss_l) begin
        smp_req_q <= 1'b1;
        smp_wait_q <= 1'b1;
        smp_inv_q <= inv_smp;
        smp_fill_index_q <= smp_index_l;
        smp_addr_q <= smp_addr_l;
      end else begin
        if (dr_fire && (dr_kind == KIND_SMP)) begin
          smp_req_q <= 1'b0;
        end
        if (smp_done) begin
          smp_wait_q <= 1'b0;
        end
        if (inv_smp) begin
          smp_inv_q <= 1'b1;
        end
      end

      // fetched entries serve the head quad once
      if (issue_l) begin
        tex_force_q <= 1'b0;
        tex_read_err_q <= 1'b0;
      end else if (tex_done) begin
        tex_force_q <= 1'b1;
        tex_read_err_q <= tex_read_err_q || tex_fail;
      end

      if (issue_l) begin
        smp_force_q <= 1'b0;
        smp_read_err_q <= 1'b0;
      end else if (smp_done) begin
        smp_force_q <= 1'b1;
        smp_read_err_q <= smp_read_err_q || smp_fail;
      end
    end
  end

  always @(posedge clk) begin
    if (tex_beat && !tex_beat_q) begin
      tex_beat0_q <= dd_data;
    end
  end

  // valid and tag bits
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tex_valid_q <= {ENTRIES{1'b0}};
      smp_valid_q <= {ENTRIES{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        tex_tag_q[e] <= {ENTRY_TAG_W{1'b0}};
        smp_tag_q[e] <= {ENTRY_TAG_W{1'b0}};
      end
    end else begin
      if (inv_tex) begin
        tex_valid_q <= {ENTRIES{1'b0}};
      end else if (tex_keep) begin
        tex_valid_q[tex_fill_index_q[LINE_W-1:0]] <= 1'b1;
      end
      if (tex_keep) begin
        tex_tag_q[tex_fill_index_q[LINE_W-1:0]] <= tex_fill_index_q[CPT_TEXIDX_W-1:LINE_W];
      end

      if (inv_smp) begin
        smp_valid_q <= {ENTRIES{1'b0}};
      end else if (smp_keep) begin
        smp_valid_q[smp_fill_index_q[LINE_W-1:0]] <= 1'b1;
      end
      if (smp_keep) begin
        smp_tag_q[smp_fill_index_q[LINE_W-1:0]] <= smp_fill_index_q[CPT_SMPIDX_W-1:LINE_W];
      end
    end
  end

  // descriptor data, not read after a failed fill because that entry was never written
  wire tex_read = issue_l && !tex_read_err_q;
  wire smp_read = issue_l && !smp_read_err_q;
  wire [TD_W-1:0] tex_desc_r;
  wire [SD_W-1:0] smp_desc_r;

  cpt_ram_sp #(
      .WIDTH(TD_W)
  ) u_tex_ram (
      .clk(clk),
      .en(tex_read || tex_write),
      .wr(tex_write),
      .addr(tex_write ? tex_fill_index_q[LINE_W-1:0] : tex_line_l),
      .wr_data({dd_data, tex_beat0_q}),
      .rd_data(tex_desc_r)
  );

  cpt_ram_sp #(
      .WIDTH(SD_W)
  ) u_smp_ram (
      .clk(clk),
      .en(smp_read || smp_write),
      .wr(smp_write),
      .addr(smp_write ? smp_fill_index_q[LINE_W-1:0] : smp_line_l),
      .wr_data(dd_data),
      .rd_data(smp_desc_r)
  );

  // quad queue credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qq_credits_q <= QQ_CREDITS;
    end else begin
      qq_credits_q <= qq_credits_q - {{(QQ_CREDIT_W - 1) {1'b0}}, issue_l} +
          {{(QQ_CREDIT_W - 1) {1'b0}}, qq_credit};
    end
  end

  // read stage
  reg valid_r_q;
  reg tex_read_err_r_q;
  reg smp_read_err_r_q;
  reg [QR_W-1:0] record_r_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r_q <= 1'b0;
      tex_read_err_r_q <= 1'b0;
      smp_read_err_r_q <= 1'b0;
    end else begin
      valid_r_q <= issue_l;
      tex_read_err_r_q <= issue_l && tex_read_err_q;
      smp_read_err_r_q <= issue_l && smp_read_err_q;
    end
  end

  always @(posedge clk) begin
    if (issue_l) begin
      record_r_q <= rq_head;
    end
  end

  // texture fields
  wire [CPT_TD_WM1_W-1:0] td_wm1 = tex_desc_r[CPT_TD_WM1_LSB+:CPT_TD_WM1_W];
  wire [CPT_TD_HM1_W-1:0] td_hm1 = tex_desc_r[CPT_TD_HM1_LSB+:CPT_TD_HM1_W];
  wire [CPT_TD_FMT_W-1:0] td_fmt = tex_desc_r[CPT_TD_FMT_LSB+:CPT_TD_FMT_W];
  wire [CPT_TD_TYPE_W-1:0] td_type = tex_desc_r[CPT_TD_TYPE_LSB+:CPT_TD_TYPE_W];
  wire [CPT_TD_LEVELS_W-1:0] td_levels = tex_desc_r[CPT_TD_LEVELS_LSB+:CPT_TD_LEVELS_W];
  wire [CPT_TD_LAYM1_W-1:0] td_laym1 = tex_desc_r[CPT_TD_LAYM1_LSB+:CPT_TD_LAYM1_W];

  // levels fit when max(w, h) >= 2^(levels-1), compared as size minus one
  wire [CPT_TD_WM1_W:0] level_span = ({{CPT_TD_WM1_W{1'b0}}, 1'b1} << (td_levels - 1'b1)) - 1'b1;
  wire levels_fit = ({1'b0, td_wm1} >= level_span) || ({1'b0, td_hm1} >= level_span);

  wire tex_bad_r = !tex_desc_r[CPT_TD_VALID_BIT] || (td_fmt > CPT_FMT_LAST) ||
      (td_type == TYPE_RESERVED) || (td_levels == {CPT_TD_LEVELS_W{1'b0}}) || !levels_fit ||
      ((td_type == CPT_TYPE_CUBE) && ((td_wm1 != td_hm1) || (td_laym1 != CUBE_LAYM1)));

  // sampler codes, reserved values set the top bit of each field
  wire filter_reserved = smp_desc_r[CPT_SD_FILTER_LSB+CPT_SD_FILTER_W-1];
  wire pfilt_reserved = smp_desc_r[CPT_SD_PFILT_LSB+CPT_SD_PFILT_W-1];
  wire wrapu_reserved = smp_desc_r[CPT_SD_WRAPU_LSB+CPT_SD_WRAP_W-1];
  wire wrapv_reserved = smp_desc_r[CPT_SD_WRAPV_LSB+CPT_SD_WRAP_W-1];
  wire smp_bad_r = !smp_desc_r[CPT_SD_VALID_BIT] || filter_reserved || pfilt_reserved ||
      wrapu_reserved || wrapv_reserved;

  wire error_r = tex_read_err_r_q || smp_read_err_r_q || tex_bad_r || smp_bad_r;

  // decoded contexts
  reg [TC_W-1:0] tex_ctx_r;
  reg [SC_W-1:0] smp_ctx_r;

  always @(*) begin
    tex_ctx_r = {TC_W{1'b0}};
    tex_ctx_r[TC_BASE_LSB+:TC_BASE_W] = tex_desc_r[CPT_TD_BASE_LSB+:CPT_TD_BASE_W];
    tex_ctx_r[TC_WM1_LSB+:TC_WM1_W] = td_wm1;
    tex_ctx_r[TC_HM1_LSB+:TC_HM1_W] = td_hm1;
    tex_ctx_r[TC_FMT_LSB+:TC_FMT_W] = td_fmt;
    tex_ctx_r[TC_TYPE_LSB+:TC_TYPE_W] = td_type;
    tex_ctx_r[TC_LEVELS_LSB+:TC_LEVELS_W] = td_levels;
    tex_ctx_r[TC_LAYM1_LSB+:TC_LAYM1_W] = td_laym1;
    tex_ctx_r[TC_STRIDE_LSB+:TC_STRIDE_W] = tex_desc_r[CPT_TD_STRIDE_LSB+:CPT_TD_STRIDE_W];
    tex_ctx_r[TC_LOFF_LSB+:CPT_TD_LOFF_N*TC_LOFF_W] =
        tex_desc_r[CPT_TD_LOFF_LSB+:CPT_TD_LOFF_N*CPT_TD_LOFF_W];

    smp_ctx_r = {SC_W{1'b0}};
    smp_ctx_r[SC_FILTER_LSB+:SC_FILTER_W] = smp_desc_r[CPT_SD_FILTER_LSB+:SC_FILTER_W];
    smp_ctx_r[SC_PFILT_BIT] = smp_desc_r[CPT_SD_PFILT_LSB];
    smp_ctx_r[SC_MAXP_LSB+:SC_MAXP_W] = smp_desc_r[CPT_SD_MAXP_LSB+:CPT_SD_MAXP_W];
    smp_ctx_r[SC_PSET_LSB+:SC_PSET_W] = smp_desc_r[CPT_SD_PSET_LSB+:CPT_SD_PSET_W];
    smp_ctx_r[SC_WRAPU_LSB+:SC_WRAP_W] = smp_desc_r[CPT_SD_WRAPU_LSB+:SC_WRAP_W];
    smp_ctx_r[SC_WRAPV_LSB+:SC_WRAP_W] = smp_desc_r[CPT_SD_WRAPV_LSB+:SC_WRAP_W];
    smp_ctx_r[SC_CMPEN_BIT] = smp_desc_r[CPT_SD_CMPEN_BIT];
    smp_ctx_r[SC_CMPF_LSB+:SC_CMPF_W] = smp_desc_r[CPT_SD_CMPF_LSB+:CPT_SD_CMPF_W];
    smp_ctx_r[SC_BIAS_LSB+:SC_BIAS_W] = smp_desc_r[CPT_SD_BIAS_LSB+:CPT_SD_BIAS_W];
    smp_ctx_r[SC_MINLOD_LSB+:SC_CLAMP_W] = smp_desc_r[CPT_SD_MINLOD_LSB+:CPT_SD_CLAMP_W];
    smp_ctx_r[SC_MAXLOD_LSB+:SC_CLAMP_W] = smp_desc_r[CPT_SD_MAXLOD_LSB+:CPT_SD_CLAMP_W];
    smp_ctx_r[SC_BORDER_LSB+:SC_BORDER_W] = smp_desc_r[CPT_SD_BORDER_LSB+:CPT_SD_BORDER_W];
  end

  // error quads carry zero contexts
  assign qd_valid = valid_r_q;
  assign qd_data = {
    smp_ctx_r & {SC_W{!error_r}}, tex_ctx_r & {TC_W{!error_r}}, error_r, record_r_q
  };

  // credit and error pulses
  reg rq_credit_q;
  reg err_tex_read_q;
  reg err_smp_read_q;
  reg err_tex_bad_q;
  reg err_smp_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_credit_q <= 1'b0;
      err_tex_read_q <= 1'b0;
      err_smp_read_q <= 1'b0;
      err_tex_bad_q <= 1'b0;
      err_smp_bad_q <= 1'b0;
    end else begin
      rq_credit_q <= issue_l;
      err_tex_read_q <= tex_done && tex_fail;
      err_smp_read_q <= smp_done && smp_fail;
      err_tex_bad_q <= valid_r_q && !tex_read_err_r_q && tex_bad_r;
      err_smp_bad_q <= valid_r_q && !smp_read_err_r_q && smp_bad_r;
    end
  end

  assign rq_credit = rq_credit_q;
  assign err_tex_read = err_tex_read_q;
  assign err_smp_read = err_smp_read_q;
  assign err_tex_bad = err_tex_bad_q;
  assign err_smp_bad = err_smp_bad_q;

endmodule
