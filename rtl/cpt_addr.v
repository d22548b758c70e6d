module cpt_addr (
    clk,
    rst_n,
    pc_valid,
    pc_data,
    pq_credit,
    // pass queue head
    ps_valid,
    ps_data,
    ps_ready
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input pc_valid;
  input [PC_W-1:0] pc_data;
  output pq_credit;
  // pass queue head
  output ps_valid;
  output [PS_W-1:0] ps_data;
  input ps_ready;

  assign pq_credit = 0;
  assign ps_valid = 0;
  assign ps_data = 0;

endmodule
