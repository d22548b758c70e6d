module fill_valid_reset (
    clk,
    rst_n,
    pd_valid,
    pd_data,
    line_pend,
    line_err,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    fw_data,
    ret_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam LINES = CPT_PASS_LINES;
  localparam SLICES = 3;
  localparam PARITIES = 2;

  input clk;
  input rst_n;
  input pd_valid;
  input [PD_W-1:0] pd_data;
  input [CPT_LINES-1:0] line_pend;
  input [CPT_LINES-1:0] line_err;
  input fw_valid;
  input [CPT_TBANK_W-1:0] fw_tbank;
  input [CPT_SETWAY_W-1:0] fw_setway;
  input fw_beat;
  input [CPT_ECLASS_W-1:0] fw_eclass;
  input [CPT_AXI_DATA_W-1:0] fw_data;
  input ret_credit;

  // outputs of both copies, in port order
  `define DATA_OUTPUTS(copy) \
      wire copy``_pd_credit; \
      wire [LINES-1:0] copy``_rel_valid; \
      wire [LINES*CPT_SETWAY_W-1:0] copy``_rel_setway; \
      wire copy``_tx_valid; \
      wire [TX_W-1:0] copy``_tx_data;

  `DATA_OUTPUTS(gold)
  `DATA_OUTPUTS(gate)

  `define DATA_PORTS(copy) \
      .clk(clk), \
      .rst_n(rst_n), \
      .pd_valid(pd_valid), \
      .pd_data(pd_data), \
      .pd_credit(copy``_pd_credit), \
      .line_pend(line_pend), \
      .line_err(line_err), \
      .rel_valid(copy``_rel_valid), \
      .rel_setway(copy``_rel_setway), \
      .fw_valid(fw_valid), \
      .fw_tbank(fw_tbank), \
      .fw_setway(fw_setway), \
      .fw_beat(fw_beat), \
      .fw_eclass(fw_eclass), \
      .fw_data(fw_data), \
      .tx_valid(copy``_tx_valid), \
      .tx_data(copy``_tx_data), \
      .ret_credit(ret_credit)

  cpt_data gold (`DATA_PORTS(gold));

  gate_cpt_data gate (`DATA_PORTS(gate));

  // both copies start from one common state, reset included
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // both copies write the same words at the same addresses of the pending queue and of every
  // data bank column, so their macros read back one free value each (the script cuts them)
  always @(*) begin
    assume (gold.data_row_s1 == gate.data_row_s1);
  end

  // the pending queue
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire same_slice =
          gold.u_pend.g_slice[slice].u_fifo.wr_ptr_q == gate.u_pend.g_slice[slice].u_fifo.wr_ptr_q &&
          gold.u_pend.g_slice[slice].u_fifo.rd_ptr_q == gate.u_pend.g_slice[slice].u_fifo.rd_ptr_q &&
          gold.u_pend.g_slice[slice].u_fifo.ram_count_q == gate.u_pend.g_slice[slice].u_fifo.ram_count_q &&
          gold.u_pend.g_slice[slice].u_fifo.rd_pending_q == gate.u_pend.g_slice[slice].u_fifo.rd_pending_q &&
          gold.u_pend.g_slice[slice].u_fifo.head_count_q == gate.u_pend.g_slice[slice].u_fifo.head_count_q &&
          gold.u_pend.g_slice[slice].u_fifo.head_a_q == gate.u_pend.g_slice[slice].u_fifo.head_a_q &&
          gold.u_pend.g_slice[slice].u_fifo.head_b_q == gate.u_pend.g_slice[slice].u_fifo.head_b_q &&
          gold.u_pend.g_slice[slice].u_fifo.wr_en_q == gate.u_pend.g_slice[slice].u_fifo.wr_en_q &&
          gold.u_pend.g_slice[slice].u_fifo.wr_addr_q == gate.u_pend.g_slice[slice].u_fifo.wr_addr_q &&
          gold.u_pend.g_slice[slice].u_fifo.wr_data_q == gate.u_pend.g_slice[slice].u_fifo.wr_data_q &&
          gold.u_pend.g_slice[slice].u_fifo.fwd_sel_q == gate.u_pend.g_slice[slice].u_fifo.fwd_sel_q &&
          gold.u_pend.g_slice[slice].u_fifo.fwd_data_q == gate.u_pend.g_slice[slice].u_fifo.fwd_data_q &&
          gold.u_pend.g_slice[slice].u_fifo.rd_en_q == gate.u_pend.g_slice[slice].u_fifo.rd_en_q;

      always @(*) begin
        assume (gold.u_pend.g_slice[slice].u_fifo.u_ram.rd_data ==
                gate.u_pend.g_slice[slice].u_fifo.u_ram.rd_data);
        if (first) assume (same_slice);
        assert (same_slice);
      end
    end
  endgenerate

  // the fill write stage of every bank
  genvar tbank;
  genvar parity;
  generate
    for (tbank = 0; tbank < CPT_TBANKS; tbank = tbank + 1) begin : g_tbank
      for (parity = 0; parity < PARITIES; parity = parity + 1) begin : g_parity
        wire same_bank =
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_cols_q ==
                gate.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_cols_q &&
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_setway_q ==
                gate.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_setway_q &&
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_row_q ==
                gate.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_row_q;

        always @(*) begin
          if (first) assume (same_bank);
          assert (same_bank);
        end
      end
    end
  endgenerate

  // the held fill line may differ only while the head of the pending queue is empty, which
  // is so while the reset is active and in the first cycle after it
  wire head_empty = gold.u_pend.g_slice[0].u_fifo.head_count_q == 2'd0;
  wire same_fill = gold.data_fill_valid_s1_q == gate.data_fill_valid_s1_q || head_empty;

  wire same_stages =
      gold.data_fill_tbank_s1_q == gate.data_fill_tbank_s1_q &&
      gold.data_fill_setway_s1_q == gate.data_fill_setway_s1_q &&
      gold.data_ret_credits_q == gate.data_ret_credits_q &&
      gold.data_pd_credit_q == gate.data_pd_credit_q &&
      gold.data_valid_s1_q == gate.data_valid_s1_q &&
      gold.data_slot_s1_q == gate.data_slot_s1_q &&
      gold.data_err_s1_q == gate.data_err_s1_q &&
      gold.data_qlast_s1_q == gate.data_qlast_s1_q &&
      gold.data_class_s1_q == gate.data_class_s1_q &&
      gold.data_rel_s1_q == gate.data_rel_s1_q &&
      gold.data_line_setway_s1_q == gate.data_line_setway_s1_q &&
      gold.data_tex_s1_q == gate.data_tex_s1_q &&
      gold.data_fine_group_s1_q == gate.data_fine_group_s1_q &&
      gold.data_sb_s1_q == gate.data_sb_s1_q;

  always @(*) begin
    if (first) begin
      assume (same_fill);
      assume (same_stages);
    end
    assert (same_fill);
    assert (same_stages);

    // every output, in every cycle
    assert (gold_pd_credit == gate_pd_credit);
    assert (gold_rel_valid == gate_rel_valid);
    assert (gold_rel_setway == gate_rel_setway);
    assert (gold_tx_valid == gate_tx_valid);
    assert (gold_tx_data == gate_tx_data);
  end

endmodule
