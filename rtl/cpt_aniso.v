module cpt_aniso (
    clk,
    rst_n,
    qd_valid,
    qd_data,
    reg_param,
    qa_valid,
    qa_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input qd_valid;
  input [QD_W-1:0] qd_data;
  input [127:0] reg_param;
  output qa_valid;
  output [QA_W-1:0] qa_data;

  assign qa_valid = 0;
  assign qa_data = 0;

endmodule
