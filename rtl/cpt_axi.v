module cpt_axi (
    clk,
    rst_n,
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
    // fills
    fr_valid,
    fr_ready,
    fr_id,
    fr_line,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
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
    s_apb_pslverr,
    // register outputs
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp,
    inv_texel,
    reg_param,
    // status and error events
    slots_used,
    err_tex_read,
    err_smp_read,
    err_tex_bad,
    err_smp_bad,
    err_fill
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // axi4 read master
  output [6:0] m_axi_arid;
  output [39:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [6:0] m_axi_rid;
  input [255:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;
  // descriptor reads
  input dr_valid;
  output dr_ready;
  input [39:0] dr_addr;
  input dr_kind;
  output dd_valid;
  output dd_kind;
  output [255:0] dd_data;
  output dd_last;
  output dd_err;
  // fills
  input fr_valid;
  output fr_ready;
  input [6:0] fr_id;
  input [33:0] fr_line;
  output fb_valid;
  output [6:0] fb_id;
  output [255:0] fb_data;
  output fb_err;
  output fb_last;
  // apb4 slave
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [11:0] s_apb_paddr;
  input [31:0] s_apb_pwdata;
  input [3:0] s_apb_pstrb;
  input [2:0] s_apb_pprot;
  output [31:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;
  // register outputs
  output [31:0] reg_tex_base;
  output [31:0] reg_smp_base;
  output inv_tex;
  output inv_smp;
  output inv_texel;
  output [127:0] reg_param;
  // status and error events
  input [7:0] slots_used;
  input err_tex_read;
  input err_smp_read;
  input err_tex_bad;
  input err_smp_bad;
  input err_fill;

  assign m_axi_arid = 0;
  assign m_axi_araddr = 0;
  assign m_axi_arlen = 0;
  assign m_axi_arsize = 0;
  assign m_axi_arburst = 0;
  assign m_axi_arlock = 0;
  assign m_axi_arcache = 0;
  assign m_axi_arprot = 0;
  assign m_axi_arvalid = 0;
  assign m_axi_rready = 0;
  assign dr_ready = 0;
  assign dd_valid = 0;
  assign dd_kind = 0;
  assign dd_data = 0;
  assign dd_last = 0;
  assign dd_err = 0;
  assign fr_ready = 0;
  assign fb_valid = 0;
  assign fb_id = 0;
  assign fb_data = 0;
  assign fb_err = 0;
  assign fb_last = 0;
  assign s_apb_prdata = 0;
  assign s_apb_pready = 0;
  assign s_apb_pslverr = 0;
  assign reg_tex_base = 0;
  assign reg_smp_base = 0;
  assign inv_tex = 0;
  assign inv_smp = 0;
  assign inv_texel = 0;
  assign reg_param = 0;

endmodule
