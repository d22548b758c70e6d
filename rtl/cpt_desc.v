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
    dr_slot,
    dd_valid,
    dd_kind,
    dd_slot,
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
  output [CPT_DESC_SLOT_W-1:0] dr_slot;
  input dd_valid;
  input dd_kind;
  input [CPT_DESC_SLOT_W-1:0] dd_slot;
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

  localparam TD_W = 512;
  localparam SD_W = 256;
  localparam QQ_CREDIT_W = 5;
  localparam RQ_COUNT_W = $clog2(CPT_RQ_DEPTH + 3);
  localparam RQ_SLICES = 3;
  localparam POS_W = $clog2(CPT_RQ_DEPTH) + 1;
  localparam BUF_W = POS_W - 1;
  localparam ENTRY_W = CPT_DESC_ENTRY_W;
  localparam SLOT_W = CPT_DESC_SLOT_W;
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

  // three slices, so that the pop of the look-ahead drives the macros of one slice each
  cpt_fifo_sliced #(
      .DEPTH (CPT_RQ_DEPTH),
      .WIDTH (QR_W),
      .SLICES(RQ_SLICES)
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

  // queue positions: written, committed by the look-ahead, and at the head
  reg [POS_W-1:0] wr_pos_q;
  reg [POS_W-1:0] commit_pos_q;
  reg [POS_W-1:0] head_pos_q;
  reg b_valid_q;

  // indices and look-ahead results by queue position
  reg [CPT_TEXIDX_W-1:0] tex_index_q[0:CPT_RQ_DEPTH-1];
  reg [CPT_SMPIDX_W-1:0] smp_index_q[0:CPT_RQ_DEPTH-1];
  reg [CPT_RQ_DEPTH-1:0] tex_hit_q;
  reg [CPT_RQ_DEPTH-1:0] smp_hit_q;
  reg [ENTRY_W-1:0] tex_entry_q[0:CPT_RQ_DEPTH-1];
  reg [ENTRY_W-1:0] smp_entry_q[0:CPT_RQ_DEPTH-1];
  reg [SLOT_W-1:0] tex_slot_q[0:CPT_RQ_DEPTH-1];
  reg [SLOT_W-1:0] smp_slot_q[0:CPT_RQ_DEPTH-1];

  // stage a, from the queue or straight from the push
  wire [POS_W-1:0] a_pos = commit_pos_q + {{(POS_W - 1) {1'b0}}, b_valid_q};
  wire a_queued = (a_pos != wr_pos_q);
  wire a_valid = a_queued || rq_valid;
  wire [CPT_TEXIDX_W-1:0] a_tex_index = a_queued ? tex_index_q[a_pos[BUF_W-1:0]] :
      rq_data[QR_TEXIDX_LSB+:CPT_TEXIDX_W];
  wire [CPT_SMPIDX_W-1:0] a_smp_index = a_queued ? smp_index_q[a_pos[BUF_W-1:0]] :
      rq_data[QR_SMPIDX_LSB+:CPT_SMPIDX_W];

  // stage b
  wire tex_b_hit;
  wire smp_b_hit;
  wire tex_b_can;
  wire smp_b_can;
  wire [ENTRY_W-1:0] tex_b_entry;
  wire [ENTRY_W-1:0] smp_b_entry;
  wire [SLOT_W-1:0] tex_b_slot;
  wire [SLOT_W-1:0] smp_b_slot;
  wire b_commit = b_valid_q && tex_b_can && smp_b_can;
  wire b_load = a_valid && (!b_valid_q || b_commit);

  // head record, from the results or from stage b when the head quad is there
  wire head_in_b = (head_pos_q == commit_pos_q);
  wire [BUF_W-1:0] head_index = head_pos_q[BUF_W-1:0];
  wire head_known = !head_in_b || (b_valid_q && tex_b_hit && smp_b_hit);
  wire h_tex_hit = head_in_b || tex_hit_q[head_index];
  wire h_smp_hit = head_in_b || smp_hit_q[head_index];
  wire [ENTRY_W-1:0] h_tex_entry = head_in_b ? tex_b_entry : tex_entry_q[head_index];
  wire [ENTRY_W-1:0] h_smp_entry = head_in_b ? smp_b_entry : smp_entry_q[head_index];
  wire [SLOT_W-1:0] h_tex_slot = tex_slot_q[head_index];
  wire [SLOT_W-1:0] h_smp_slot = smp_slot_q[head_index];
  wire h_tex_ready;
  wire h_smp_ready;

  reg [QQ_CREDIT_W-1:0] qq_credits_q;
  wire qq_credit_held = (qq_credits_q != {QQ_CREDIT_W{1'b0}});
  assign issue_l = rq_head_valid && head_known && h_tex_ready && h_smp_ready && qq_credit_held;

  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pos_q <= {POS_W{1'b0}};
      commit_pos_q <= {POS_W{1'b0}};
      head_pos_q <= {POS_W{1'b0}};
      b_valid_q <= 1'b0;
      tex_hit_q <= {CPT_RQ_DEPTH{1'b0}};
      smp_hit_q <= {CPT_RQ_DEPTH{1'b0}};
      for (q = 0; q < CPT_RQ_DEPTH; q = q + 1) begin
        tex_index_q[q] <= {CPT_TEXIDX_W{1'b0}};
        smp_index_q[q] <= {CPT_SMPIDX_W{1'b0}};
        tex_entry_q[q] <= {ENTRY_W{1'b0}};
        smp_entry_q[q] <= {ENTRY_W{1'b0}};
        tex_slot_q[q]  <= {SLOT_W{1'b0}};
        smp_slot_q[q]  <= {SLOT_W{1'b0}};
      end
    end else begin
      if (rq_valid) begin
        tex_index_q[wr_pos_q[BUF_W-1:0]] <= rq_data[QR_TEXIDX_LSB+:CPT_TEXIDX_W];
        smp_index_q[wr_pos_q[BUF_W-1:0]] <= rq_data[QR_SMPIDX_LSB+:CPT_SMPIDX_W];
        wr_pos_q <= wr_pos_q + 1'b1;
      end

      if (b_commit) begin
        tex_hit_q[commit_pos_q[BUF_W-1:0]] <= tex_b_hit;
        smp_hit_q[commit_pos_q[BUF_W-1:0]] <= smp_b_hit;
        tex_entry_q[commit_pos_q[BUF_W-1:0]] <= tex_b_entry;
        smp_entry_q[commit_pos_q[BUF_W-1:0]] <= smp_b_entry;
        tex_slot_q[commit_pos_q[BUF_W-1:0]] <= tex_b_slot;
        smp_slot_q[commit_pos_q[BUF_W-1:0]] <= smp_b_slot;
        commit_pos_q <= commit_pos_q + 1'b1;
      end
      if (b_load) begin
        b_valid_q <= 1'b1;
      end else if (b_commit) begin
        b_valid_q <= 1'b0;
      end

      if (issue_l) begin
        head_pos_q <= head_pos_q + 1'b1;
      end
    end
  end

  // read requests, texture first, from one output register
  wire tex_rd_valid;
  wire smp_rd_valid;
  wire [SLOT_W-1:0] tex_rd_slot;
  wire [SLOT_W-1:0] smp_rd_slot;
  wire [CPT_TEXIDX_W-1:0] tex_rd_index;
  wire [CPT_SMPIDX_W-1:0] smp_rd_index;

  reg dr_valid_q;
  reg dr_kind_q;
  reg [SLOT_W-1:0] dr_slot_q;
  reg [CPT_AXI_ADDR_W-1:0] dr_addr_q;

  wire dr_load = !dr_valid_q || dr_ready;
  wire tex_rd_take = dr_load && tex_rd_valid;
  wire smp_rd_take = dr_load && smp_rd_valid && !tex_rd_valid;

  // table addresses
  wire [CPT_AXI_ADDR_W-1:0] tex_addr = {reg_tex_base, {CPT_TABLE_BASE_LSB{1'b0}}} +
      {{CPT_TD_PAD_W{1'b0}}, tex_rd_index, {CPT_TD_BYTES_LOG2{1'b0}}};
  wire [CPT_AXI_ADDR_W-1:0] smp_addr = {reg_smp_base, {CPT_TABLE_BASE_LSB{1'b0}}} +
      {{CPT_SD_PAD_W{1'b0}}, smp_rd_index, {CPT_SD_BYTES_LOG2{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_valid_q <= 1'b0;
      dr_kind_q  <= KIND_TEX;
      dr_slot_q  <= {SLOT_W{1'b0}};
      dr_addr_q  <= {CPT_AXI_ADDR_W{1'b0}};
    end else if (dr_load) begin
      dr_valid_q <= tex_rd_valid || smp_rd_valid;
      dr_kind_q  <= tex_rd_valid ? KIND_TEX : KIND_SMP;
      dr_slot_q  <= tex_rd_valid ? tex_rd_slot : smp_rd_slot;
      dr_addr_q  <= tex_rd_valid ? tex_addr : smp_addr;
    end
  end

  assign dr_valid = dr_valid_q;
  assign dr_kind  = dr_kind_q;
  assign dr_slot  = dr_slot_q;
  assign dr_addr  = dr_addr_q;

  // descriptor caches
  wire tex_beat = dd_valid && (dd_kind == KIND_TEX);
  wire smp_beat = dd_valid && (dd_kind == KIND_SMP);
  wire [TD_W-1:0] tex_desc_r;
  wire [SD_W-1:0] smp_desc_r;
  wire tex_read_err_r_q;
  wire smp_read_err_r_q;
  wire tex_err_read;
  wire smp_err_read;

  cpt_desc_cache #(
      .DESC_W(TD_W),
      .BEATS (2)
  ) u_tex (
      .clk(clk),
      .rst_n(rst_n),
      .a_index(a_tex_index),
      .b_load(b_load),
      .b_commit(b_commit),
      .b_hit(tex_b_hit),
      .b_can(tex_b_can),
      .b_entry(tex_b_entry),
      .b_slot(tex_b_slot),
      .inv(inv_tex),
      .h_issue(issue_l),
      .h_hit(h_tex_hit),
      .h_entry(h_tex_entry),
      .h_slot(h_tex_slot),
      .h_ready(h_tex_ready),
      .desc(tex_desc_r),
      .read_err(tex_read_err_r_q),
      .rd_valid(tex_rd_valid),
      .rd_slot(tex_rd_slot),
      .rd_index(tex_rd_index),
      .rd_take(tex_rd_take),
      .beat_valid(tex_beat),
      .beat_slot(dd_slot),
      .beat_data(dd_data),
      .beat_last(dd_last),
      .beat_err(dd_err),
      .err_read(tex_err_read)
  );

  cpt_desc_cache #(
      .DESC_W(SD_W),
      .BEATS (1)
  ) u_smp (
      .clk(clk),
      .rst_n(rst_n),
      .a_index(a_smp_index),
      .b_load(b_load),
      .b_commit(b_commit),
      .b_hit(smp_b_hit),
      .b_can(smp_b_can),
      .b_entry(smp_b_entry),
      .b_slot(smp_b_slot),
      .inv(inv_smp),
      .h_issue(issue_l),
      .h_hit(h_smp_hit),
      .h_entry(h_smp_entry),
      .h_slot(h_smp_slot),
      .h_ready(h_smp_ready),
      .desc(smp_desc_r),
      .read_err(smp_read_err_r_q),
      .rd_valid(smp_rd_valid),
      .rd_slot(smp_rd_slot),
      .rd_index(smp_rd_index),
      .rd_take(smp_rd_take),
      .beat_valid(smp_beat),
      .beat_slot(dd_slot),
      .beat_data(dd_data),
      .beat_last(dd_last),
      .beat_err(dd_err),
      .err_read(smp_err_read)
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
  reg [QR_W-1:0] record_r_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r_q <= 1'b0;
    end else begin
      valid_r_q <= issue_l;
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
      err_tex_read_q <= tex_err_read;
      err_smp_read_q <= smp_err_read;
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
