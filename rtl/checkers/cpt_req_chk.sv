module cpt_req_chk (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_u,
    req_v,
    req_r,
    req_deriv_explicit,
    req_dudx,
    req_dvdx,
    req_drdx,
    req_dudy,
    req_dvdy,
    req_drdy,
    req_lod_explicit,
    req_lod,
    req_tex,
    req_smp,
    req_ref,
    req_tag,
    rq_valid,
    rq_data,
    rq_credit,
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head,
    slots_used,
    slot_tail,
    rq_credits,
    valid_s1,
    valid_s2
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input logic clk;
  input logic rst_n;
  input logic req_valid;
  input logic req_ready;
  input logic [CPT_QUAD_FP32_W-1:0] req_u;
  input logic [CPT_QUAD_FP32_W-1:0] req_v;
  input logic [CPT_QUAD_FP32_W-1:0] req_r;
  input logic req_deriv_explicit;
  input logic [CPT_QUAD_FP32_W-1:0] req_dudx;
  input logic [CPT_QUAD_FP32_W-1:0] req_dvdx;
  input logic [CPT_QUAD_FP32_W-1:0] req_drdx;
  input logic [CPT_QUAD_FP32_W-1:0] req_dudy;
  input logic [CPT_QUAD_FP32_W-1:0] req_dvdy;
  input logic [CPT_QUAD_FP32_W-1:0] req_drdy;
  input logic req_lod_explicit;
  input logic [CPT_FP16_W-1:0] req_lod;
  input logic [CPT_TEXIDX_W-1:0] req_tex;
  input logic [CPT_SMPIDX_W-1:0] req_smp;
  input logic [CPT_QUAD_FP32_W-1:0] req_ref;
  input logic [CPT_TAG_W-1:0] req_tag;
  input logic rq_valid;
  input logic [QR_W-1:0] rq_data;
  input logic rq_credit;
  input logic [CPT_SLOT_W-1:0] tag_rd_slot;
  input logic [CPT_TAG_W-1:0] tag_rd_data;
  input logic slot_free;
  input logic [CPT_SLOT_W-1:0] slot_head;
  input logic [CPT_SLOT_COUNT_W-1:0] slots_used;
  input logic [CPT_SLOT_W-1:0] slot_tail;
  input logic [4:0] rq_credits;
  input logic valid_s1;
  input logic valid_s2;

  localparam logic [CPT_SLOT_W-1:0] SLOTS = CPT_SLOTS;
  localparam logic [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOTS - 1;
  localparam logic [4:0] RQ_DEPTH = CPT_RQ_DEPTH;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire accept = req_valid && req_ready;
  wire [1325:0] req_fields = {
    req_u,
    req_v,
    req_r,
    req_deriv_explicit,
    req_dudx,
    req_dvdx,
    req_drdx,
    req_dudy,
    req_dvdy,
    req_drdy,
    req_lod_explicit,
    req_lod,
    req_tex,
    req_smp,
    req_ref,
    req_tag
  };

  // expected slot of the next record and reference tags
  logic [CPT_SLOT_W-1:0] next_slot;
  logic [CPT_TAG_W-1:0] model_tag[CPT_SLOTS];
  wire [8:0] read_age = (tag_rd_slot >= slot_head) ? {1'b0, tag_rd_slot - slot_head} :
      {1'b0, tag_rd_slot} + {1'b0, SLOTS} - {1'b0, slot_head};
  wire [8:0] ring_end = {1'b0, slot_head} + {1'b0, slots_used};
  wire [8:0] ring_tail = (ring_end >= {1'b0, SLOTS}) ? ring_end - {1'b0, SLOTS} : ring_end;
  wire read_in_use = (tag_rd_slot < SLOTS) && (read_age < {1'b0, slots_used});

  always_ff @(posedge clk) begin
    if (accept) begin
      model_tag[slot_tail] <= req_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot <= '0;
    end else if (rq_valid) begin
      next_slot <= (next_slot == SLOT_LAST) ? '0 : next_slot + 1'b1;
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !req_ready && !rq_valid);

  // a waiting request is held
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_fields));

  // ready needs a slot and a credit
  a_ready_slot :
  assert property (req_ready |-> slots_used < SLOTS);
  a_ready_credit :
  assert property (req_ready |-> rq_credits != 5'd0);

  // slot ring
  a_used_bound :
  assert property (slots_used <= SLOTS);
  a_free_in_use :
  assert property (slot_free |-> slots_used != '0);
  a_ring :
  assert property ({1'b0, slot_tail} == ring_tail);
  a_slot_order :
  assert property (rq_valid |-> rq_data[QR_SLOT_LSB+:CPT_SLOT_W] == next_slot);
  a_tag_read :
  assert property (read_in_use |-> tag_rd_data == model_tag[tag_rd_slot]);
  a_record_slot_held :
  assert property (rq_valid |-> slots_used != '0);

  // request queue credits
  a_credit_bound :
  assert property (rq_credits <= RQ_DEPTH);
  a_credit_overflow :
  assert property (rq_credit |-> rq_credits < RQ_DEPTH);
  a_credit_conserved :
  assert property (rq_credits + 5'(valid_s1) + 5'(valid_s2) <= RQ_DEPTH);

  // fixed latency to the queue write
  a_latency :
  assert property (accept |-> ##2 rq_valid);
  a_no_spurious :
  assert property (rq_valid |-> $past(accept, 2));

  // pass-through fields
  a_fields :
  assert property (accept |-> ##2 rq_data[QR_U_LSB+:128] == $past(
      req_u, 2
  ) && rq_data[QR_V_LSB+:128] == $past(
      req_v, 2
  ) && rq_data[QR_R_LSB+:128] == $past(
      req_r, 2
  ) && rq_data[QR_REF_LSB+:128] == $past(
      req_ref, 2
  ) && rq_data[QR_TEXIDX_LSB+:8] == $past(
      req_tex, 2
  ) && rq_data[QR_SMPIDX_LSB+:8] == $past(
      req_smp, 2
  ) && rq_data[QR_LODEXP_BIT] == $past(
      req_lod_explicit, 2
  ) && rq_data[QR_LOD_LSB+:QR_LOD_W] == $past(
      req_lod, 2
  ));
  a_explicit :
  assert property (accept && req_deriv_explicit |-> ##2 rq_data[QR_DUDX_LSB+:768] == $past(
      {req_drdy, req_dvdy, req_dudy, req_drdx, req_dvdx, req_dudx}, 2
  ));

  // lanes sharing a row or column share the difference
  a_implicit_pairs :
  assert property (accept && !req_deriv_explicit |-> ##2
      rq_data[QR_DUDX_LSB+:32] == rq_data[QR_DUDX_LSB+32+:32] &&
      rq_data[QR_DUDX_LSB+64+:32] == rq_data[QR_DUDX_LSB+96+:32] &&
      rq_data[QR_DVDY_LSB+:32] == rq_data[QR_DVDY_LSB+64+:32] &&
      rq_data[QR_DVDY_LSB+32+:32] == rq_data[QR_DVDY_LSB+96+:32]);

  c_full_slots :
  cover property (slots_used == SLOTS);
  c_no_credit :
  cover property (rq_credits == 5'd0);
  c_streaming :
  cover property (accept [* 4]);
  c_wrap :
  cover property (accept && slot_tail == SLOT_LAST);

endmodule

bind cpt_req cpt_req_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_u(req_u),
    .req_v(req_v),
    .req_r(req_r),
    .req_deriv_explicit(req_deriv_explicit),
    .req_dudx(req_dudx),
    .req_dvdx(req_dvdx),
    .req_drdx(req_drdx),
    .req_dudy(req_dudy),
    .req_dvdy(req_dvdy),
    .req_drdy(req_drdy),
    .req_lod_explicit(req_lod_explicit),
    .req_lod(req_lod),
    .req_tex(req_tex),
    .req_smp(req_smp),
    .req_ref(req_ref),
    .req_tag(req_tag),
    .rq_valid(rq_valid),
    .rq_data(rq_data),
    .rq_credit(rq_credit),
    .tag_rd_slot(tag_rd_slot),
    .tag_rd_data(tag_rd_data),
    .slot_free(slot_free),
    .slot_head(slot_head),
    .slots_used(slots_used),
    .slot_tail(slot_tail_q),
    .rq_credits(rq_credits_q),
    .valid_s1(valid_s1_q),
    .valid_s2(valid_s2_q)
);
