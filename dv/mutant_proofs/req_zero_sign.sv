module req_zero_sign (
    clk,
    rst_n,
    req_valid,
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
    rq_credit,
    tag_rd_slot,
    slot_free
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam QUAD_W = CPT_QUAD_FP32_W;
  localparam DERIV_WORDS = 6 * CPT_LANES;

  input clk;
  input rst_n;
  input req_valid;
  input [QUAD_W-1:0] req_u;
  input [QUAD_W-1:0] req_v;
  input [QUAD_W-1:0] req_r;
  input req_deriv_explicit;
  input [QUAD_W-1:0] req_dudx;
  input [QUAD_W-1:0] req_dvdx;
  input [QUAD_W-1:0] req_drdx;
  input [QUAD_W-1:0] req_dudy;
  input [QUAD_W-1:0] req_dvdy;
  input [QUAD_W-1:0] req_drdy;
  input req_lod_explicit;
  input [CPT_FP16_W-1:0] req_lod;
  input [CPT_TEXIDX_W-1:0] req_tex;
  input [CPT_SMPIDX_W-1:0] req_smp;
  input [QUAD_W-1:0] req_ref;
  input [CPT_TAG_W-1:0] req_tag;
  input rq_credit;
  input [CPT_SLOT_W-1:0] tag_rd_slot;
  input slot_free;

  // original outputs
  wire gold_req_ready;
  wire gold_rq_valid;
  wire [QR_W-1:0] gold_rq_data;
  wire gold_cr_valid;
  wire [CPT_SLOT_W-1:0] gold_cr_slot;
  wire gold_cr_deriv_explicit;
  wire [9*QUAD_W-1:0] gold_cr_fields;
  wire [CPT_TAG_W-1:0] gold_tag_rd_data;
  wire [CPT_SLOT_W-1:0] gold_slot_head;
  wire [CPT_SLOT_COUNT_W-1:0] gold_slots_used;

  // mutated outputs
  wire gate_req_ready;
  wire gate_rq_valid;
  wire [QR_W-1:0] gate_rq_data;
  wire gate_cr_valid;
  wire [CPT_SLOT_W-1:0] gate_cr_slot;
  wire gate_cr_deriv_explicit;
  wire [9*QUAD_W-1:0] gate_cr_fields;
  wire [CPT_TAG_W-1:0] gate_tag_rd_data;
  wire [CPT_SLOT_W-1:0] gate_slot_head;
  wire [CPT_SLOT_COUNT_W-1:0] gate_slots_used;

  cpt_req gold (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(gold_req_ready),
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
      .rq_valid(gold_rq_valid),
      .rq_data(gold_rq_data),
      .rq_credit(rq_credit),
      .cr_valid(gold_cr_valid),
      .cr_slot(gold_cr_slot),
      .cr_deriv_explicit(gold_cr_deriv_explicit),
      .cr_u(gold_cr_fields[0*QUAD_W+:QUAD_W]),
      .cr_v(gold_cr_fields[1*QUAD_W+:QUAD_W]),
      .cr_r(gold_cr_fields[2*QUAD_W+:QUAD_W]),
      .cr_dudx(gold_cr_fields[3*QUAD_W+:QUAD_W]),
      .cr_dvdx(gold_cr_fields[4*QUAD_W+:QUAD_W]),
      .cr_drdx(gold_cr_fields[5*QUAD_W+:QUAD_W]),
      .cr_dudy(gold_cr_fields[6*QUAD_W+:QUAD_W]),
      .cr_dvdy(gold_cr_fields[7*QUAD_W+:QUAD_W]),
      .cr_drdy(gold_cr_fields[8*QUAD_W+:QUAD_W]),
      .tag_rd_slot(tag_rd_slot),
      .tag_rd_data(gold_tag_rd_data),
      .slot_free(slot_free),
      .slot_head(gold_slot_head),
      .slots_used(gold_slots_used)
  );

  gate_cpt_req gate (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(gate_req_ready),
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
      .rq_valid(gate_rq_valid),
      .rq_data(gate_rq_data),
      .rq_credit(rq_credit),
      .cr_valid(gate_cr_valid),
      .cr_slot(gate_cr_slot),
      .cr_deriv_explicit(gate_cr_deriv_explicit),
      .cr_u(gate_cr_fields[0*QUAD_W+:QUAD_W]),
      .cr_v(gate_cr_fields[1*QUAD_W+:QUAD_W]),
      .cr_r(gate_cr_fields[2*QUAD_W+:QUAD_W]),
      .cr_dudx(gate_cr_fields[3*QUAD_W+:QUAD_W]),
      .cr_dvdx(gate_cr_fields[4*QUAD_W+:QUAD_W]),
      .cr_drdx(gate_cr_fields[5*QUAD_W+:QUAD_W]),
      .cr_dudy(gate_cr_fields[6*QUAD_W+:QUAD_W]),
      .cr_dvdy(gate_cr_fields[7*QUAD_W+:QUAD_W]),
      .cr_drdy(gate_cr_fields[8*QUAD_W+:QUAD_W]),
      .tag_rd_slot(tag_rd_slot),
      .tag_rd_data(gate_tag_rd_data),
      .slot_free(slot_free),
      .slot_head(gate_slot_head),
      .slots_used(gate_slots_used)
  );


  // both copies start from one common state
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // slot ring, credits and the pass-through stages
  wire same_control =
      gold.req_ready_q == gate.req_ready_q &&
      gold.slot_head_q == gate.slot_head_q &&
      gold.slot_tail_q == gate.slot_tail_q &&
      gold.slot_count_q == gate.slot_count_q &&
      gold.rq_credits_q == gate.rq_credits_q &&
      gold.valid_s1_q == gate.valid_s1_q &&
      gold.valid_s2_q == gate.valid_s2_q;
  wire same_stage1 =
      gold.slot_s1_q == gate.slot_s1_q &&
      gold.tex_s1_q == gate.tex_s1_q &&
      gold.smp_s1_q == gate.smp_s1_q &&
      gold.lod_explicit_s1_q == gate.lod_explicit_s1_q &&
      gold.lod_s1_q == gate.lod_s1_q &&
      gold.u_s1_q == gate.u_s1_q &&
      gold.v_s1_q == gate.v_s1_q &&
      gold.r_s1_q == gate.r_s1_q &&
      gold.ref_s1_q == gate.ref_s1_q &&
      gold.deriv_explicit_s1_q == gate.deriv_explicit_s1_q &&
      gold.dudx_s1_q == gate.dudx_s1_q &&
      gold.dvdx_s1_q == gate.dvdx_s1_q &&
      gold.drdx_s1_q == gate.drdx_s1_q &&
      gold.dudy_s1_q == gate.dudy_s1_q &&
      gold.dvdy_s1_q == gate.dvdy_s1_q &&
      gold.drdy_s1_q == gate.drdy_s1_q;
  wire same_stage2 =
      gold.slot_s2_q == gate.slot_s2_q &&
      gold.tex_s2_q == gate.tex_s2_q &&
      gold.smp_s2_q == gate.smp_s2_q &&
      gold.lod_explicit_s2_q == gate.lod_explicit_s2_q &&
      gold.lod_s2_q == gate.lod_s2_q &&
      gold.u_s2_q == gate.u_s2_q &&
      gold.v_s2_q == gate.v_s2_q &&
      gold.r_s2_q == gate.r_s2_q &&
      gold.ref_s2_q == gate.ref_s2_q &&
      gold.deriv_explicit_s2_q == gate.deriv_explicit_s2_q &&
      gold.dudx_s2_q == gate.dudx_s2_q &&
      gold.dvdx_s2_q == gate.dvdx_s2_q &&
      gold.drdx_s2_q == gate.drdx_s2_q &&
      gold.dudy_s2_q == gate.dudy_s2_q &&
      gold.dvdy_s2_q == gate.dvdy_s2_q &&
      gold.drdy_s2_q == gate.drdy_s2_q;

  always @(*) begin
    if (first) begin
      assume (same_control);
      assume (same_stage1);
      assume (same_stage2);
    end
    assert (same_control);
    assert (same_stage1);
    assert (same_stage2);
  end

  genvar slot;
  generate
    for (slot = 0; slot < CPT_SLOTS; slot = slot + 1) begin : g_slot
      always @(*) begin
        if (first) assume (gold.slot_tag_q[slot] == gate.slot_tag_q[slot]);
        assert (gold.slot_tag_q[slot] == gate.slot_tag_q[slot]);
      end
    end
  endgenerate

  // every register of the subtractors except the sign of an exact zero
  `define SAME_SUB(unit) \
      gold.g_comp[comp].unit.sum_s1_q == gate.g_comp[comp].unit.sum_s1_q && \
      gold.g_comp[comp].unit.lead_zeros_s1_q == gate.g_comp[comp].unit.lead_zeros_s1_q && \
      gold.g_comp[comp].unit.exp_s1_q == gate.g_comp[comp].unit.exp_s1_q && \
      gold.g_comp[comp].unit.sign_s1_q == gate.g_comp[comp].unit.sign_s1_q && \
      gold.g_comp[comp].unit.nan_s1_q == gate.g_comp[comp].unit.nan_s1_q && \
      gold.g_comp[comp].unit.inf_s1_q == gate.g_comp[comp].unit.inf_s1_q && \
      gold.g_comp[comp].unit.inf_sign_s1_q == gate.g_comp[comp].unit.inf_sign_s1_q

  genvar comp;
  generate
    for (comp = 0; comp < 3; comp = comp + 1) begin : g_comp
      wire same_subtract = `SAME_SUB(u_dx_top) && `SAME_SUB(u_dx_bottom) && `SAME_SUB(u_dy_left) &&
          `SAME_SUB(u_dy_right);

      always @(*) begin
        if (first) assume (same_subtract);
        assert (same_subtract);
      end
    end
  endgenerate

  // a derivative word may differ only in the sign of an exact zero
  genvar word;
  generate
    for (word = 0; word < DERIV_WORDS; word = word + 1) begin : g_word
      localparam LSB = QR_DUDX_LSB + word * CPT_FP32_W;
      wire [CPT_FP32_W-1:0] gold_word = gold_rq_data[LSB+:CPT_FP32_W];
      wire [CPT_FP32_W-1:0] gate_word = gate_rq_data[LSB+:CPT_FP32_W];

      always @(*) begin
        assert (gold_word[30:0] == gate_word[30:0]);
        assert (gold_word[31] == gate_word[31] || gold_word[30:0] == 31'd0);
      end
    end
  endgenerate

  // every other output bit is the same
  always @(*) begin
    assert (gold_rq_data[QR_DUDX_LSB-1:0] == gate_rq_data[QR_DUDX_LSB-1:0]);
    assert (gold_rq_data[QR_W-1:QR_REF_LSB] == gate_rq_data[QR_W-1:QR_REF_LSB]);
    assert (gold_req_ready == gate_req_ready);
    assert (gold_rq_valid == gate_rq_valid);
    assert (gold_cr_valid == gate_cr_valid);
    assert (gold_cr_slot == gate_cr_slot);
    assert (gold_cr_deriv_explicit == gate_cr_deriv_explicit);
    assert (gold_cr_fields == gate_cr_fields);
    // a slot number past the table reads no entry
    assert (tag_rd_slot >= CPT_SLOTS || gold_tag_rd_data == gate_tag_rd_data);
    assert (gold_slot_head == gate_slot_head);
    assert (gold_slots_used == gate_slots_used);
  end

endmodule
