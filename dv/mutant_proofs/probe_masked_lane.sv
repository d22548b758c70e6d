module probe_masked_lane (
    clk,
    rst_n,
    qa_valid,
    qa_data,
    pq_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input qa_valid;
  input [QA_W-1:0] qa_data;
  input pq_credit;

  wire gold_qq_credit;
  wire gold_pc_valid;
  wire [PC_W-1:0] gold_pc_data;
  wire gate_qq_credit;
  wire gate_pc_valid;
  wire [PC_W-1:0] gate_pc_data;

  cpt_probe gold (
      .clk(clk),
      .rst_n(rst_n),
      .qa_valid(qa_valid),
      .qa_data(qa_data),
      .qq_credit(gold_qq_credit),
      .pc_valid(gold_pc_valid),
      .pc_data(gold_pc_data),
      .pq_credit(pq_credit)
  );

  gate_cpt_probe gate (
      .clk(clk),
      .rst_n(rst_n),
      .qa_valid(qa_valid),
      .qa_data(qa_data),
      .qq_credit(gate_qq_credit),
      .pc_valid(gate_pc_valid),
      .pc_data(gate_pc_data),
      .pq_credit(pq_credit)
  );

  // both copies start from one common state
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // a probe cycle may differ only in the positions of the lanes that its mask clears
  function automatic masked_only;
    input [PC_W-1:0] first_cycle;
    input [PC_W-1:0] second_cycle;
    reg [PC_W-1:0] difference;
    integer lane;
    begin
      difference = first_cycle ^ second_cycle;
      for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin
        if (!first_cycle[PC_LMASK_LSB+lane]) begin
          difference[PC_U_LSB+lane*32+:32] = 32'd0;
          difference[PC_V_LSB+lane*32+:32] = 32'd0;
        end
      end
      masked_only = (difference == {PC_W{1'b0}});
    end
  endfunction

  // the queues of both copies hold the same quads, so the macros read back one free value
  // (the script cuts them)
  always @(*) begin
    assume (gold.u_queue.u_ram.rd_data == gate.u_queue.u_ram.rd_data);
  end

  wire same_queue =
      gold.u_queue.wr_ptr_q == gate.u_queue.wr_ptr_q &&
      gold.u_queue.rd_ptr_q == gate.u_queue.rd_ptr_q &&
      gold.u_queue.ram_count_q == gate.u_queue.ram_count_q &&
      gold.u_queue.rd_pending_q == gate.u_queue.rd_pending_q &&
      gold.u_queue.head_count_q == gate.u_queue.head_count_q &&
      gold.u_queue.head_a_q == gate.u_queue.head_a_q &&
      gold.u_queue.head_b_q == gate.u_queue.head_b_q &&
      gold.u_queue.wr_en_q == gate.u_queue.wr_en_q &&
      gold.u_queue.wr_addr_q == gate.u_queue.wr_addr_q &&
      gold.u_queue.wr_data_q == gate.u_queue.wr_data_q &&
      gold.u_queue.fwd_sel_q == gate.u_queue.fwd_sel_q &&
      gold.u_queue.fwd_data_q == gate.u_queue.fwd_data_q &&
      gold.u_queue.rd_en_q == gate.u_queue.rd_en_q;
  wire same_sequence =
      gold.seq_index_q == gate.seq_index_q &&
      gold.credits_q == gate.credits_q &&
      gold.qq_credit_q == gate.qq_credit_q &&
      gold.issue_valid_q == gate.issue_valid_q &&
      gold.issue_head_q == gate.issue_head_q &&
      gold.issue_tail_q == gate.issue_tail_q &&
      gold.pc_valid_q == gate.pc_valid_q;

  always @(*) begin
    if (first) begin
      assume (same_queue);
      assume (same_sequence);
      assume (masked_only(gold.pc_data_q, gate.pc_data_q));
    end
    assert (same_queue);
    assert (same_sequence);
    assert (masked_only(gold.pc_data_q, gate.pc_data_q));
  end

  // the position adders of a lane differ only while the issued cycle masks that lane
  `define SAME_POS(unit) \
      gold.g_lane[lane].unit.big_mant_q == gate.g_lane[lane].unit.big_mant_q && \
      gold.g_lane[lane].unit.small_aligned_q == gate.g_lane[lane].unit.small_aligned_q && \
      gold.g_lane[lane].unit.big_exp_q == gate.g_lane[lane].unit.big_exp_q && \
      gold.g_lane[lane].unit.big_sign_q == gate.g_lane[lane].unit.big_sign_q && \
      gold.g_lane[lane].unit.subtract_q == gate.g_lane[lane].unit.subtract_q && \
      gold.g_lane[lane].unit.pass_q == gate.g_lane[lane].unit.pass_q && \
      gold.g_lane[lane].unit.nan_q == gate.g_lane[lane].unit.nan_q && \
      gold.g_lane[lane].unit.inf_q == gate.g_lane[lane].unit.inf_q && \
      gold.g_lane[lane].unit.inf_sign_q == gate.g_lane[lane].unit.inf_sign_q && \
      gold.g_lane[lane].unit.centre_q == gate.g_lane[lane].unit.centre_q

  genvar lane;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      wire same_position = !gold.issue_head_q[PC_LMASK_LSB+lane] ||
          (`SAME_POS(u_pos_u) && `SAME_POS(u_pos_v));

      always @(*) begin
        if (first) assume (same_position);
        assert (same_position);
      end
    end
  endgenerate

  // what cpt_addr reads
  always @(*) begin
    assert (gold_qq_credit == gate_qq_credit);
    assert (gold_pc_valid == gate_pc_valid);
    assert (masked_only(gold_pc_data, gate_pc_data));
  end

endmodule
