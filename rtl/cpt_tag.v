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
    fw_group,
    fw_half,
    fw_row,
    fw_data,
    // control
    inv_texel,
    err_fill
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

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
  output [511:0] line_pend;
  output [511:0] line_err;
  // reference release, per lane and tag bank at lane * 8 + tbank
  input [31:0] rel_valid;
  input [191:0] rel_setway;
  // fill requests
  output fr_valid;
  input fr_ready;
  output [6:0] fr_id;
  output [33:0] fr_line;
  // fill beats
  input fb_valid;
  input [6:0] fb_id;
  input [255:0] fb_data;
  input fb_err;
  input fb_last;
  // data bank write
  output fw_valid;
  output fw_group;
  output fw_half;
  output [7:0] fw_row;
  output [255:0] fw_data;
  // control
  input inv_texel;
  output err_fill;

  assign ps_ready = 0;
  assign pd_valid = 0;
  assign pd_data = 0;
  assign line_pend = 0;
  assign line_err = 0;
  assign fr_valid = 0;
  assign fr_id = 0;
  assign fr_line = 0;
  assign fw_valid = 0;
  assign fw_group = 0;
  assign fw_half = 0;
  assign fw_row = 0;
  assign fw_data = 0;
  assign err_fill = 0;

endmodule
