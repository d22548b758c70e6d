module cpt_top (
    clk,
    rst_n,
    // request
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
    // response
    resp_valid,
    resp_ready,
    resp_data,
    resp_tag,
    resp_error,
    // axi4 read master
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    // apb4 slave
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // request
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
  // response
  output resp_valid;
  input resp_ready;
  output [CPT_RESP_DATA_W-1:0] resp_data;
  output [CPT_TAG_W-1:0] resp_tag;
  output resp_error;
  // axi4 read master
  output [CPT_AXI_ID_W-1:0] m_axi_arid;
  output [CPT_AXI_ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [CPT_AXI_ID_W-1:0] m_axi_rid;
  input [CPT_AXI_DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;
  // apb4 slave
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [CPT_APB_ADDR_W-1:0] s_apb_paddr;
  input [CPT_APB_DATA_W-1:0] s_apb_pwdata;
  input [3:0] s_apb_pstrb;
  input [2:0] s_apb_pprot;
  output [CPT_APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;

  wire rst_sync_n;

  wire rq_valid;
  wire [QR_W-1:0] rq_data;
  wire rq_credit;
  wire cr_valid;
  wire [CPT_SLOT_W-1:0] cr_slot;
  wire cr_deriv_explicit;
  wire [CPT_QUAD_FP32_W-1:0] cr_u;
  wire [CPT_QUAD_FP32_W-1:0] cr_v;
  wire [CPT_QUAD_FP32_W-1:0] cr_r;
  wire [CPT_QUAD_FP32_W-1:0] cr_dudx;
  wire [CPT_QUAD_FP32_W-1:0] cr_dvdx;
  wire [CPT_QUAD_FP32_W-1:0] cr_drdx;
  wire [CPT_QUAD_FP32_W-1:0] cr_dudy;
  wire [CPT_QUAD_FP32_W-1:0] cr_dvdy;
  wire [CPT_QUAD_FP32_W-1:0] cr_drdy;
  wire cube_valid;
  wire [QC_W-1:0] cube_data;
  wire cube_pop;

  // cpt_cube picks each lane's face at the request handshake
  wire req_accept = req_valid && req_ready;

  wire [CPT_SLOT_W-1:0] tag_rd_slot;
  wire [CPT_TAG_W-1:0] tag_rd_data;
  wire slot_free;
  wire [CPT_SLOT_W-1:0] slot_head;
  wire [CPT_SLOT_COUNT_W-1:0] slots_used;
  wire qd_valid;
  wire [QD_W-1:0] qd_data;
  wire qq_credit;
  wire dr_valid;
  wire dr_ready;
  wire [CPT_AXI_ADDR_W-1:0] dr_addr;
  wire dr_kind;
  wire [CPT_DESC_SLOT_W-1:0] dr_slot;
  wire dd_valid;
  wire dd_kind;
  wire [CPT_DESC_SLOT_W-1:0] dd_slot;
  wire [CPT_AXI_DATA_W-1:0] dd_data;
  wire dd_last;
  wire dd_err;
  wire [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  wire [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  wire inv_tex;
  wire inv_smp;
  wire err_tex_read;
  wire err_smp_read;
  wire err_tex_bad;
  wire err_smp_bad;
  wire [CPT_PARAMS_W-1:0] reg_param;
  wire qa_valid;
  wire [QA_W-1:0] qa_data;
  wire pc_valid;
  wire [PC_W-1:0] pc_data;
  wire pq_credit;
  wire ps_valid;
  wire [PS_W-1:0] ps_data;
  wire ps_ready;
  wire pd_valid;
  wire [PD_W-1:0] pd_data;
  wire pd_credit;
  wire [CPT_LINES-1:0] line_pend;
  wire [CPT_LINES-1:0] line_err;
  wire [CPT_PASS_LINES-1:0] rel_valid;
  wire [CPT_PASS_LINES*CPT_SETWAY_W-1:0] rel_setway;
  wire fr_valid;
  wire fr_ready;
  wire [CPT_TRK_W-1:0] fr_id;
  wire [CPT_LINE_ADDR_W-1:0] fr_line;
  wire fb_valid;
  wire [CPT_AXI_ID_W-1:0] fb_id;
  wire [CPT_AXI_DATA_W-1:0] fb_data;
  wire fb_err;
  wire fb_last;
  wire fw_valid;
  wire [CPT_TBANK_W-1:0] fw_tbank;
  wire [CPT_SETWAY_W-1:0] fw_setway;
  wire fw_beat;
  wire [CPT_ECLASS_W-1:0] fw_eclass;
  wire [CPT_AXI_DATA_W-1:0] fw_data;
  wire inv_texel;
  wire err_fill;
  wire tx_valid;
  wire [TX_W-1:0] tx_data;
  wire ret_credit;
  wire fi_valid;
  wire [FI_W-1:0] fi_data;
  wire rs_valid;
  wire [RS_W-1:0] rs_data;
  cpt_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  cpt_req u_req (
      .clk(clk),
      .rst_n(rst_sync_n),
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

  cpt_cube u_cube (
      .clk(clk),
      .rst_n(rst_sync_n),
      .req_accept(req_accept),
      .req_u(req_u),
      .req_v(req_v),
      .req_r(req_r),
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
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(cube_pop)
  );

  cpt_desc u_desc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rq_valid(rq_valid),
      .rq_data(rq_data),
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
      .dd_data(dd_data),
      .dd_last(dd_last),
      .dd_err(dd_err),
      .reg_tex_base(reg_tex_base),
      .reg_smp_base(reg_smp_base),
      .inv_tex(inv_tex),
      .inv_smp(inv_smp),
      .err_tex_read(err_tex_read),
      .err_smp_read(err_smp_read),
      .err_tex_bad(err_tex_bad),
      .err_smp_bad(err_smp_bad)
  );

  cpt_aniso u_aniso (
      .clk(clk),
      .rst_n(rst_sync_n),
      .qd_valid(qd_valid),
      .qd_data(qd_data),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(cube_pop),
      .qa_valid(qa_valid),
      .qa_data(qa_data)
  );

  cpt_probe u_probe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .qa_valid(qa_valid),
      .qa_data(qa_data),
      .qq_credit(qq_credit),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pq_credit(pq_credit)
  );

  cpt_addr u_addr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pq_credit(pq_credit),
      .ps_valid(ps_valid),
      .ps_data(ps_data),
      .ps_ready(ps_ready)
  );

  cpt_tag u_tag (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ps_valid(ps_valid),
      .ps_data(ps_data),
      .ps_ready(ps_ready),
      .pd_valid(pd_valid),
      .pd_data(pd_data),
      .pd_credit(pd_credit),
      .line_pend(line_pend),
      .line_err(line_err),
      .rel_valid(rel_valid),
      .rel_setway(rel_setway),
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
      .inv_texel(inv_texel),
      .err_fill(err_fill)
  );

  cpt_data u_data (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pd_valid(pd_valid),
      .pd_data(pd_data),
      .pd_credit(pd_credit),
      .line_pend(line_pend),
      .line_err(line_err),
      .rel_valid(rel_valid),
      .rel_setway(rel_setway),
      .fw_valid(fw_valid),
      .fw_tbank(fw_tbank),
      .fw_setway(fw_setway),
      .fw_beat(fw_beat),
      .fw_eclass(fw_eclass),
      .fw_data(fw_data),
      .tx_valid(tx_valid),
      .tx_data(tx_data),
      .ret_credit(ret_credit)
  );

  cpt_fmt u_fmt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .tx_valid(tx_valid),
      .tx_data(tx_data),
      .fi_valid(fi_valid),
      .fi_data(fi_data)
  );

  cpt_filt u_filt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fi_valid(fi_valid),
      .fi_data(fi_data),
      .rs_valid(rs_valid),
      .rs_data(rs_data)
  );

  cpt_ret u_ret (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rs_valid(rs_valid),
      .rs_data(rs_data),
      .ret_credit(ret_credit),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_data(resp_data),
      .resp_tag(resp_tag),
      .resp_error(resp_error),
      .tag_rd_slot(tag_rd_slot),
      .tag_rd_data(tag_rd_data),
      .slot_free(slot_free),
      .slot_head(slot_head)
  );

  cpt_axi u_axi (
      .clk(clk),
      .rst_n(rst_sync_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .dr_valid(dr_valid),
      .dr_ready(dr_ready),
      .dr_addr(dr_addr),
      .dr_kind(dr_kind),
      .dr_slot(dr_slot),
      .dd_valid(dd_valid),
      .dd_kind(dd_kind),
      .dd_slot(dd_slot),
      .dd_data(dd_data),
      .dd_last(dd_last),
      .dd_err(dd_err),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_id(fr_id),
      .fr_line(fr_line),
      .fb_valid(fb_valid),
      .fb_id(fb_id),
      .fb_data(fb_data),
      .fb_err(fb_err),
      .fb_last(fb_last),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .reg_tex_base(reg_tex_base),
      .reg_smp_base(reg_smp_base),
      .inv_tex(inv_tex),
      .inv_smp(inv_smp),
      .inv_texel(inv_texel),
      .reg_param(reg_param),
      .slots_used(slots_used),
      .err_tex_read(err_tex_read),
      .err_smp_read(err_smp_read),
      .err_tex_bad(err_tex_bad),
      .err_smp_bad(err_smp_bad),
      .err_fill(err_fill)
  );
endmodule
