module cpt_req (
    clk,
    rst_n,
    // request port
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
    // request queue in cpt_desc
    rq_valid,
    rq_data,
    rq_credit,
    // slot table
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head,
    slots_used
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // request port
  input req_valid;
  output req_ready;
  input [127:0] req_u;
  input [127:0] req_v;
  input [127:0] req_r;
  input req_deriv_explicit;
  input [127:0] req_dudx;
  input [127:0] req_dvdx;
  input [127:0] req_drdx;
  input [127:0] req_dudy;
  input [127:0] req_dvdy;
  input [127:0] req_drdy;
  input req_lod_explicit;
  input [15:0] req_lod;
  input [7:0] req_tex;
  input [7:0] req_smp;
  input [127:0] req_ref;
  input [11:0] req_tag;
  // request queue in cpt_desc
  output rq_valid;
  output [QR_W-1:0] rq_data;
  input rq_credit;
  // slot table
  input [7:0] tag_rd_slot;
  output [11:0] tag_rd_data;
  input slot_free;
  output [7:0] slot_head;
  output [7:0] slots_used;

  assign req_ready = 0;
  assign rq_valid = 0;
  assign rq_data = 0;
  assign tag_rd_data = 0;
  assign slot_head = 0;
  assign slots_used = 0;

endmodule
