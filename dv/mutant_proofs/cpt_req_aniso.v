module cpt_req_aniso (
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
    rq_credit,
    cr_valid,
    cr_slot,
    cr_deriv_explicit,
    cr_u,
    cr_v,
    cr_r,
    cr_dudx,
    cr_dvdx,
    cr_drdx,
    cr_dudy,
    cr_dvdy,
    cr_drdy,
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head,
    slots_used,
    context_error,
    tex_ctx,
    smp_ctx,
    reg_param,
    cube_valid,
    cube_data,
    cube_pop,
    qa_valid,
    qa_data
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  input clk;
  input rst_n;
  input req_valid;
  output req_ready;
  input [CPT_QUAD_FP32_W-1:0] req_u;
  input [CPT_QUAD_FP32_W-1:0] req_v;
  input [CPT_QUAD_FP32_W-1:0] req_r;
  input req_deriv_explicit;
  input [CPT_QUAD_FP32_W-1:0] req_dudx;
  input [CPT_QUAD_FP32_W-1:0] req_dvdx;
  input [CPT_QUAD_FP32_W-1:0] req_drdx;
  input [CPT_QUAD_FP32_W-1:0] req_dudy;
  input [CPT_QUAD_FP32_W-1:0] req_dvdy;
  input [CPT_QUAD_FP32_W-1:0] req_drdy;
  input req_lod_explicit;
  input [CPT_FP16_W-1:0] req_lod;
  input [CPT_TEXIDX_W-1:0] req_tex;
  input [CPT_SMPIDX_W-1:0] req_smp;
  input [CPT_QUAD_FP32_W-1:0] req_ref;
  input [CPT_TAG_W-1:0] req_tag;
  input rq_credit;
  output cr_valid;
  output [CPT_SLOT_W-1:0] cr_slot;
  output cr_deriv_explicit;
  output [CPT_QUAD_FP32_W-1:0] cr_u;
  output [CPT_QUAD_FP32_W-1:0] cr_v;
  output [CPT_QUAD_FP32_W-1:0] cr_r;
  output [CPT_QUAD_FP32_W-1:0] cr_dudx;
  output [CPT_QUAD_FP32_W-1:0] cr_dvdx;
  output [CPT_QUAD_FP32_W-1:0] cr_drdx;
  output [CPT_QUAD_FP32_W-1:0] cr_dudy;
  output [CPT_QUAD_FP32_W-1:0] cr_dvdy;
  output [CPT_QUAD_FP32_W-1:0] cr_drdy;
  input [CPT_SLOT_W-1:0] tag_rd_slot;
  output [CPT_TAG_W-1:0] tag_rd_data;
  input slot_free;
  output [CPT_SLOT_W-1:0] slot_head;
  output [CPT_SLOT_COUNT_W-1:0] slots_used;
  input context_error;
  input [TC_W-1:0] tex_ctx;
  input [SC_W-1:0] smp_ctx;
  input [CPT_PARAMS_W-1:0] reg_param;
  input cube_valid;
  input [QC_W-1:0] cube_data;
  output cube_pop;
  output qa_valid;
  output [QA_W-1:0] qa_data;

  // cpt_desc passes the request record to cpt_aniso unchanged beside the contexts, so the
  // queue and descriptor caches between the two are left out and the contexts are free
  wire rq_valid;
  wire [QR_W-1:0] rq_data;

  cpt_req u_req (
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
      .cr_valid(cr_valid),
      .cr_slot(cr_slot),
      .cr_deriv_explicit(cr_deriv_explicit),
      .cr_u(cr_u),
      .cr_v(cr_v),
      .cr_r(cr_r),
      .cr_dudx(cr_dudx),
      .cr_dvdx(cr_dvdx),
      .cr_drdx(cr_drdx),
      .cr_dudy(cr_dudy),
      .cr_dvdy(cr_dvdy),
      .cr_drdy(cr_drdy),
      .tag_rd_slot(tag_rd_slot),
      .tag_rd_data(tag_rd_data),
      .slot_free(slot_free),
      .slot_head(slot_head),
      .slots_used(slots_used)
  );

  cpt_aniso u_aniso (
      .clk(clk),
      .rst_n(rst_n),
      .qd_valid(rq_valid),
      .qd_data({smp_ctx, tex_ctx, context_error, rq_data}),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(cube_pop),
      .qa_valid(qa_valid),
      .qa_data(qa_data)
  );

endmodule
