module cpt_desc_chk (
    clk,
    rst_n,
    rq_valid,
    rq_slot,
    rq_credit,
    qd_valid,
    qd_data,
    qq_credit,
    dr_valid,
    dr_ready,
    dr_addr,
    dr_kind,
    dr_slot,
    dd_valid,
    dd_kind,
    dd_slot,
    dd_last,
    dd_err,
    inv_tex,
    inv_smp,
    err_tex_read,
    err_smp_read,
    rq_full,
    rq_count,
    rq_head_valid,
    issue,
    wr_pos,
    commit_pos,
    head_pos,
    b_valid,
    b_load,
    b_commit,
    head_known,
    tex_b_hit,
    smp_b_hit,
    tex_b_slot,
    smp_b_slot,
    h_tex_hit,
    h_smp_hit,
    h_tex_slot,
    h_smp_slot,
    h_tex_ready,
    h_smp_ready,
    tex_slot_busy,
    smp_slot_busy,
    tex_slot_done,
    smp_slot_done,
    tex_rd_take,
    smp_rd_take,
    tex_rd_slot,
    smp_rd_slot,
    tex_match,
    smp_match,
    qq_credits,
    tex_read_err_r,
    smp_read_err_r
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int POS_W = $clog2(CPT_RQ_DEPTH) + 1;
  localparam int SLOTS = CPT_DESC_SLOTS;
  localparam int SLOT_W = CPT_DESC_SLOT_W;

  input logic clk;
  input logic rst_n;
  input logic rq_valid;
  input logic [CPT_SLOT_W-1:0] rq_slot;
  input logic rq_credit;
  input logic qd_valid;
  input logic [QD_W-1:0] qd_data;
  input logic qq_credit;
  input logic dr_valid;
  input logic dr_ready;
  input logic [CPT_AXI_ADDR_W-1:0] dr_addr;
  input logic dr_kind;
  input logic [SLOT_W-1:0] dr_slot;
  input logic dd_valid;
  input logic dd_kind;
  input logic [SLOT_W-1:0] dd_slot;
  input logic dd_last;
  input logic dd_err;
  input logic inv_tex;
  input logic inv_smp;
  input logic err_tex_read;
  input logic err_smp_read;
  input logic rq_full;
  input logic [$clog2(CPT_RQ_DEPTH+3)-1:0] rq_count;
  input logic rq_head_valid;
  input logic issue;
  input logic [POS_W-1:0] wr_pos;
  input logic [POS_W-1:0] commit_pos;
  input logic [POS_W-1:0] head_pos;
  input logic b_valid;
  input logic b_load;
  input logic b_commit;
  input logic head_known;
  input logic tex_b_hit;
  input logic smp_b_hit;
  input logic [SLOT_W-1:0] tex_b_slot;
  input logic [SLOT_W-1:0] smp_b_slot;
  input logic h_tex_hit;
  input logic h_smp_hit;
  input logic [SLOT_W-1:0] h_tex_slot;
  input logic [SLOT_W-1:0] h_smp_slot;
  input logic h_tex_ready;
  input logic h_smp_ready;
  input logic [SLOTS-1:0] tex_slot_busy;
  input logic [SLOTS-1:0] smp_slot_busy;
  input logic [SLOTS-1:0] tex_slot_done;
  input logic [SLOTS-1:0] smp_slot_done;
  input logic tex_rd_take;
  input logic smp_rd_take;
  input logic [SLOT_W-1:0] tex_rd_slot;
  input logic [SLOT_W-1:0] smp_rd_slot;
  input logic [CPT_DESC_ENTRIES-1:0] tex_match;
  input logic [CPT_DESC_ENTRIES-1:0] smp_match;
  input logic [4:0] qq_credits;
  input logic tex_read_err_r;
  input logic smp_read_err_r;

  localparam int HELD_W = 6;
  localparam int SEQ_W = 16;
  localparam logic KIND_TEX = 1'b0;
  localparam logic KIND_SMP = 1'b1;

  localparam logic [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOTS - 1;
  localparam logic [HELD_W-1:0] RQ_DEPTH = CPT_RQ_DEPTH;
  localparam int QQ_W = 5;
  localparam logic [QQ_W-1:0] QQ_DEPTH = CPT_QQ_DEPTH;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // reference counts of queue entries, quad credits and slots
  logic [HELD_W-1:0] model_held;
  logic [QQ_W-1:0] model_qq;
  logic [CPT_SLOT_W-1:0] next_slot;
  logic [CPT_SLOT_W-1:0] next_in_slot;

  // sequence numbers of pushes, look-ahead commits and head issues
  logic [SEQ_W-1:0] pushed;
  logic [SEQ_W-1:0] committed;
  logic [SEQ_W-1:0] issued;
  logic [SEQ_W-1:0] left;

  // per read slot: the quad that took it, and whether its read went out
  logic [SEQ_W-1:0] tex_owner[SLOTS];
  logic [SEQ_W-1:0] smp_owner[SLOTS];
  logic [SLOTS-1:0] tex_sent;
  logic [SLOTS-1:0] smp_sent;
  logic [SLOTS-1:0] tex_taken;
  logic [SLOTS-1:0] smp_taken;
  logic [SLOTS-1:0] tex_returned;
  logic [SLOTS-1:0] smp_returned;
  logic [SLOTS-1:0] tex_failed;
  logic [SLOTS-1:0] smp_failed;
  logic left_failed;

  // cycles from the look-up that took each slot until its read transfers on dr, and whether
  // dr_ready stayed low for two cycles in a row meanwhile
  localparam int WAIT_W = 8;
  localparam int TEX_READ_BOUND = 2 * SLOTS + 2;
  localparam int SMP_READ_BOUND = 6 * SLOTS + 2;
  logic [WAIT_W-1:0] tex_wait[SLOTS];
  logic [WAIT_W-1:0] smp_wait[SLOTS];
  logic [SLOTS-1:0] tex_calm;
  logic [SLOTS-1:0] smp_calm;
  logic dr_stalled;

  wire tex_alloc = b_commit && !tex_b_hit;
  wire smp_alloc = b_commit && !smp_b_hit;
  wire dr_fire = dr_valid && dr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held <= '0;
      model_qq <= QQ_DEPTH;
      next_slot <= '0;
      next_in_slot <= '0;
      pushed <= '0;
      committed <= '0;
      issued <= '0;
      left <= '0;
      tex_sent <= '0;
      smp_sent <= '0;
      tex_taken <= '0;
      smp_taken <= '0;
      tex_returned <= '0;
      smp_returned <= '0;
      tex_failed <= '0;
      smp_failed <= '0;
      left_failed <= 1'b0;
      tex_calm <= '0;
      smp_calm <= '0;
      dr_stalled <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        tex_wait[s] <= '0;
        smp_wait[s] <= '0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        tex_owner[s] <= '0;
        smp_owner[s] <= '0;
      end
    end else begin
      if (rq_valid) begin
        next_in_slot <= (next_in_slot == SLOT_LAST) ? '0 : next_in_slot + 1'b1;
      end
      model_held <= model_held + HELD_W'(rq_valid) - HELD_W'(rq_credit);
      model_qq   <= model_qq - QQ_W'(qd_valid) + QQ_W'(qq_credit);
      if (qd_valid) begin
        next_slot <= (next_slot == SLOT_LAST) ? '0 : next_slot + 1'b1;
      end
      pushed <= pushed + SEQ_W'(rq_valid);
      committed <= committed + SEQ_W'(b_commit);
      issued <= issued + SEQ_W'(issue);
      left <= left + SEQ_W'(qd_valid);

      if (dd_valid && dd_kind == KIND_TEX) begin
        tex_failed[dd_slot]   <= tex_failed[dd_slot] || dd_err;
        tex_returned[dd_slot] <= dd_last;
      end
      if (dd_valid && dd_kind == KIND_SMP) begin
        smp_failed[dd_slot]   <= smp_failed[dd_slot] || dd_err;
        smp_returned[dd_slot] <= 1'b1;
      end
      left_failed <= issue && (!h_tex_hit && tex_failed[h_tex_slot] ||
          !h_smp_hit && smp_failed[h_smp_slot]);

      dr_stalled <= dr_valid && !dr_ready;
      for (int s = 0; s < SLOTS; s++) begin
        if (!tex_sent[s] && tex_wait[s] != '1) begin
          tex_wait[s] <= tex_wait[s] + 1'b1;
        end
        if (!smp_sent[s] && smp_wait[s] != '1) begin
          smp_wait[s] <= smp_wait[s] + 1'b1;
        end
        if (dr_stalled && dr_valid && !dr_ready) begin
          tex_calm[s] <= 1'b0;
          smp_calm[s] <= 1'b0;
        end
      end

      if (tex_alloc) begin
        tex_wait[tex_b_slot] <= WAIT_W'(1);
        tex_calm[tex_b_slot] <= 1'b1;
        tex_owner[tex_b_slot] <= committed;
        tex_sent[tex_b_slot] <= 1'b0;
        tex_returned[tex_b_slot] <= 1'b0;
        tex_failed[tex_b_slot] <= 1'b0;
      end
      if (smp_alloc) begin
        smp_wait[smp_b_slot] <= WAIT_W'(1);
        smp_calm[smp_b_slot] <= 1'b1;
        smp_owner[smp_b_slot] <= committed;
        smp_sent[smp_b_slot] <= 1'b0;
        smp_returned[smp_b_slot] <= 1'b0;
        smp_failed[smp_b_slot] <= 1'b0;
      end
      if (tex_rd_take) begin
        tex_taken[tex_rd_slot] <= 1'b1;
      end
      if (smp_rd_take) begin
        smp_taken[smp_rd_slot] <= 1'b1;
      end
      if (dr_fire && dr_kind == KIND_TEX) begin
        tex_sent[dr_slot] <= 1'b1;
      end
      if (dr_fire && dr_kind == KIND_SMP) begin
        smp_sent[dr_slot] <= 1'b1;
      end
      if (issue && !h_tex_hit) begin
        tex_taken[h_tex_slot] <= 1'b0;
      end
      if (issue && !h_smp_hit) begin
        smp_taken[h_smp_slot] <= 1'b0;
      end
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !qd_valid && !dr_valid && !rq_credit);

  // request queue
  a_in_order :
  assert property (rq_valid |-> rq_slot == next_in_slot);
  a_no_push_full :
  assert property (rq_valid |-> !rq_full);
  a_held_bound :
  assert property (model_held <= RQ_DEPTH);
  a_count :
  assert property (HELD_W'(rq_count) + HELD_W'(rq_credit) == model_held);
  a_credit_held :
  assert property (rq_credit |-> model_held != 0);
  a_pop_valid :
  assert property (issue |-> rq_head_valid);
  a_credit_follows_pop :
  assert property (issue |=> rq_credit);

  // every quad is looked up once and leaves once, in queue order
  a_positions :
  assert property (POS_W'(pushed) == wr_pos && POS_W'(committed) == commit_pos &&
      POS_W'(issued) == head_pos);
  a_commit_after_push :
  assert property (committed + SEQ_W'(b_valid) <= pushed);
  a_issue_after_commit :
  assert property (issued <= committed);
  a_issue_known :
  assert property (issue |-> head_known);
  a_bypass_only_hits :
  assert property (issue && head_pos == commit_pos |-> b_commit && tex_b_hit && smp_b_hit);
  a_leave_once :
  assert property (left <= issued && issued - left <= SEQ_W'(1));
  a_b_hold :
  assert property (b_valid && !b_commit |-> !b_load);
  a_b_kept :
  assert property (b_valid && !b_commit |=> b_valid);

  // at most one look-ahead tag holds an index
  a_tex_one_match :
  assert property (b_valid |-> $onehot0(tex_match));
  a_smp_one_match :
  assert property (b_valid |-> $onehot0(smp_match));

  // slot ownership: a miss takes a free slot, which its own quad frees at the head
  a_tex_alloc_free :
  assert property (tex_alloc |-> !tex_slot_busy[tex_b_slot]);
  a_smp_alloc_free :
  assert property (smp_alloc |-> !smp_slot_busy[smp_b_slot]);
  a_tex_free_by_owner :
  assert property (issue && !h_tex_hit |-> tex_slot_busy[h_tex_slot] &&
      tex_owner[h_tex_slot] == issued);
  a_smp_free_by_owner :
  assert property (issue && !h_smp_hit |-> smp_slot_busy[h_smp_slot] &&
      smp_owner[h_smp_slot] == issued);
  a_tex_free_done :
  assert property (issue && !h_tex_hit |-> tex_slot_done[h_tex_slot] && tex_sent[h_tex_slot]);
  a_smp_free_done :
  assert property (issue && !h_smp_hit |-> smp_slot_done[h_smp_slot] && smp_sent[h_smp_slot]);

  // readiness of the head: ready exactly while both its descriptors are present, from a look-up
  // hit (held, or being read for a quad ahead) or from the last beat of its own read at an
  // earlier edge. a head still in stage b has only its look-up result
  wire head_looked = head_pos != commit_pos;
  wire tex_present = head_looked ? h_tex_hit || tex_returned[h_tex_slot] : tex_b_hit;
  wire smp_present = head_looked ? h_smp_hit || smp_returned[h_smp_slot] : smp_b_hit;
  wire head_ready = head_known && h_tex_ready && h_smp_ready;

  a_head_looked_up :
  assert property (rq_head_valid |-> head_looked || b_valid);
  a_head_tex_owner :
  assert property (rq_head_valid && head_looked && !h_tex_hit |-> tex_owner[h_tex_slot] == issued);
  a_head_smp_owner :
  assert property (rq_head_valid && head_looked && !h_smp_hit |-> smp_owner[h_smp_slot] == issued);
  a_head_ready :
  assert property (rq_head_valid |-> head_ready == (tex_present && smp_present));
  a_read_fail_error :
  assert property (qd_valid && left_failed |-> qd_data[QD_ERR_BIT]);

  // a read transfers on dr within its bound of the look-up that took its slot, while dr_ready
  // is low for at most one cycle in a row. texture reads go first, so a sampler read can also
  // wait for the texture reads queued at its look-up and for those of later look-ups
  for (genvar s = 0; s < SLOTS; s++) begin : g_read_bound
    a_tex_read_bound :
    assert property (tex_slot_busy[s] && !tex_sent[s] && tex_calm[s] |->
        tex_wait[s] <= WAIT_W'(TEX_READ_BOUND));
    a_smp_read_bound :
    assert property (smp_slot_busy[s] && !smp_sent[s] && smp_calm[s] |->
        smp_wait[s] <= WAIT_W'(SMP_READ_BOUND));
  end

  // one read per slot
  a_tex_take_once :
  assert property (tex_rd_take |-> tex_slot_busy[tex_rd_slot] && !tex_taken[tex_rd_slot]);
  a_smp_take_once :
  assert property (smp_rd_take |-> smp_slot_busy[smp_rd_slot] && !smp_taken[smp_rd_slot]);
  a_tex_send_once :
  assert property (dr_fire && dr_kind == KIND_TEX |-> tex_slot_busy[dr_slot] && !tex_sent[dr_slot]);
  a_smp_send_once :
  assert property (dr_fire && dr_kind == KIND_SMP |-> smp_slot_busy[dr_slot] && !smp_sent[dr_slot]);
  a_tex_beat_owned :
  assert property (dd_valid && dd_kind == KIND_TEX |-> tex_slot_busy[dd_slot] && tex_sent[dd_slot]
      && !tex_slot_done[dd_slot]);
  a_smp_beat_owned :
  assert property (dd_valid && dd_kind == KIND_SMP |-> smp_slot_busy[dd_slot] && smp_sent[dd_slot]
      && !smp_slot_done[dd_slot] && dd_last);
  a_read_error_pulse :
  assert property (err_tex_read || err_smp_read |-> $past(dd_valid && dd_last));

  // quad queue credits
  a_qq_bound :
  assert property (qq_credits <= QQ_DEPTH);
  a_qq_credit_overflow :
  assert property (qq_credit |-> model_qq < QQ_DEPTH);
  a_qq_needs_credit :
  assert property (qd_valid |-> model_qq != 0);
  a_issue_needs_credit :
  assert property (issue |-> qq_credits != 0);

  // quads leave in slot order
  a_slot_order :
  assert property (qd_valid |-> qd_data[QD_REQ_LSB+QR_SLOT_LSB+:CPT_SLOT_W] == next_slot);
  a_issue_latency :
  assert property (issue |=> qd_valid);

  // error quads carry zero contexts
  a_error_zero :
  assert property (qd_valid && qd_data[QD_ERR_BIT] |-> qd_data[QD_W-1:QD_TCTX_LSB] == '0);
  a_read_error_flags :
  assert property (qd_valid && (tex_read_err_r || smp_read_err_r) |-> qd_data[QD_ERR_BIT]);

  // descriptor read port
  a_dr_stable :
  assert property (dr_valid && !dr_ready |=> dr_valid && $stable(
      dr_addr
  ) && $stable(
      dr_kind
  ) && $stable(
      dr_slot
  ));

  // invalidate clears every look-ahead match at the next edge
  a_inv_tex :
  assert property (inv_tex |=> tex_match == '0);
  a_inv_smp :
  assert property (inv_smp |=> smp_match == '0);

  c_double_miss :
  cover property (tex_alloc && smp_alloc);
  c_all_tex_slots :
  cover property (tex_slot_busy == '1);
  c_inv_in_flight :
  cover property (tex_slot_busy != '0 && inv_tex);
  c_no_credit :
  cover property (rq_head_valid && qq_credits == 0);
  c_streaming :
  cover property (qd_valid [* 4]);
  c_read_error :
  cover property (err_tex_read);
  c_ready_on_return :
  cover property (rq_head_valid && head_looked && !h_tex_hit && !h_smp_hit && head_ready);
  c_read_fail_leaves :
  cover property (qd_valid && left_failed);

endmodule

bind cpt_desc cpt_desc_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_valid(rq_valid),
    .rq_slot(rq_data[QR_SLOT_LSB+:CPT_SLOT_W]),
    .rq_credit(rq_credit),
    .qd_valid(qd_valid),
    .qd_data(qd_data),
    .qq_credit(qq_credit),
    .dr_valid(dr_valid),
    .dr_ready(dr_ready),
    .dr_addr(dr_addr),
    .dr_kind(dr_kind),
    .dr_slot(dr_slot),
    .dd_valid(dd_valid),
    .dd_kind(dd_kind),
    .dd_slot(dd_slot),
    .dd_last(dd_last),
    .dd_err(dd_err),
    .inv_tex(inv_tex),
    .inv_smp(inv_smp),
    .err_tex_read(err_tex_read),
    .err_smp_read(err_smp_read),
    .rq_full(rq_full),
    .rq_count(rq_count),
    .rq_head_valid(rq_head_valid),
    .issue(issue_l),
    .wr_pos(wr_pos_q),
    .commit_pos(commit_pos_q),
    .head_pos(head_pos_q),
    .b_valid(b_valid_q),
    .b_load(b_load),
    .b_commit(b_commit),
    .head_known(head_known),
    .tex_b_hit(tex_b_hit),
    .smp_b_hit(smp_b_hit),
    .tex_b_slot(tex_b_slot),
    .smp_b_slot(smp_b_slot),
    .h_tex_hit(h_tex_hit),
    .h_smp_hit(h_smp_hit),
    .h_tex_slot(h_tex_slot),
    .h_smp_slot(h_smp_slot),
    .h_tex_ready(h_tex_ready),
    .h_smp_ready(h_smp_ready),
    .tex_slot_busy(u_tex.slot_busy_q),
    .smp_slot_busy(u_smp.slot_busy_q),
    .tex_slot_done(u_tex.slot_done_q),
    .smp_slot_done(u_smp.slot_done_q),
    .tex_rd_take(tex_rd_take),
    .smp_rd_take(smp_rd_take),
    .tex_rd_slot(tex_rd_slot),
    .smp_rd_slot(smp_rd_slot),
    .tex_match(u_tex.b_match_q),
    .smp_match(u_smp.b_match_q),
    .qq_credits(qq_credits_q),
    .tex_read_err_r(tex_read_err_r_q),
    .smp_read_err_r(smp_read_err_r_q)
);
