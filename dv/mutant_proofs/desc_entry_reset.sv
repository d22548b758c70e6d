module desc_entry_reset (
    clk,
    rst_n,
    rq_valid,
    rq_data,
    qq_credit,
    dr_ready,
    dd_valid,
    dd_kind,
    dd_slot,
    dd_data,
    dd_last,
    dd_err,
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam POS_W = $clog2(CPT_RQ_DEPTH) + 1;
  localparam BUF_W = POS_W - 1;

  input clk;
  input rst_n;
  input rq_valid;
  input [QR_W-1:0] rq_data;
  input qq_credit;
  input dr_ready;
  input dd_valid;
  input dd_kind;
  input [CPT_DESC_SLOT_W-1:0] dd_slot;
  input [CPT_AXI_DATA_W-1:0] dd_data;
  input dd_last;
  input dd_err;
  input [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  input [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  input inv_tex;
  input inv_smp;

  // outputs of both copies, in port order
  `define DESC_OUTPUTS(copy) \
      wire copy``_rq_credit; \
      wire copy``_qd_valid; \
      wire [QD_W-1:0] copy``_qd_data; \
      wire copy``_dr_valid; \
      wire [CPT_AXI_ADDR_W-1:0] copy``_dr_addr; \
      wire copy``_dr_kind; \
      wire [CPT_DESC_SLOT_W-1:0] copy``_dr_slot; \
      wire copy``_err_tex_read; \
      wire copy``_err_smp_read; \
      wire copy``_err_tex_bad; \
      wire copy``_err_smp_bad;

  `DESC_OUTPUTS(gold)
  `DESC_OUTPUTS(gate)

  `define DESC_PORTS(copy) \
      .clk(clk), \
      .rst_n(rst_n), \
      .rq_valid(rq_valid), \
      .rq_data(rq_data), \
      .rq_credit(copy``_rq_credit), \
      .qd_valid(copy``_qd_valid), \
      .qd_data(copy``_qd_data), \
      .qq_credit(qq_credit), \
      .dr_valid(copy``_dr_valid), \
      .dr_ready(dr_ready), \
      .dr_addr(copy``_dr_addr), \
      .dr_kind(copy``_dr_kind), \
      .dr_slot(copy``_dr_slot), \
      .dd_valid(dd_valid), \
      .dd_kind(dd_kind), \
      .dd_slot(dd_slot), \
      .dd_data(dd_data), \
      .dd_last(dd_last), \
      .dd_err(dd_err), \
      .reg_tex_base(reg_tex_base), \
      .reg_smp_base(reg_smp_base), \
      .inv_tex(inv_tex), \
      .inv_smp(inv_smp), \
      .err_tex_read(copy``_err_tex_read), \
      .err_smp_read(copy``_err_smp_read), \
      .err_tex_bad(copy``_err_tex_bad), \
      .err_smp_bad(copy``_err_smp_bad)

  cpt_desc gold (`DESC_PORTS(gold));

  gate_cpt_desc gate (`DESC_PORTS(gate));

  // both copies start from one common state, reset included
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // the request queues and descriptor rows of both copies hold the same words, so their
  // macros read back one free value each (the script cuts them)
  always @(*) begin
    assume (gold.u_rq.g_slice[0].u_fifo.u_ram.rd_data == gate.u_rq.g_slice[0].u_fifo.u_ram.rd_data);
    assume (gold.u_rq.g_slice[1].u_fifo.u_ram.rd_data == gate.u_rq.g_slice[1].u_fifo.u_ram.rd_data);
    assume (gold.u_rq.g_slice[2].u_fifo.u_ram.rd_data == gate.u_rq.g_slice[2].u_fifo.u_ram.rd_data);
    assume (gold.u_tex.g_beat[0].u_ram.rd_data == gate.u_tex.g_beat[0].u_ram.rd_data);
    assume (gold.u_tex.g_beat[1].u_ram.rd_data == gate.u_tex.g_beat[1].u_ram.rd_data);
    assume (gold.u_smp.g_beat[0].u_ram.rd_data == gate.u_smp.g_beat[0].u_ram.rd_data);
  end

  // the request queue
  genvar slice;
  generate
    for (slice = 0; slice < 3; slice = slice + 1) begin : g_slice
      wire same_slice =
          gold.u_rq.g_slice[slice].u_fifo.wr_ptr_q == gate.u_rq.g_slice[slice].u_fifo.wr_ptr_q &&
          gold.u_rq.g_slice[slice].u_fifo.rd_ptr_q == gate.u_rq.g_slice[slice].u_fifo.rd_ptr_q &&
          gold.u_rq.g_slice[slice].u_fifo.ram_count_q == gate.u_rq.g_slice[slice].u_fifo.ram_count_q &&
          gold.u_rq.g_slice[slice].u_fifo.rd_pending_q == gate.u_rq.g_slice[slice].u_fifo.rd_pending_q &&
          gold.u_rq.g_slice[slice].u_fifo.head_count_q == gate.u_rq.g_slice[slice].u_fifo.head_count_q &&
          gold.u_rq.g_slice[slice].u_fifo.head_a_q == gate.u_rq.g_slice[slice].u_fifo.head_a_q &&
          gold.u_rq.g_slice[slice].u_fifo.head_b_q == gate.u_rq.g_slice[slice].u_fifo.head_b_q &&
          gold.u_rq.g_slice[slice].u_fifo.wr_en_q == gate.u_rq.g_slice[slice].u_fifo.wr_en_q &&
          gold.u_rq.g_slice[slice].u_fifo.wr_addr_q == gate.u_rq.g_slice[slice].u_fifo.wr_addr_q &&
          gold.u_rq.g_slice[slice].u_fifo.wr_data_q == gate.u_rq.g_slice[slice].u_fifo.wr_data_q &&
          gold.u_rq.g_slice[slice].u_fifo.fwd_sel_q == gate.u_rq.g_slice[slice].u_fifo.fwd_sel_q &&
          gold.u_rq.g_slice[slice].u_fifo.fwd_data_q == gate.u_rq.g_slice[slice].u_fifo.fwd_data_q &&
          gold.u_rq.g_slice[slice].u_fifo.rd_en_q == gate.u_rq.g_slice[slice].u_fifo.rd_en_q;

      always @(*) begin
        if (first) assume (same_slice);
        assert (same_slice);
      end
    end
  endgenerate

  // look-up positions and results
  wire same_positions =
      gold.wr_pos_q == gate.wr_pos_q &&
      gold.commit_pos_q == gate.commit_pos_q &&
      gold.head_pos_q == gate.head_pos_q &&
      gold.b_valid_q == gate.b_valid_q &&
      gold.tex_hit_q == gate.tex_hit_q &&
      gold.smp_hit_q == gate.smp_hit_q &&
      gold.qq_credits_q == gate.qq_credits_q &&
      gold.dr_valid_q == gate.dr_valid_q &&
      gold.dr_kind_q == gate.dr_kind_q &&
      gold.dr_slot_q == gate.dr_slot_q &&
      gold.dr_addr_q == gate.dr_addr_q &&
      gold.valid_r_q == gate.valid_r_q &&
      gold.record_r_q == gate.record_r_q &&
      gold.rq_credit_q == gate.rq_credit_q &&
      gold.err_tex_read_q == gate.err_tex_read_q &&
      gold.err_smp_read_q == gate.err_smp_read_q &&
      gold.err_tex_bad_q == gate.err_tex_bad_q &&
      gold.err_smp_bad_q == gate.err_smp_bad_q;

  always @(*) begin
    if (first) assume (same_positions);
    assert (same_positions);
  end

  // the texture entry of a position may differ only while the look-up has not committed it
  wire [POS_W-1:0] committed = gold.commit_pos_q - gold.head_pos_q;

  genvar position;
  generate
    for (position = 0; position < CPT_RQ_DEPTH; position = position + 1) begin : g_position
      localparam [BUF_W-1:0] INDEX = position;
      wire [BUF_W-1:0] ahead = INDEX - gold.head_pos_q[BUF_W-1:0];
      wire same_position =
          gold.tex_index_q[position] == gate.tex_index_q[position] &&
          gold.smp_index_q[position] == gate.smp_index_q[position] &&
          gold.smp_entry_q[position] == gate.smp_entry_q[position] &&
          gold.tex_slot_q[position] == gate.tex_slot_q[position] &&
          gold.smp_slot_q[position] == gate.smp_slot_q[position] &&
          (gold.tex_entry_q[position] == gate.tex_entry_q[position] || {1'b0, ahead} >= committed);

      always @(*) begin
        if (first) assume (same_position);
        assert (same_position);
      end
    end
  endgenerate

  // both descriptor caches
  `define SAME_CACHE(unit) \
      gold.unit.b_index_q == gate.unit.b_index_q && \
      gold.unit.b_match_q == gate.unit.b_match_q && \
      gold.unit.entry_ok_q == gate.unit.entry_ok_q && \
      gold.unit.la_valid_q == gate.unit.la_valid_q && \
      gold.unit.queue_count_q == gate.unit.queue_count_q && \
      gold.unit.queue_head_q == gate.unit.queue_head_q && \
      gold.unit.queue_tail_q == gate.unit.queue_tail_q && \
      gold.unit.read_err_q == gate.unit.read_err_q && \
      gold.unit.slot_bad_q == gate.unit.slot_bad_q && \
      gold.unit.slot_busy_q == gate.unit.slot_busy_q && \
      gold.unit.slot_done_q == gate.unit.slot_done_q && \
      gold.unit.slot_owns_q == gate.unit.slot_owns_q && \
      gold.unit.used_q == gate.unit.used_q

  `define SAME_ENTRY(unit) \
      gold.unit.entry_row_q[entry] == gate.unit.entry_row_q[entry] && \
      gold.unit.la_tag_q[entry] == gate.unit.la_tag_q[entry]

  `define SAME_SLOT(unit) \
      gold.unit.queue_q[slot] == gate.unit.queue_q[slot] && \
      gold.unit.slot_entry_q[slot] == gate.unit.slot_entry_q[slot] && \
      gold.unit.slot_index_q[slot] == gate.unit.slot_index_q[slot] && \
      gold.unit.slot_row_q[slot] == gate.unit.slot_row_q[slot]

  always @(*) begin
    if (first) begin
      assume (`SAME_CACHE(u_tex));
      assume (`SAME_CACHE(u_smp));
    end
    assert (`SAME_CACHE(u_tex));
    assert (`SAME_CACHE(u_smp));
  end

  genvar entry;
  genvar slot;
  generate
    for (entry = 0; entry < CPT_DESC_ENTRIES; entry = entry + 1) begin : g_entry
      wire same_entry = `SAME_ENTRY(u_tex) && `SAME_ENTRY(u_smp);

      always @(*) begin
        if (first) assume (same_entry);
        assert (same_entry);
      end
    end

    for (slot = 0; slot < CPT_DESC_SLOTS; slot = slot + 1) begin : g_slot_state
      wire same_slot = `SAME_SLOT(u_tex) && `SAME_SLOT(u_smp);

      always @(*) begin
        if (first) assume (same_slot);
        assert (same_slot);
      end
    end
  endgenerate

  // every output, in every cycle
  always @(*) begin
    assert (gold_rq_credit == gate_rq_credit);
    assert (gold_qd_valid == gate_qd_valid);
    assert (gold_qd_data == gate_qd_data);
    assert (gold_dr_valid == gate_dr_valid);
    assert (gold_dr_addr == gate_dr_addr);
    assert (gold_dr_kind == gate_dr_kind);
    assert (gold_dr_slot == gate_dr_slot);
    assert (gold_err_tex_read == gate_err_tex_read);
    assert (gold_err_smp_read == gate_err_smp_read);
    assert (gold_err_tex_bad == gate_err_tex_bad);
    assert (gold_err_smp_bad == gate_err_smp_bad);
  end

endmodule
