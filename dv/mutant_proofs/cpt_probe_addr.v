module cpt_probe_addr (
    clk,
    rst_n,
    qa_valid,
    qa_data,
    qq_credit,
    ps_valid,
    ps_data,
    ps_ready
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  input clk;
  input rst_n;
  input qa_valid;
  input [QA_W-1:0] qa_data;
  output qq_credit;
  output ps_valid;
  output [PS_W-1:0] ps_data;
  input ps_ready;

  wire pc_valid;
  wire [PC_W-1:0] pc_data;
  wire pq_credit;

  cpt_probe u_probe (
      .clk(clk),
      .rst_n(rst_n),
      .qa_valid(qa_valid),
      .qa_data(qa_data),
      .qq_credit(qq_credit),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pq_credit(pq_credit)
  );

  cpt_addr u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pq_credit(pq_credit),
      .ps_valid(ps_valid),
      .ps_data(ps_data),
      .ps_ready(ps_ready)
  );

endmodule
