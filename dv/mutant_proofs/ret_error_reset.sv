module ret_error_reset (
    clk,
    rst_n,
    rs_valid,
    rs_data,
    resp_ready,
    tag_rd_data,
    slot_head
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input rs_valid;
  input [RS_W-1:0] rs_data;
  input resp_ready;
  input [CPT_TAG_W-1:0] tag_rd_data;
  input [CPT_SLOT_W-1:0] slot_head;

  wire gold_ret_credit;
  wire gold_resp_valid;
  wire [CPT_RESP_DATA_W-1:0] gold_resp_data;
  wire [CPT_TAG_W-1:0] gold_resp_tag;
  wire gold_resp_error;
  wire [CPT_SLOT_W-1:0] gold_tag_rd_slot;
  wire gold_slot_free;
  wire gate_ret_credit;
  wire gate_resp_valid;
  wire [CPT_RESP_DATA_W-1:0] gate_resp_data;
  wire [CPT_TAG_W-1:0] gate_resp_tag;
  wire gate_resp_error;
  wire [CPT_SLOT_W-1:0] gate_tag_rd_slot;
  wire gate_slot_free;

  cpt_ret gold (
      .clk(clk),
      .rst_n(rst_n),
      .rs_valid(rs_valid),
      .rs_data(rs_data),
      .ret_credit(gold_ret_credit),
      .resp_valid(gold_resp_valid),
      .resp_ready(resp_ready),
      .resp_data(gold_resp_data),
      .resp_tag(gold_resp_tag),
      .resp_error(gold_resp_error),
      .tag_rd_slot(gold_tag_rd_slot),
      .tag_rd_data(tag_rd_data),
      .slot_free(gold_slot_free),
      .slot_head(slot_head)
  );

  gate_cpt_ret gate (
      .clk(clk),
      .rst_n(rst_n),
      .rs_valid(rs_valid),
      .rs_data(rs_data),
      .ret_credit(gate_ret_credit),
      .resp_valid(gate_resp_valid),
      .resp_ready(resp_ready),
      .resp_data(gate_resp_data),
      .resp_tag(gate_resp_tag),
      .resp_error(gate_resp_error),
      .tag_rd_slot(gate_tag_rd_slot),
      .tag_rd_data(tag_rd_data),
      .slot_free(gate_slot_free),
      .slot_head(slot_head)
  );

  // both copies start from one common state, reset included
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // the return queues of both copies hold the same quads, so the macros read back one free
  // value (the script cuts them)
  always @(*) begin
    assume (gold.u_retq.u_ram.rd_data == gate.u_retq.u_ram.rd_data);
  end

  wire same_queue =
      gold.u_retq.wr_ptr_q == gate.u_retq.wr_ptr_q &&
      gold.u_retq.rd_ptr_q == gate.u_retq.rd_ptr_q &&
      gold.u_retq.ram_count_q == gate.u_retq.ram_count_q &&
      gold.u_retq.rd_pending_q == gate.u_retq.rd_pending_q &&
      gold.u_retq.head_count_q == gate.u_retq.head_count_q &&
      gold.u_retq.head_a_q == gate.u_retq.head_a_q &&
      gold.u_retq.head_b_q == gate.u_retq.head_b_q &&
      gold.u_retq.wr_en_q == gate.u_retq.wr_en_q &&
      gold.u_retq.wr_addr_q == gate.u_retq.wr_addr_q &&
      gold.u_retq.wr_data_q == gate.u_retq.wr_data_q &&
      gold.u_retq.fwd_sel_q == gate.u_retq.fwd_sel_q &&
      gold.u_retq.fwd_data_q == gate.u_retq.fwd_data_q &&
      gold.u_retq.rd_en_q == gate.u_retq.rd_en_q;
  // the error bit may differ only while no response is offered
  wire same_response =
      gold.resp_valid_q == gate.resp_valid_q &&
      gold.resp_tag_q == gate.resp_tag_q &&
      gold.resp_data_q == gate.resp_data_q &&
      (gold.resp_error_q == gate.resp_error_q || !gold.resp_valid_q);

  always @(*) begin
    if (first) begin
      assume (same_queue);
      assume (same_response);
    end
    assert (same_queue);
    assert (same_response);

    // the response port, with resp_error read only while resp_valid is high
    assert (gold_resp_valid == gate_resp_valid);
    assert (gold_resp_data == gate_resp_data);
    assert (gold_resp_tag == gate_resp_tag);
    assert (!gold_resp_valid || gold_resp_error == gate_resp_error);
    assert (gold_ret_credit == gate_ret_credit);
    assert (gold_tag_rd_slot == gate_tag_rd_slot);
    assert (gold_slot_free == gate_slot_free);
  end

endmodule
