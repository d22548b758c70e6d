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
    dd_valid,
    dd_kind,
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
  output [39:0] dr_addr;
  output dr_kind;
  input dd_valid;
  input dd_kind;
  input [255:0] dd_data;
  input dd_last;
  input dd_err;
  // registers
  input [31:0] reg_tex_base;
  input [31:0] reg_smp_base;
  input inv_tex;
  input inv_smp;
  output err_tex_read;
  output err_smp_read;
  output err_tex_bad;
  output err_smp_bad;

  assign rq_credit = 0;
  assign qd_valid = 0;
  assign qd_data = 0;
  assign dr_valid = 0;
  assign dr_addr = 0;
  assign dr_kind = 0;
  assign err_tex_read = 0;
  assign err_smp_read = 0;
  assign err_tex_bad = 0;
  assign err_smp_bad = 0;

endmodule
