module cpt_probe (
    clk,
    rst_n,
    // quad queue write
    qa_valid,
    qa_data,
    qq_credit,
    // to cpt_addr
    pc_valid,
    pc_data,
    pq_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // quad queue write
  input qa_valid;
  input [QA_W-1:0] qa_data;
  output qq_credit;
  // to cpt_addr
  output pc_valid;
  output [PC_W-1:0] pc_data;
  input pq_credit;

  assign qq_credit = 0;
  assign pc_valid = 0;
  assign pc_data = 0;

endmodule
