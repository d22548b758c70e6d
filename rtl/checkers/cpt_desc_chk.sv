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
    dd_valid,
    dd_kind,
    dd_last,
    inv_tex,
    inv_smp,
    err_tex_read,
    err_smp_read,
    rq_full,
    rq_count,
    rq_head_valid,
    issue,
    tex_write,
    smp_write,
    tex_read,
    smp_read,
    tex_line,
    smp_line,
    tex_fill_line,
    smp_fill_line,
    tex_req,
    smp_req,
    tex_wait,
    smp_wait,
    tex_beat,
    tex_valid,
    smp_valid,
    qq_credits,
    tex_read_err_r,
    smp_read_err_r
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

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
  input logic dd_valid;
  input logic dd_kind;
  input logic dd_last;
  input logic inv_tex;
  input logic inv_smp;
  input logic err_tex_read;
  input logic err_smp_read;
  input logic rq_full;
  input logic [3:0] rq_count;
  input logic rq_head_valid;
  input logic issue;
  input logic tex_write;
  input logic smp_write;
  input logic tex_read;
  input logic smp_read;
  input logic [5:0] tex_line;
  input logic [5:0] smp_line;
  input logic [5:0] tex_fill_line;
  input logic [5:0] smp_fill_line;
  input logic tex_req;
  input logic smp_req;
  input logic tex_wait;
  input logic smp_wait;
  input logic tex_beat;
  input logic [63:0] tex_valid;
  input logic [63:0] smp_valid;
  input logic [4:0] qq_credits;
  input logic tex_read_err_r;
  input logic smp_read_err_r;

  localparam int HELD_W = 5;
  localparam logic KIND_TEX = 1'b0;
  localparam logic KIND_SMP = 1'b1;

  localparam logic [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOTS - 1;
  localparam logic [HELD_W-1:0] RQ_DEPTH = CPT_RQ_DEPTH;
  localparam logic [HELD_W-1:0] QQ_DEPTH = CPT_QQ_DEPTH;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference counts of queue entries, quad credits and slots
  logic [HELD_W-1:0] model_held;
  logic [HELD_W-1:0] model_qq;
  logic [CPT_SLOT_W-1:0] next_slot;
  logic [CPT_SLOT_W-1:0] next_in_slot;
  logic [63:0] tex_written;
  logic [63:0] smp_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held <= '0;
      model_qq <= QQ_DEPTH;
      next_slot <= '0;
      next_in_slot <= '0;
      tex_written <= '0;
      smp_written <= '0;
    end else begin
      if (tex_write) begin
        tex_written[tex_fill_line] <= 1'b1;
      end
      if (smp_write) begin
        smp_written[smp_fill_line] <= 1'b1;
      end
      if (rq_valid) begin
        next_in_slot <= (next_in_slot == SLOT_LAST) ? '0 : next_in_slot + 1'b1;
      end
      model_held <= model_held + HELD_W'(rq_valid) - HELD_W'(rq_credit);
      model_qq   <= model_qq - HELD_W'(qd_valid) + HELD_W'(qq_credit);
      if (qd_valid) begin
        next_slot <= (next_slot == SLOT_LAST) ? '0 : next_slot + 1'b1;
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
  assert property (dr_valid && !dr_ready |=> dr_valid && $stable(dr_addr) && $stable(dr_kind));
  a_dr_tex_first :
  assert property (dr_valid && dr_kind == KIND_SMP |-> !tex_req);
  a_dd_tex_expected :
  assert property (dd_valid && dd_kind == KIND_TEX |-> tex_wait && !tex_req);
  a_dd_smp_expected :
  assert property (dd_valid && dd_kind == KIND_SMP |-> smp_wait && !smp_req);
  a_dd_tex_beats :
  assert property (dd_valid && dd_kind == KIND_TEX |-> dd_last == tex_beat);
  a_dd_smp_beats :
  assert property (dd_valid && dd_kind == KIND_SMP |-> dd_last);
  a_read_error_pulse :
  assert property (err_tex_read || err_smp_read |-> $past(dd_valid && dd_last));

  // a miss blocks the head quad
  a_miss_blocks :
  assert property (tex_wait || smp_wait |-> !issue);
  a_tex_written :
  assert property (tex_read |-> tex_written[tex_line]);
  a_smp_written :
  assert property (smp_read |-> smp_written[smp_line]);
  a_ram_port :
  assert property (!(issue && (tex_write || smp_write)));
  a_tex_wait_covers_req :
  assert property (tex_req |-> tex_wait);
  a_smp_wait_covers_req :
  assert property (smp_req |-> smp_wait);

  // invalidate clears every valid bit at the next edge
  a_inv_tex :
  assert property (inv_tex |=> tex_valid == '0);
  a_inv_smp :
  assert property (inv_smp |=> smp_valid == '0);

  c_double_miss :
  cover property (tex_req && smp_req);
  c_inv_in_flight :
  cover property (tex_wait && inv_tex);
  c_no_credit :
  cover property (rq_head_valid && qq_credits == 0);
  c_streaming :
  cover property (qd_valid [* 4]);
  c_read_error :
  cover property (err_tex_read);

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
    .dd_valid(dd_valid),
    .dd_kind(dd_kind),
    .dd_last(dd_last),
    .inv_tex(inv_tex),
    .inv_smp(inv_smp),
    .err_tex_read(err_tex_read),
    .err_smp_read(err_smp_read),
    .rq_full(rq_full),
    .rq_count(rq_count),
    .rq_head_valid(rq_head_valid),
    .issue(issue_l),
    .tex_write(tex_write),
    .smp_write(smp_write),
    .tex_read(tex_read),
    .smp_read(smp_read),
    .tex_line(tex_line_l),
    .smp_line(smp_line_l),
    .tex_fill_line(tex_fill_index_q[5:0]),
    .smp_fill_line(smp_fill_index_q[5:0]),
    .tex_req(tex_req_q),
    .smp_req(smp_req_q),
    .tex_wait(tex_wait_q),
    .smp_wait(smp_wait_q),
    .tex_beat(tex_beat_q),
    .tex_valid(tex_valid_q),
    .smp_valid(smp_valid_q),
    .qq_credits(qq_credits_q),
    .tex_read_err_r(tex_read_err_r_q),
    .smp_read_err_r(smp_read_err_r_q)
);
