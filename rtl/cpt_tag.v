module cpt_tag (
    clk,
    rst_n,
    // passes from cpt_addr
    ps_valid,
    ps_data,
    ps_ready,
    // pending queue write
    pd_valid,
    pd_data,
    pd_credit,
    // line state seen by the pending queue head, index (tbank * 16 + set) * 4 + way
    line_pend,
    line_err,
    // reference release, per lane and tag bank at lane * 8 + tbank
    rel_valid,
    rel_setway,
    // fill requests
    fr_valid,
    fr_ready,
    fr_id,
    fr_line,
    // fill beats
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
    // data bank write
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    fw_data,
    // control
    inv_texel,
    err_fill
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENTRIES = CPT_PASS_LINES;
  localparam LANE_W = 2;
  localparam ROW_W = CPT_TBANK_W + CPT_SETWAY_W;
  localparam LINES_PER_TB = CPT_SETS * CPT_WAYS;
  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  localparam RANK_W = CPT_TBANK_W + 1;
  localparam CREDIT_W = 8;
  localparam [CREDIT_W-1:0] CREDITS = CPT_PEND_DEPTH;

  input clk;
  input rst_n;
  // passes from cpt_addr
  input ps_valid;
  input [PS_W-1:0] ps_data;
  output ps_ready;
  // pending queue write
  output pd_valid;
  output [PD_W-1:0] pd_data;
  input pd_credit;
  // line state seen by the pending queue head, index (tbank * 16 + set) * 4 + way
  output [CPT_LINES-1:0] line_pend;
  output [CPT_LINES-1:0] line_err;
  // reference release, per lane and tag bank at lane * 8 + tbank
  input [CPT_PASS_LINES-1:0] rel_valid;
  input [CPT_PASS_LINES*CPT_SETWAY_W-1:0] rel_setway;
  // fill requests
  output fr_valid;
  input fr_ready;
  output [CPT_TRK_W-1:0] fr_id;
  output [CPT_LINE_ADDR_W-1:0] fr_line;
  // fill beats
  input fb_valid;
  input [CPT_AXI_ID_W-1:0] fb_id;
  input [CPT_AXI_DATA_W-1:0] fb_data;
  input fb_err;
  input fb_last;
  // data bank write
  output fw_valid;
  output [CPT_TBANK_W-1:0] fw_tbank;
  output [CPT_SETWAY_W-1:0] fw_setway;
  output fw_beat;
  output [CPT_ECLASS_W-1:0] fw_eclass;
  output [CPT_AXI_DATA_W-1:0] fw_data;
  // control
  input inv_texel;
  output err_fill;

  // arrival: owner lanes and one-hot sets, computed before the input buffer
  reg [ENTRIES-1:0] tag_line_valid_s0;
  reg [ENTRIES*CPT_LINE_ADDR_W-1:0] tag_addr_s0;
  reg [ENTRIES*CPT_SET_W-1:0] tag_set_s0;
  reg [ENTRIES-1:0] tag_own_s0;
  reg [ENTRIES*LANE_W-1:0] tag_olane_s0;
  reg [ENTRIES*CPT_SETS-1:0] tag_set_oh_s0;
  always @* begin : arrival
    integer e;
    integer c;
    integer t;
    integer l;
    integer m;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      tag_line_valid_s0[e] = ps_data[PS_LINE_LSB+e*LE_W+LE_VALID_BIT] & ~ps_data[PS_ERR_BIT];
      tag_addr_s0[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] =
          ps_data[PS_LINE_LSB+e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
      tag_set_s0[e*CPT_SET_W+:CPT_SET_W] = ps_data[PS_LINE_LSB+e*LE_W+LE_SET_LSB+:CPT_SET_W];
      for (c = 0; c < CPT_SETS; c = c + 1) begin
        tag_set_oh_s0[e*CPT_SETS+c] = tag_set_s0[e*CPT_SET_W+:CPT_SET_W] == c[CPT_SET_W-1:0];
      end
    end
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      for (l = 0; l < CPT_LANES; l = l + 1) begin
        e = l * CPT_TBANKS + t;
        tag_olane_s0[e*LANE_W+:LANE_W] = l[LANE_W-1:0];
        for (m = CPT_LANES - 1; m >= 0; m = m - 1) begin
          if (m < l && tag_line_valid_s0[m*CPT_TBANKS+t] &&
              tag_addr_s0[(m*CPT_TBANKS+t)*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] ==
              tag_addr_s0[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] &&
              tag_set_s0[(m*CPT_TBANKS+t)*CPT_SET_W+:CPT_SET_W] == tag_set_s0[e*CPT_SET_W+:CPT_SET_W]) begin
            tag_olane_s0[e*LANE_W+:LANE_W] = m[LANE_W-1:0];
          end
        end
        tag_own_s0[e] = tag_line_valid_s0[e] & (tag_olane_s0[e*LANE_W+:LANE_W] == l[LANE_W-1:0]);
      end
    end
  end

  // two-entry input buffer as two registers, so it stays in flops; the second
  // entry fills only while the head waits
  reg [PS_W-1:0] tag_buf0_pass_q;
  reg [ENTRIES-1:0] tag_buf0_own_q;
  reg [ENTRIES*LANE_W-1:0] tag_buf0_olane_q;
  reg [ENTRIES*CPT_SETS-1:0] tag_buf0_set_oh_q;
  reg [PS_W-1:0] tag_buf1_pass_q;
  reg [ENTRIES-1:0] tag_buf1_own_q;
  reg [ENTRIES*LANE_W-1:0] tag_buf1_olane_q;
  reg [ENTRIES*CPT_SETS-1:0] tag_buf1_set_oh_q;
  reg tag_buf_wr_q;
  reg tag_buf_rd_q;
  reg [1:0] tag_buf_count_q;
  reg tag_ps_ready_q;

  wire tag_accept_s0 = ps_valid & tag_ps_ready_q;

  always @(posedge clk) begin
    if (tag_accept_s0 & ~tag_buf_wr_q) begin
      tag_buf0_pass_q <= ps_data;
      tag_buf0_own_q <= tag_own_s0;
      tag_buf0_olane_q <= tag_olane_s0;
      tag_buf0_set_oh_q <= tag_set_oh_s0;
    end
    if (tag_accept_s0 & tag_buf_wr_q) begin
      tag_buf1_pass_q <= ps_data;
      tag_buf1_own_q <= tag_own_s0;
      tag_buf1_olane_q <= tag_olane_s0;
      tag_buf1_set_oh_q <= tag_set_oh_s0;
    end
  end

  // head pass
  // the read pointer is kept once per line entry as well, so that the lookup fields
  // of an entry are selected by a flop of their own and not by one net that fans out
  // to the whole pass
  reg [ENTRIES-1:0] tag_buf_rd_entry_q;
  wire [PS_W-1:0] tag_pass_s1 = tag_buf_rd_q ? tag_buf1_pass_q : tag_buf0_pass_q;
  wire tag_head_s1 = tag_buf_count_q != 2'd0;
  wire tag_err_s1 = tag_pass_s1[PS_ERR_BIT];
  wire [CPT_ECLASS_W-1:0] tag_eclass_s1 = tag_pass_s1[PS_ECLASS_LSB+:CPT_ECLASS_W];

  reg [ENTRIES-1:0] tag_own_raw_s1;
  reg [ENTRIES*LANE_W-1:0] tag_olane_s1;
  reg [ENTRIES*CPT_SETS-1:0] tag_set_oh_s1;
  reg [ENTRIES-1:0] tag_line_valid_s1;
  reg [ENTRIES*CPT_LINE_ADDR_W-1:0] tag_addr_s1;
  reg [ENTRIES*CPT_SET_W-1:0] tag_set_s1;
  always @* begin : head_fields
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (tag_buf_rd_entry_q[e]) begin
        tag_own_raw_s1[e] = tag_buf1_own_q[e];
        tag_olane_s1[e*LANE_W+:LANE_W] = tag_buf1_olane_q[e*LANE_W+:LANE_W];
        tag_set_oh_s1[e*CPT_SETS+:CPT_SETS] = tag_buf1_set_oh_q[e*CPT_SETS+:CPT_SETS];
        tag_line_valid_s1[e] = tag_buf1_pass_q[PS_LINE_LSB+e*LE_W+LE_VALID_BIT] & ~tag_buf1_pass_q[PS_ERR_BIT];
        tag_addr_s1[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] =
            tag_buf1_pass_q[PS_LINE_LSB+e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
        tag_set_s1[e*CPT_SET_W+:CPT_SET_W] = tag_buf1_pass_q[PS_LINE_LSB+e*LE_W+LE_SET_LSB+:CPT_SET_W];
      end else begin
        tag_own_raw_s1[e] = tag_buf0_own_q[e];
        tag_olane_s1[e*LANE_W+:LANE_W] = tag_buf0_olane_q[e*LANE_W+:LANE_W];
        tag_set_oh_s1[e*CPT_SETS+:CPT_SETS] = tag_buf0_set_oh_q[e*CPT_SETS+:CPT_SETS];
        tag_line_valid_s1[e] = tag_buf0_pass_q[PS_LINE_LSB+e*LE_W+LE_VALID_BIT] & ~tag_buf0_pass_q[PS_ERR_BIT];
        tag_addr_s1[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] =
            tag_buf0_pass_q[PS_LINE_LSB+e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
        tag_set_s1[e*CPT_SET_W+:CPT_SET_W] = tag_buf0_pass_q[PS_LINE_LSB+e*LE_W+LE_SET_LSB+:CPT_SET_W];
      end
    end
  end

  wire [ENTRIES-1:0] tag_own_s1 = tag_own_raw_s1 & {ENTRIES{tag_head_s1}};

  // lines held by the head pass from earlier cycles
  reg [ENTRIES-1:0] tag_held_q;
  reg [ENTRIES*CPT_WAY_W-1:0] tag_held_way_q;

  wire [ENTRIES-1:0] tag_lookup_s1 = tag_own_s1 & ~tag_held_q;

  // tag banks
  wire [ENTRIES-1:0] tag_hit_s1;
  wire [ENTRIES*CPT_WAY_W-1:0] tag_hit_way_s1;
  wire [ENTRIES-1:0] tag_vic_ok_s1;
  wire [ENTRIES*CPT_WAY_W-1:0] tag_vic_way_s1;
  reg [ENTRIES-1:0] tag_grant_s1;
  reg [CPT_TBANKS-1:0] tag_bank_al_s1;
  reg [CPT_TBANKS*LANE_W-1:0] tag_cand_lane_s1;
  wire tag_cmp_valid;
  wire [ROW_W-1:0] tag_cmp_row;
  wire tag_cmp_err;

  genvar gt;
  genvar gl;
  generate
    for (gt = 0; gt < CPT_TBANKS; gt = gt + 1) begin : gen_bank
      wire [CPT_LANES-1:0] tb_lk_valid;
      wire [CPT_LANES*CPT_LINE_ADDR_W-1:0] tb_lk_addr;
      wire [CPT_LANES*CPT_SET_W-1:0] tb_lk_set;
      wire [CPT_LANES*CPT_SETS-1:0] tb_lk_set_oh;
      wire [CPT_LANES-1:0] tb_hit;
      wire [CPT_LANES*CPT_WAY_W-1:0] tb_hit_way;
      wire [CPT_LANES-1:0] tb_vic_ok;
      wire [CPT_LANES*CPT_WAY_W-1:0] tb_vic_way;
      wire [CPT_LANES-1:0] tb_rel_valid;
      wire [CPT_LANES*CPT_SETWAY_W-1:0] tb_rel_setway;

      for (gl = 0; gl < CPT_LANES; gl = gl + 1) begin : gen_lane
        localparam integer E = gl * CPT_TBANKS + gt;
        assign tb_lk_valid[gl] = tag_lookup_s1[E];
        assign tb_lk_addr[gl*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] =
            tag_addr_s1[E*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W];
        assign tb_lk_set[gl*CPT_SET_W+:CPT_SET_W] = tag_set_s1[E*CPT_SET_W+:CPT_SET_W];
        assign tb_lk_set_oh[gl*CPT_SETS+:CPT_SETS] = tag_set_oh_s1[E*CPT_SETS+:CPT_SETS];
        assign tag_hit_s1[E] = tb_hit[gl];
        assign tag_hit_way_s1[E*CPT_WAY_W+:CPT_WAY_W] = tb_hit_way[gl*CPT_WAY_W+:CPT_WAY_W];
        assign tag_vic_ok_s1[E] = tb_vic_ok[gl];
        assign tag_vic_way_s1[E*CPT_WAY_W+:CPT_WAY_W] = tb_vic_way[gl*CPT_WAY_W+:CPT_WAY_W];
        assign tb_rel_valid[gl] = rel_valid[E];
        assign tb_rel_setway[gl*CPT_SETWAY_W+:CPT_SETWAY_W] =
            rel_setway[E*CPT_SETWAY_W+:CPT_SETWAY_W];
      end

      cpt_tag_bank u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .lk_valid(tb_lk_valid),
          .lk_addr(tb_lk_addr),
          .lk_set(tb_lk_set),
          .lk_set_oh(tb_lk_set_oh),
          .lk_eclass(tag_eclass_s1),
          .lk_hit(tb_hit),
          .lk_hit_way(tb_hit_way),
          .lk_vic_ok(tb_vic_ok),
          .lk_vic_way(tb_vic_way),
          .al_valid(tag_bank_al_s1[gt]),
          .al_lane(tag_cand_lane_s1[gt*LANE_W+:LANE_W]),
          .inv_texel(inv_texel),
          .cmp_valid(tag_cmp_valid & (tag_cmp_row[ROW_W-1:CPT_SETWAY_W] == gt)),
          .cmp_setway(tag_cmp_row[CPT_SETWAY_W-1:0]),
          .cmp_err(tag_cmp_err),
          .rel_valid(tb_rel_valid),
          .rel_setway(tb_rel_setway),
          .line_pend(line_pend[gt*LINES_PER_TB+:LINES_PER_TB]),
          .line_err(line_err[gt*LINES_PER_TB+:LINES_PER_TB])
      );
    end
  endgenerate

  // allocation: each tag bank offers its lowest-lane miss that has a victim, and
  // the first four offering tag banks in tag bank order take the four lowest free
  // trackers, the k-th offer the k-th tracker
  wire [SLOTS-1:0] tag_trk_free;
  wire [ENTRIES-1:0] tag_need_s1 = tag_lookup_s1 & ~tag_hit_s1 & tag_vic_ok_s1;
  reg [CPT_TBANKS-1:0] tag_cand_s1;
  reg [CPT_TBANKS*RANK_W-1:0] tag_rank_s1;
  always @* begin : bank_offer
    integer t;
    integer l;
    integer offers;
    offers = 0;
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      tag_cand_s1[t] = 1'b0;
      tag_cand_lane_s1[t*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      for (l = CPT_LANES - 1; l >= 0; l = l - 1) begin
        if (tag_need_s1[l*CPT_TBANKS+t]) begin
          tag_cand_s1[t] = 1'b1;
          tag_cand_lane_s1[t*LANE_W+:LANE_W] = l[LANE_W-1:0];
        end
      end
      tag_rank_s1[t*RANK_W+:RANK_W] = offers[RANK_W-1:0];
      offers = offers + {31'd0, tag_cand_s1[t]};
    end
  end

  reg [SLOTS-1:0] tag_al_valid_s1;
  reg [SLOTS*ROW_W-1:0] tag_al_row_s1;
  reg [SLOTS*CPT_LINE_ADDR_W-1:0] tag_al_line_s1;
  always @* begin : slot_grant
    integer t;
    integer k;
    integer e;
    tag_grant_s1 = {ENTRIES{1'b0}};
    tag_al_valid_s1 = {SLOTS{1'b0}};
    tag_al_row_s1 = {SLOTS * ROW_W{1'b0}};
    tag_al_line_s1 = {SLOTS * CPT_LINE_ADDR_W{1'b0}};
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      tag_bank_al_s1[t] = 1'b0;
      e = tag_cand_lane_s1[t*LANE_W+:LANE_W] * CPT_TBANKS + t;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (tag_cand_s1[t] && tag_trk_free[k] && tag_rank_s1[t*RANK_W+:RANK_W] == k[RANK_W-1:0]) begin
          tag_bank_al_s1[t] = 1'b1;
          tag_grant_s1[e] = 1'b1;
          tag_al_valid_s1[k] = 1'b1;
          tag_al_row_s1[k*ROW_W+:ROW_W] = {
            t[CPT_TBANK_W-1:0],
            tag_set_s1[e*CPT_SET_W+:CPT_SET_W],
            tag_vic_way_s1[e*CPT_WAY_W+:CPT_WAY_W]
          };
          tag_al_line_s1[k*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] = tag_addr_s1[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W];
        end
      end
    end
  end

  // pass completion
  reg [CREDIT_W-1:0] tag_credit_q;
  wire [ENTRIES-1:0] tag_taken_s1 = tag_own_s1 & (tag_hit_s1 | tag_grant_s1);
  wire tag_all_held_s1 = &(~tag_own_s1 | tag_held_q | tag_taken_s1);
  wire tag_done_s1 = tag_head_s1 & tag_all_held_s1 & (tag_credit_q != {CREDIT_W{1'b0}});

  reg [ENTRIES*CPT_WAY_W-1:0] tag_way_s1;
  always @* begin : resolve
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (tag_held_q[e]) begin
        tag_way_s1[e*CPT_WAY_W+:CPT_WAY_W] = tag_held_way_q[e*CPT_WAY_W+:CPT_WAY_W];
      end else if (tag_hit_s1[e]) begin
        tag_way_s1[e*CPT_WAY_W+:CPT_WAY_W] = tag_hit_way_s1[e*CPT_WAY_W+:CPT_WAY_W];
      end else begin
        tag_way_s1[e*CPT_WAY_W+:CPT_WAY_W] = tag_vic_way_s1[e*CPT_WAY_W+:CPT_WAY_W];
      end
    end
  end

  // pending queue record
  reg [PD_W-1:0] tag_pd_s1;
  always @* begin : record
    integer e;
    integer c;
    integer t;
    tag_pd_s1 = {PD_W{1'b0}};
    tag_pd_s1[PD_SLOT_LSB+:CPT_SLOT_W] = tag_pass_s1[PS_SLOT_LSB+:CPT_SLOT_W];
    tag_pd_s1[PD_ERR_BIT] = tag_err_s1;
    tag_pd_s1[PD_QFIRST_BIT] = tag_pass_s1[PS_QFIRST_BIT];
    tag_pd_s1[PD_QLAST_BIT] = tag_pass_s1[PS_QLAST_BIT];
    for (e = 0; e < ENTRIES; e = e + 1) begin
      t = e % CPT_TBANKS;
      c = tag_olane_s1[e*LANE_W+:LANE_W] * CPT_TBANKS + t;
      tag_pd_s1[PD_LINE_LSB+e*PL_W+PL_VALID_BIT] = tag_line_valid_s1[e];
      tag_pd_s1[PD_LINE_LSB+e*PL_W+PL_SET_LSB+:CPT_SET_W] = tag_set_s1[e*CPT_SET_W+:CPT_SET_W];
      tag_pd_s1[PD_LINE_LSB+e*PL_W+PL_WAY_LSB+:CPT_WAY_W] = tag_way_s1[c*CPT_WAY_W+:CPT_WAY_W];
    end
    tag_pd_s1[PD_REL_LSB+:ENTRIES] = tag_own_s1;
    tag_pd_s1[PD_TEX_LSB+:CPT_LANES*CPT_TEXELS*TE_W] = tag_pass_s1[PS_TEX_LSB+:CPT_LANES*CPT_TEXELS*TE_W];
    tag_pd_s1[PD_SB_LSB+:SB_W] = tag_pass_s1[PS_SB_LSB+:SB_W];
  end

  reg tag_pd_valid_q;
  reg [PD_W-1:0] tag_pd_data_q;

  // a held entry resolves to its held way, so the way register needs no enable
  always @(posedge clk) begin
    tag_pd_data_q  <= tag_pd_s1;
    tag_held_way_q <= tag_way_s1;
  end

  // control state
  wire [1:0] tag_buf_count_d = tag_buf_count_q + {1'b0, tag_accept_s0} - {1'b0, tag_done_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_buf_wr_q <= 1'b0;
      tag_buf_rd_q <= 1'b0;
      tag_buf_rd_entry_q <= {ENTRIES{1'b0}};
      tag_buf_count_q <= 2'd0;
      tag_ps_ready_q <= 1'b0;
      tag_held_q <= {ENTRIES{1'b0}};
      tag_credit_q <= CREDITS;
      tag_pd_valid_q <= 1'b0;
    end else begin
      tag_buf_wr_q <= tag_buf_wr_q ^ tag_accept_s0;
      tag_buf_rd_q <= tag_buf_rd_q ^ tag_done_s1;
      tag_buf_rd_entry_q <= tag_buf_rd_entry_q ^ {ENTRIES{tag_done_s1}};
      tag_buf_count_q <= tag_buf_count_d;
      tag_ps_ready_q <= tag_buf_count_d != 2'd2;
      tag_held_q <= tag_done_s1 ? {ENTRIES{1'b0}} : tag_held_q | tag_taken_s1;
      tag_credit_q <= tag_credit_q - {{CREDIT_W - 1{1'b0}}, tag_done_s1} + {{CREDIT_W - 1{1'b0}}, pd_credit};
      tag_pd_valid_q <= tag_done_s1;
    end
  end

  assign ps_ready = tag_ps_ready_q;
  assign pd_valid = tag_pd_valid_q;
  assign pd_data  = tag_pd_data_q;

  // trackers, fill requests and beats
  cpt_tag_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .al_valid(tag_al_valid_s1),
      .al_row(tag_al_row_s1),
      .al_line(tag_al_line_s1),
      .al_eclass(tag_eclass_s1),
      .trk_free(tag_trk_free),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_id(fr_id),
      .fr_line(fr_line),
      .fb_valid(fb_valid),
      .fb_id(fb_id),
      .fb_data(fb_data),
      .fb_err(fb_err),
      .fb_last(fb_last),
      .fw_valid(fw_valid),
      .fw_tbank(fw_tbank),
      .fw_setway(fw_setway),
      .fw_beat(fw_beat),
      .fw_eclass(fw_eclass),
      .fw_data(fw_data),
      .cmp_valid(tag_cmp_valid),
      .cmp_row(tag_cmp_row),
      .cmp_err(tag_cmp_err),
      .err_fill(err_fill)
  );

endmodule
