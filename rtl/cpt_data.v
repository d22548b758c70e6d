module cpt_data (
    clk,
    rst_n,
    // pending queue write
    pd_valid,
    pd_data,
    pd_credit,
    line_pend,
    line_err,
    // reference release
    rel_valid,
    rel_setway,
    // fill write
    fw_valid,
    fw_group,
    fw_half,
    fw_row,
    fw_data,
    // to cpt_fmt
    tx_valid,
    tx_data,
    ret_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // pending queue write
  input pd_valid;
  input [PD_W-1:0] pd_data;
  output pd_credit;
  input [511:0] line_pend;
  input [511:0] line_err;
  // reference release
  output [31:0] rel_valid;
  output [191:0] rel_setway;
  // fill write
  input fw_valid;
  input fw_group;
  input fw_half;
  input [7:0] fw_row;
  input [255:0] fw_data;
  // to cpt_fmt
  output tx_valid;
  output [TX_W-1:0] tx_data;
  input ret_credit;

  assign pd_credit = 0;
  assign rel_valid = 0;
  assign rel_setway = 0;
  assign tx_valid = 0;
  assign tx_data = 0;

endmodule
