module cpt_tag_fill_formal_chk (
    clk,
    rst_n,
    al_valid,
    al_row,
    al_line,
    al_eclass,
    trk_free,
    fr_valid,
    fr_ready,
    fr_id,
    fr_line,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    fw_data,
    cmp_valid,
    cmp_row,
    cmp_err
);

  `include "cpt_defs.vh"

  localparam int unsigned SLOTS = CPT_FILLS_PER_CYCLE;
  localparam int unsigned ROW_W = CPT_TBANK_W + CPT_SETWAY_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned TRACKERS = CPT_TRACKERS;
  // a fill that outlives this many cycles from its allocation is stuck
  localparam int unsigned FILL_BOUND = 4096;

  input logic clk;
  input logic rst_n;
  input logic [SLOTS-1:0] al_valid;
  input logic [SLOTS*ROW_W-1:0] al_row;
  input logic [SLOTS*CPT_LINE_ADDR_W-1:0] al_line;
  input logic [CPT_ECLASS_W-1:0] al_eclass;
  input logic [SLOTS-1:0] trk_free;
  input logic fr_valid;
  input logic fr_ready;
  input logic [CPT_TRK_W-1:0] fr_id;
  input logic [CPT_LINE_ADDR_W-1:0] fr_line;
  input logic fb_valid;
  input logic [CPT_AXI_ID_W-1:0] fb_id;
  input logic [CPT_AXI_DATA_W-1:0] fb_data;
  input logic fb_err;
  input logic fb_last;
  input logic fw_valid;
  input logic [CPT_TBANK_W-1:0] fw_tbank;
  input logic [CPT_SETWAY_W-1:0] fw_setway;
  input logic fw_beat;
  input logic [CPT_ECLASS_W-1:0] fw_eclass;
  input logic [CPT_AXI_DATA_W-1:0] fw_data;
  input logic cmp_valid;
  input logic [ROW_W-1:0] cmp_row;
  input logic cmp_err;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire fr_handshake = fr_valid && fr_ready;
  wire [ROW_W-1:0] fw_row = {fw_tbank, fw_setway};

  // ways with a fill pending, and fills requested but not complete
  logic [ROWS-1:0] row_pend;
  logic [TRACKERS-1:0] fill_open;
  logic [TRACKERS-1:0] fill_placed;
  logic [TRACKERS-1:0] fill_err;
  logic [ROW_W-1:0] fill_row[TRACKERS];

  // the beat a cycle ago
  logic beat_q;
  logic [CPT_TRK_W-1:0] beat_id_q;
  logic [CPT_AXI_DATA_W-1:0] beat_data_q;
  logic beat_err_q;
  logic beat_last_q;

  wire beat_known = fb_valid && (fb_id < CPT_AXI_ID_W'(TRACKERS)) && fill_open[fb_id[CPT_TRK_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else begin
      beat_q <= beat_known;
    end
  end

  always_ff @(posedge clk) begin
    beat_id_q   <= fb_id[CPT_TRK_W-1:0];
    beat_data_q <= fb_data;
    beat_err_q  <= fb_err;
    beat_last_q <= fb_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pend <= '0;
      fill_open <= '0;
      fill_placed <= '0;
      fill_err <= '0;
      for (int i = 0; i < TRACKERS; i++) begin
        fill_row[i] <= '0;
      end
    end else begin
      if (beat_q) begin
        fill_placed[beat_id_q] <= !beat_last_q;
        fill_row[beat_id_q] <= fw_row;
        fill_err[beat_id_q] <= !beat_last_q && beat_err_q;
        if (beat_last_q) begin
          fill_open[beat_id_q] <= 1'b0;
        end
      end
      if (cmp_valid) begin
        row_pend[cmp_row] <= 1'b0;
      end
      if (fr_handshake) begin
        fill_open[fr_id] <= 1'b1;
      end
      for (int k = 0; k < SLOTS; k++) begin
        if (al_valid[k]) begin
          row_pend[al_row[k*ROW_W+:ROW_W]] <= 1'b1;
        end
      end
    end
  end

  // a row already written by another open fill
  logic row_taken;
  always_comb begin
    row_taken = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (fill_open[i] && fill_placed[i] && (fill_row[i] == fw_row) && (CPT_TRK_W'(i) != beat_id_q)) begin
        row_taken = 1'b1;
      end
    end
  end

  // the tag side allocates only free trackers and ways with no fill pending
  a_alloc_free :
  assert property (al_valid != '0 |-> (al_valid & ~trk_free) == '0);
  // the allocations of a cycle take the lowest offer ranks, which the candidate list relies on
  a_alloc_prefix :
  assert property ((al_valid & (al_valid + 1'b1)) == '0);
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    a_alloc_way_idle :
    assert property (al_valid[k] |-> !row_pend[al_row[k*ROW_W+:ROW_W]]);
  end

  // a tracker is not requested again before its fill completes
  a_request_not_open :
  assert property (fr_handshake |-> !fill_open[fr_id]);
  a_beat_for_open_fill :
  assert property (fb_valid && fb_id < CPT_AXI_ID_W'(TRACKERS) |-> fill_open[fb_id[CPT_TRK_W-1:0]]);

  // every beat is written once, the cycle after it arrives, to one pending row of its own
  a_beat_written_once :
  assert property (fw_valid == beat_q);
  a_write_payload :
  assert property (beat_q |-> fw_data == beat_data_q && fw_beat == beat_last_q);
  a_write_same_row :
  assert property (beat_q && fill_placed[beat_id_q] |-> fw_row == fill_row[beat_id_q]);
  a_write_pending_row :
  assert property (fw_valid |-> row_pend[fw_row]);
  a_write_row_own :
  assert property (fw_valid |-> !row_taken);

  // the fill completes once, at its last beat, failed if either beat failed
  a_complete_once :
  assert property (cmp_valid == (beat_q && beat_last_q));
  a_complete_row :
  assert property (cmp_valid |-> cmp_row == fw_row && row_pend[cmp_row]);
  a_complete_error :
  assert property (cmp_valid |-> cmp_err == (beat_err_q || fill_err[beat_id_q]));

  // trackers as allocated: the k-th allocation of a cycle takes the k-th lowest free tracker
  logic [TRACKERS-1:0] trk_busy;
  logic [TRACKERS-1:0] trk_issued;
  logic [ROW_W-1:0] trk_row[TRACKERS];
  logic [CPT_LINE_ADDR_W-1:0] trk_line[TRACKERS];
  logic [CPT_ECLASS_W-1:0] trk_eclass[TRACKERS];
  logic [12:0] trk_age[TRACKERS];
  logic [SLOTS-1:0][TRACKERS-1:0] al_take;
  int unsigned free_count;

  always_comb begin
    int unsigned rank;
    al_take = '0;
    rank = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (!trk_busy[t]) begin
        if (rank < SLOTS) begin
          al_take[rank][t] = al_valid[rank];
        end
        rank++;
      end
    end
    free_count = rank;
  end

  wire trk_done = beat_q && beat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_busy <= '0;
      trk_issued <= '0;
      for (int t = 0; t < TRACKERS; t++) begin
        trk_row[t] <= '0;
        trk_line[t] <= '0;
        trk_eclass[t] <= '0;
        trk_age[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_busy[t] && trk_age[t] != '1) begin
          trk_age[t] <= trk_age[t] + 1'b1;
        end
      end
      if (fr_handshake) begin
        trk_issued[fr_id] <= 1'b1;
      end
      if (trk_done) begin
        trk_busy[beat_id_q] <= 1'b0;
      end
      for (int k = 0; k < SLOTS; k++) begin
        for (int t = 0; t < TRACKERS; t++) begin
          if (al_take[k][t]) begin
            trk_busy[t] <= 1'b1;
            trk_issued[t] <= 1'b0;
            trk_age[t] <= '0;
            trk_row[t] <= al_row[k*ROW_W+:ROW_W];
            trk_line[t] <= al_line[k*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W];
            trk_eclass[t] <= al_eclass;
          end
        end
      end
    end
  end

  // the offers are exactly the free trackers
  for (genvar k = 0; k < SLOTS; k++) begin : g_offer
    a_offer_free_tracker :
    assert property (trk_free[k] == (free_count > k));
  end

  // every allocated tracker requests one read, for its own line
  a_request_once :
  assert property (fr_handshake |-> trk_busy[fr_id] && !trk_issued[fr_id] && fr_line == trk_line[fr_id]);

  // no beat reaches a tracker that is not waiting for it
  a_beat_waiting :
  assert property (fb_valid && fb_id < CPT_AXI_ID_W'(TRACKERS) |->
      trk_busy[fb_id[CPT_TRK_W-1:0]] && trk_issued[fb_id[CPT_TRK_W-1:0]]);

  // beats and the completion land on the row and class allocated to their tracker
  a_write_alloc_row :
  assert property (beat_q |-> fw_row == trk_row[beat_id_q] && fw_eclass == trk_eclass[beat_id_q]);
  a_complete_alloc_row :
  assert property (cmp_valid |-> cmp_row == trk_row[beat_id_q]);

  // requests of other trackers, and cycles open to a request, since each allocation
  logic [7:0] trk_passed[TRACKERS];
  logic [7:0] trk_open[TRACKERS];
  wire fr_open = fr_ready || !fr_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRACKERS; t++) begin
        trk_passed[t] <= '0;
        trk_open[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (fr_handshake && fr_id != CPT_TRK_W'(t) && trk_passed[t] != '1) begin
          trk_passed[t] <= trk_passed[t] + 1'b1;
        end
        if (trk_busy[t] && !trk_issued[t] && fr_open && trk_open[t] != '1) begin
          trk_open[t] <= trk_open[t] + 1'b1;
        end
      end
      for (int k = 0; k < SLOTS; k++) begin
        for (int t = 0; t < TRACKERS; t++) begin
          if (al_take[k][t]) begin
            trk_passed[t] <= '0;
            trk_open[t] <= '0;
          end
        end
      end
    end
  end

  // a waiting tracker is requested after at most TRACKERS - 1 requests of others, and
  // within TRACKERS cycles in which cpt_axi could take a request
  a_request_fair :
  assert property (fr_handshake |-> trk_passed[fr_id] < 8'(TRACKERS));
  a_request_open :
  assert property (fr_handshake |-> trk_open[fr_id] <= 8'(TRACKERS));

  // no fill stays open for FILL_BOUND cycles
  for (genvar t = 0; t < TRACKERS; t++) begin : g_progress
    a_fill_progress :
    assert property (trk_busy[t] |-> trk_age[t] < 13'(FILL_BOUND));
  end

  c_two_fills_interleaved :
  cover property (beat_q && !beat_last_q ##1 beat_q && !beat_last_q);
  c_failed_fill :
  cover property (cmp_valid && cmp_err);

endmodule

bind cpt_tag_fill cpt_tag_fill_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .al_valid(al_valid),
    .al_row(al_row),
    .al_line(al_line),
    .al_eclass(al_eclass),
    .trk_free(trk_free),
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
    .cmp_valid(cmp_valid),
    .cmp_row(cmp_row),
    .cmp_err(cmp_err)
);
