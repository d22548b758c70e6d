module fill_columns_tag #(
    parameter TBANK = 0
) (
    clk,
    rst_n,
    ps_valid,
    ps_data,
    pd_credit,
    rel_valid,
    rel_setway,
    fr_ready,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
    inv_texel,
    pick_setway
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam ENTRIES = CPT_PASS_LINES;
  localparam TRACKERS = CPT_TRACKERS;
  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  localparam ROW_W = CPT_TBANK_W + CPT_SETWAY_W;
  localparam TAG_W = CPT_ECLASS_W + CPT_LINE_ADDR_W;
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;
  localparam CELLS = 8;

  input clk;
  input rst_n;
  input ps_valid;
  input [PS_W-1:0] ps_data;
  input pd_credit;
  input [CPT_PASS_LINES-1:0] rel_valid;
  input [CPT_PASS_LINES*CPT_SETWAY_W-1:0] rel_setway;
  input fr_ready;
  input fb_valid;
  input [CPT_AXI_ID_W-1:0] fb_id;
  input [CPT_AXI_DATA_W-1:0] fb_data;
  input fb_err;
  input fb_last;
  input inv_texel;
  // one line of tag bank TBANK, held for the whole trace
  input [CPT_SETWAY_W-1:0] pick_setway;

  wire ps_ready;
  wire pd_valid;
  wire [PD_W-1:0] pd_data;
  wire [CPT_LINES-1:0] line_pend;
  wire [CPT_LINES-1:0] line_err;
  wire fr_valid;
  wire [CPT_TRK_W-1:0] fr_id;
  wire [CPT_LINE_ADDR_W-1:0] fr_line;
  wire fw_valid;
  wire [CPT_TBANK_W-1:0] fw_tbank;
  wire [CPT_SETWAY_W-1:0] fw_setway;
  wire fw_beat;
  wire [CPT_ECLASS_W-1:0] fw_eclass;
  wire [CPT_AXI_DATA_W-1:0] fw_data;
  wire err_fill;

  cpt_tag u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ps_valid(ps_valid),
      .ps_data(ps_data),
      .ps_ready(ps_ready),
      .pd_valid(pd_valid),
      .pd_data(pd_data),
      .pd_credit(pd_credit),
      .line_pend(line_pend),
      .line_err(line_err),
      .rel_valid(rel_valid),
      .rel_setway(rel_setway),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_id(fr_id),
      .fr_line(fr_line),
      .fb_valid(fb_valid),
      .fb_id(fb_id),
      .fb_data(fb_data),
      .fb_err(fb_err),
      .fb_last(fb_last),
      .fw_valid(fw_valid),
      .fw_tbank(fw_tbank),
      .fw_setway(fw_setway),
      .fw_beat(fw_beat),
      .fw_eclass(fw_eclass),
      .fw_data(fw_data),
      .inv_texel(inv_texel),
      .err_fill(err_fill)
  );

  localparam [CPT_TBANK_W-1:0] PICK_TBANK = TBANK;
  wire [CPT_TBANK_W-1:0] pick_tbank = PICK_TBANK;
  reg first = 1'b1;
  reg [CPT_SETWAY_W-1:0] pick_q;


  always @(posedge clk) begin
    first  <= 1'b0;
    pick_q <= pick_setway;
  end

  // start in reset
  always @(*) begin
    if (first) assume (!rst_n);
    if (!first) assume (pick_setway == pick_q);
  end

  wire [ROW_W-1:0] pick_row = {pick_tbank, pick_setway};
  wire [CPT_SET_W-1:0] pick_set = pick_setway[CPT_SETWAY_W-1:CPT_WAY_W];
  wire [CPT_WAY_W-1:0] pick_way = pick_setway[CPT_WAY_W-1:0];
  wire line_pending = line_pend[pick_row];

  // cells of the picked line written on fw since the reset ended
  wire [CELLS-1:0] cells;

  fill_line_cells u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .fw_valid(fw_valid),
      .fw_tbank(fw_tbank),
      .fw_setway(fw_setway),
      .fw_beat(fw_beat),
      .fw_eclass(fw_eclass),
      .line_tbank(pick_tbank),
      .line_setway(pick_setway),
      .cells(cells)
  );

  wire cells_full = &cells;

  function automatic [CELLS-1:0] first_cells(input [CPT_ECLASS_W-1:0] eclass);
    first_cells = (eclass != CPT_ELEM_4B) ? 8'h0f : 8'h33;
  endfunction

  // the read channel keeps to AXI4 with two beats a read: a beat only for an ID whose
  // address was taken, the last beat second
  reg [TRACKERS-1:0] ar_open_q;
  reg [TRACKERS-1:0] beat_seen_q;
  wire fb_tracker = fb_id < TRACKERS;
  wire [TRACKERS-1:0] fb_oh = fb_valid ? ({{(TRACKERS - 1) {1'b0}}, 1'b1} << fb_id) : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] fr_oh = (fr_valid && fr_ready) ? ({{(TRACKERS - 1) {1'b0}}, 1'b1} << fr_id) :
      {TRACKERS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_open_q   <= {TRACKERS{1'b0}};
      beat_seen_q <= {TRACKERS{1'b0}};
    end else begin
      ar_open_q   <= (ar_open_q | fr_oh) & ~(fb_last ? fb_oh : {TRACKERS{1'b0}});
      beat_seen_q <= fb_last ? (beat_seen_q & ~fb_oh) : (beat_seen_q | fb_oh);
    end
  end

  always @(*) begin
    if (fb_valid) begin
      assume (fb_tracker);
      assume (|(ar_open_q & fb_oh));
      assume (fb_last == |(beat_seen_q & fb_oh));
    end
  end

  // the picked line: allocated since the reset ended, and its state one cycle back
  wire [LINES_PER_TBANK-1:0] bank_alloc = u_dut.gen_bank[TBANK].u_bank.tag_alloc_s1;
  wire [LINES_PER_TBANK-1:0] bank_hit = u_dut.gen_bank[TBANK].u_bank.tag_hit_q;
  wire [LINES_PER_TBANK*TAG_W-1:0] bank_tags = u_dut.gen_bank[TBANK].u_bank.tag_tags_q;

  wire line_alloc = bank_alloc[pick_setway];
  wire line_hit = bank_hit[pick_setway];
  reg line_used_q;
  reg line_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_used_q <= 1'b0;
      line_pend_q <= 1'b0;
    end else begin
      line_used_q <= line_used_q | line_alloc;
      line_pend_q <= line_pending;
    end
  end

  // the hits of the picked set are unique, so a hit way names exactly one line
  wire [CPT_WAYS*TAG_W-1:0] set_tags = bank_tags[{pick_set, 2'b00}*TAG_W+:CPT_WAYS*TAG_W];
  wire [CPT_WAYS-1:0] set_hits = bank_hit[{pick_set, 2'b00}+:CPT_WAYS];
  reg unique_hits;

  always @(*) begin : uniqueness
    integer a;
    integer b;
    unique_hits = 1'b1;
    for (a = 0; a < CPT_WAYS; a = a + 1) begin
      for (b = a + 1; b < CPT_WAYS; b = b + 1) begin
        if (set_hits[a] && set_hits[b] && set_tags[a*TAG_W+:TAG_W] == set_tags[b*TAG_W+:TAG_W]) begin
          unique_hits = 1'b0;
        end
      end
    end
  end

  // the input buffer and the head pass
  wire [1:0] buf_count = u_dut.tag_buf_count_q;
  wire buf_rd = u_dut.tag_buf_rd_q;
  wire head = buf_count != 2'd0;

  wire buffer_ok =
      buf_count <= 2'd2 &&
      u_dut.tag_buf_wr_q == (buf_rd ^ buf_count[0]) &&
      u_dut.tag_buf_rd_entry_q == {ENTRIES{buf_rd}} &&
      (!u_dut.tag_ps_ready_q || buf_count != 2'd2) &&
      (head || u_dut.tag_held_q == {ENTRIES{1'b0}});

  // every buffered pass: owners, sets and one-hot sets of the picked tag bank as computed on arrival
  function automatic pass_ok(input [PS_W-1:0] pass, input [ENTRIES-1:0] own,
                             input [ENTRIES*2-1:0] olane, input [ENTRIES*CPT_SETS-1:0] set_oh,
                             input [CPT_TBANK_W-1:0] tb);
    integer l;
    integer e;
    integer o;
    reg valid;
    reg [CPT_SET_W-1:0] set;
    pass_ok = 1'b1;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + tb;
      o = olane[e*2+:2] * CPT_TBANKS + tb;
      valid = pass[PS_LINE_LSB+e*LE_W+LE_VALID_BIT] & ~pass[PS_ERR_BIT];
      set = pass[PS_LINE_LSB+e*LE_W+LE_SET_LSB+:CPT_SET_W];
      if (own[e] && !(valid && olane[e*2+:2] == l[1:0])) pass_ok = 1'b0;
      if (valid && !(own[o] && pass[PS_LINE_LSB+o*LE_W+LE_SET_LSB+:CPT_SET_W] == set)) pass_ok = 1'b0;
      if (set_oh[e*CPT_SETS+:CPT_SETS] != ({{(CPT_SETS - 1) {1'b0}}, 1'b1} << set)) pass_ok = 1'b0;
    end
  endfunction

  wire buf0_held = buf_count == 2'd2 || (buf_count == 2'd1 && !buf_rd);
  wire buf1_held = buf_count == 2'd2 || (buf_count == 2'd1 && buf_rd);
  wire buf0_ok = !buf0_held || pass_ok(u_dut.tag_buf0_pass_q, u_dut.tag_buf0_own_q, u_dut.tag_buf0_olane_q,
                         u_dut.tag_buf0_set_oh_q, pick_tbank);
  wire buf1_ok = !buf1_held || pass_ok(u_dut.tag_buf1_pass_q, u_dut.tag_buf1_own_q, u_dut.tag_buf1_olane_q,
                         u_dut.tag_buf1_set_oh_q, pick_tbank);

  // a held line of the picked tag bank that is the picked line was allocated since the reset
  reg held_ok;

  always @(*) begin : held_lines
    integer l;
    integer e;
    held_ok = 1'b1;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + pick_tbank;
      if (u_dut.tag_held_q[e] &&
          {u_dut.tag_set_s1[e*CPT_SET_W+:CPT_SET_W], u_dut.tag_held_way_q[e*CPT_WAY_W+:CPT_WAY_W]} ==
          pick_setway && !line_used_q) begin
        held_ok = 1'b0;
      end
    end
  end

  // the pass on pd names the picked line only if it was allocated since the reset
  reg [CPT_LANES-1:0] pd_names;

  always @(*) begin : pd_lines
    integer l;
    integer e;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + pick_tbank;
      pd_names[l] = pd_data[PD_LINE_LSB+e*PL_W+PL_VALID_BIT] &&
          {pd_data[PD_LINE_LSB+e*PL_W+PL_SET_LSB+:CPT_SET_W], pd_data[PD_LINE_LSB+e*PL_W+PL_WAY_LSB+:CPT_WAY_W]} ==
          pick_setway;
    end
  end

  // trackers and the registered beat
  wire [TRACKERS-1:0] busy = u_dut.u_fill.tag_busy_q;
  wire [TRACKERS-1:0] waiting = u_dut.u_fill.tag_wait_q;
  wire bw_valid = u_dut.u_fill.tag_bw_valid_q;
  wire [CPT_TRK_W-1:0] bw_id = u_dut.u_fill.tag_bw_id_q;
  wire bw_last = u_dut.u_fill.tag_bw_last_q;
  wire [ROW_W-1:0] bw_row = u_dut.u_fill.tag_bw_row_q;
  wire [CPT_ECLASS_W-1:0] bw_eclass = u_dut.u_fill.tag_bw_eclass_q;
  wire [TRACKERS*ROW_W-1:0] trk_row = u_dut.u_fill.tag_row_q;
  wire [TRACKERS*CPT_ECLASS_W-1:0] trk_eclass = u_dut.u_fill.tag_eclass_q;
  wire [SLOTS*TRACKERS-1:0] cand = u_dut.u_fill.tag_cand_q;
  wire [SLOTS-1:0] cand_any = u_dut.u_fill.tag_cand_any_q;
  wire fr_held = u_dut.u_fill.tag_fr_valid_q;
  wire [CPT_TRK_W-1:0] fr_held_id = u_dut.u_fill.tag_fr_id_q;

  wire beat_ok =
      !bw_valid ||
      (bw_id < TRACKERS && busy[bw_id] && !waiting[bw_id] && !(fr_held && fr_held_id == bw_id) &&
       bw_row == trk_row[bw_id*ROW_W+:ROW_W] &&
       bw_eclass == trk_eclass[bw_id*CPT_ECLASS_W+:CPT_ECLASS_W] &&
       (bw_last ? !ar_open_q[bw_id] : (ar_open_q[bw_id] && beat_seen_q[bw_id])) &&
       (!bw_last || bw_row != pick_row || (first_cells(bw_eclass) & ~cells) == {CELLS{1'b0}}));

  wire request_ok = !fr_held || (fr_held_id < TRACKERS && busy[fr_held_id] && !waiting[fr_held_id] &&
                                 !ar_open_q[fr_held_id]);

  // candidates: one-hot free trackers, distinct, in a run from the first, short only when
  // every free tracker is a candidate
  reg cand_ok;
  reg [TRACKERS-1:0] cand_all;

  always @(*) begin : candidates
    integer k;
    integer j;
    cand_ok = 1'b1;
    cand_all = {TRACKERS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      cand_all = cand_all | cand[k*TRACKERS+:TRACKERS];
    end
    if (cand_any != {SLOTS{1'b1}} && (~busy & ~cand_all) != {TRACKERS{1'b0}}) cand_ok = 1'b0;
    // they are the lowest free trackers, in ascending order
    if ((~busy & ~cand_all & (cand[(SLOTS-1)*TRACKERS+:TRACKERS] - 1'b1)) != {TRACKERS{1'b0}}) cand_ok = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (cand_any[k] != (cand[k*TRACKERS+:TRACKERS] != {TRACKERS{1'b0}})) cand_ok = 1'b0;
      if ((cand[k*TRACKERS+:TRACKERS] & (cand[k*TRACKERS+:TRACKERS] - 1'b1)) != {TRACKERS{1'b0}}) cand_ok = 1'b0;
      if ((cand[k*TRACKERS+:TRACKERS] & busy) != {TRACKERS{1'b0}}) cand_ok = 1'b0;
      if (k > 0 && cand_any[k] && !cand_any[k-1]) cand_ok = 1'b0;
      if (k > 0 && cand_any[k] && cand[k*TRACKERS+:TRACKERS] <= cand[(k-1)*TRACKERS+:TRACKERS]) cand_ok = 1'b0;
      for (j = 0; j < k; j = j + 1) begin
        if ((cand[k*TRACKERS+:TRACKERS] & cand[j*TRACKERS+:TRACKERS]) != {TRACKERS{1'b0}}) cand_ok = 1'b0;
      end
    end
  end

  genvar trk;
  generate
    for (trk = 0; trk < TRACKERS; trk = trk + 1) begin : g_tracker
      wire beat_in = bw_valid && bw_id == trk && !bw_last;
      wire tracker_ok =
          (!ar_open_q[trk] || (busy[trk] && !waiting[trk])) &&
          (!waiting[trk] || (busy[trk] && !ar_open_q[trk] && !(fr_held && fr_held_id == trk))) &&
          (!beat_seen_q[trk] || ar_open_q[trk]) &&
          (!(busy[trk] && beat_seen_q[trk] && trk_row[trk*ROW_W+:ROW_W] == pick_row) || beat_in ||
           (first_cells(trk_eclass[trk*CPT_ECLASS_W+:CPT_ECLASS_W]) & ~cells) == {CELLS{1'b0}});

      always @(*) begin
        assert (tracker_ok);
      end
    end
  endgenerate

  wire line_ok =
      (!line_used_q || line_pending || cells_full) &&
      (!line_hit || line_used_q) &&
      (!line_pending || line_used_q) &&
      unique_hits;

  always @(*) begin
    assert (line_ok);
    assert (buffer_ok);
    assert (buf0_ok);
    assert (buf1_ok);
    assert (held_ok);
    assert (beat_ok);
    assert (request_ok);
    assert (cand_ok);
    assert (!pd_valid || pd_names == 4'd0 || line_used_q);

    // the properties that cpt_data relies on: a pass on pd that names the picked line finds it
    // pending or with every cell written since the reset, and pend stays set until every cell is
    assert (!pd_valid || pd_names == 4'd0 || line_pending || cells_full);
    assert (!line_pend_q || line_pending || cells_full);
  end

endmodule
