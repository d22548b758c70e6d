module fill_row_reset (
    clk,
    rst_n,
    al_valid,
    al_row,
    al_line,
    al_eclass,
    fr_ready,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last
);

  `include "cpt_defs.vh"

  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  localparam ROW_W = CPT_TBANK_W + CPT_SETWAY_W;

  input clk;
  input rst_n;
  input [SLOTS-1:0] al_valid;
  input [SLOTS*ROW_W-1:0] al_row;
  input [SLOTS*CPT_LINE_ADDR_W-1:0] al_line;
  input [CPT_ECLASS_W-1:0] al_eclass;
  input fr_ready;
  input fb_valid;
  input [CPT_AXI_ID_W-1:0] fb_id;
  input [CPT_AXI_DATA_W-1:0] fb_data;
  input fb_err;
  input fb_last;

  // outputs of both copies, in port order
  `define FILL_OUTPUTS(copy) \
      wire [SLOTS-1:0] copy``_trk_free; \
      wire copy``_fr_valid; \
      wire [CPT_TRK_W-1:0] copy``_fr_id; \
      wire [CPT_LINE_ADDR_W-1:0] copy``_fr_line; \
      wire copy``_fw_valid; \
      wire [CPT_TBANK_W-1:0] copy``_fw_tbank; \
      wire [CPT_SETWAY_W-1:0] copy``_fw_setway; \
      wire copy``_fw_beat; \
      wire [CPT_ECLASS_W-1:0] copy``_fw_eclass; \
      wire [CPT_AXI_DATA_W-1:0] copy``_fw_data; \
      wire copy``_cmp_valid; \
      wire [ROW_W-1:0] copy``_cmp_row; \
      wire copy``_cmp_err; \
      wire copy``_err_fill;

  `FILL_OUTPUTS(gold)
  `FILL_OUTPUTS(gate)

  `define FILL_PORTS(copy) \
      .clk(clk), \
      .rst_n(rst_n), \
      .al_valid(al_valid), \
      .al_row(al_row), \
      .al_line(al_line), \
      .al_eclass(al_eclass), \
      .trk_free(copy``_trk_free), \
      .fr_valid(copy``_fr_valid), \
      .fr_ready(fr_ready), \
      .fr_id(copy``_fr_id), \
      .fr_line(copy``_fr_line), \
      .fb_valid(fb_valid), \
      .fb_id(fb_id), \
      .fb_data(fb_data), \
      .fb_err(fb_err), \
      .fb_last(fb_last), \
      .fw_valid(copy``_fw_valid), \
      .fw_tbank(copy``_fw_tbank), \
      .fw_setway(copy``_fw_setway), \
      .fw_beat(copy``_fw_beat), \
      .fw_eclass(copy``_fw_eclass), \
      .fw_data(copy``_fw_data), \
      .cmp_valid(copy``_cmp_valid), \
      .cmp_row(copy``_cmp_row), \
      .cmp_err(copy``_cmp_err), \
      .err_fill(copy``_err_fill)

  cpt_tag_fill gold (`FILL_PORTS(gold));

  gate_cpt_tag_fill gate (`FILL_PORTS(gate));

  // both copies start from one common state, reset included
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  wire same_trackers =
      gold.tag_busy_q == gate.tag_busy_q &&
      gold.tag_wait_q == gate.tag_wait_q &&
      gold.tag_terr_q == gate.tag_terr_q &&
      gold.tag_row_q == gate.tag_row_q &&
      gold.tag_line_q == gate.tag_line_q &&
      gold.tag_eclass_q == gate.tag_eclass_q &&
      gold.tag_cand_q == gate.tag_cand_q &&
      gold.tag_cand_any_q == gate.tag_cand_any_q &&
      gold.tag_fr_valid_q == gate.tag_fr_valid_q &&
      gold.tag_fr_id_q == gate.tag_fr_id_q &&
      gold.tag_fr_line_q == gate.tag_fr_line_q &&
      gold.tag_rr_mask_q == gate.tag_rr_mask_q &&
      gold.tag_err_fill_q == gate.tag_err_fill_q;
  // the row of the registered beat may differ only while no beat is held
  wire same_beat =
      gold.tag_bw_valid_q == gate.tag_bw_valid_q &&
      gold.tag_bw_id_q == gate.tag_bw_id_q &&
      gold.tag_bw_last_q == gate.tag_bw_last_q &&
      gold.tag_bw_err_q == gate.tag_bw_err_q &&
      gold.tag_bw_eclass_q == gate.tag_bw_eclass_q &&
      gold.tag_bw_data_q == gate.tag_bw_data_q &&
      (gold.tag_bw_row_q == gate.tag_bw_row_q || !gold.tag_bw_valid_q) &&
      // a held beat names a tracker, so its error lookup stays inside the table
      (gold.tag_bw_id_q < CPT_TRACKERS || !gold.tag_bw_valid_q);

  always @(*) begin
    if (first) begin
      assume (same_trackers);
      assume (same_beat);
    end
    assert (same_trackers);
    assert (same_beat);

    // the bank write row is read only while fw_valid is high, the completion row and error
    // only while cmp_valid is high
    assert (gold_trk_free == gate_trk_free);
    assert (gold_fr_valid == gate_fr_valid);
    assert (gold_fr_id == gate_fr_id);
    assert (gold_fr_line == gate_fr_line);
    assert (gold_fw_valid == gate_fw_valid);
    assert (!gold_fw_valid || (gold_fw_tbank == gate_fw_tbank && gold_fw_setway == gate_fw_setway));
    assert (gold_fw_beat == gate_fw_beat);
    assert (gold_fw_eclass == gate_fw_eclass);
    assert (gold_fw_data == gate_fw_data);
    assert (gold_cmp_valid == gate_cmp_valid);
    assert (!gold_cmp_valid || gold_cmp_row == gate_cmp_row);
    assert (!gold_cmp_valid || gold_cmp_err == gate_cmp_err);
    assert (gold_err_fill == gate_err_fill);
  end

endmodule
