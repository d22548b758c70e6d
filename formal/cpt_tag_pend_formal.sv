module cpt_tag_pend_formal #(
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
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;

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
  // the watched line of tag bank TBANK, held for the whole trace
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

  // start in reset, the watched line constant
  reg first_q = 1'b1;
  reg [CPT_SETWAY_W-1:0] pick_q;
  always @(posedge clk) begin
    first_q <= 1'b0;
    pick_q  <= pick_setway;
  end
  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (pick_setway == pick_q);
    end
  end

`ifdef PEND_GRANT
  localparam WATCH = 0;
`else
  localparam WATCH = 1;
`endif
  localparam [CPT_TBANK_W-1:0] PICK_TBANK = TBANK;
  wire [ROW_W-1:0] watch = {PICK_TBANK, pick_setway};

  // the read channel keeps to AXI4 with two beats a read: a beat only for an ID whose
  // address was taken, the last beat second
  reg [TRACKERS-1:0] ar_open_q;
  reg [TRACKERS-1:0] beat_seen_q;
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
      assume (fb_id < TRACKERS);
      assume (|(ar_open_q & fb_oh));
      assume (fb_last == |(beat_seen_q & fb_oh));
    end
  end

  // trackers, candidates and the registered beat
  wire [TRACKERS-1:0] busy = u_dut.u_fill.tag_busy_q;
  wire [TRACKERS-1:0] waiting = u_dut.u_fill.tag_wait_q;
  wire [TRACKERS*ROW_W-1:0] trk_row = u_dut.u_fill.tag_row_q;
  wire [SLOTS*TRACKERS-1:0] cand = u_dut.u_fill.tag_cand_q;
  wire [SLOTS-1:0] cand_any = u_dut.u_fill.tag_cand_any_q;
  wire bw_valid = u_dut.u_fill.tag_bw_valid_q;
  wire [CPT_TRK_W-1:0] bw_id = u_dut.u_fill.tag_bw_id_q;
  wire bw_last = u_dut.u_fill.tag_bw_last_q;
  wire [ROW_W-1:0] bw_row = u_dut.u_fill.tag_bw_row_q;
  wire fr_held = u_dut.u_fill.tag_fr_valid_q;
  wire [CPT_TRK_W-1:0] fr_held_id = u_dut.u_fill.tag_fr_id_q;

`ifndef PEND_GRANT
  // the watched line: its tracker, taken at the allocation of its row, and the beats written
  // to it since
  reg [SLOTS-1:0] watch_slot;
  reg [CPT_TRK_W-1:0] watch_slot_trk;
  always @(*) begin : watch_alloc
    integer k;
    integer i;
    watch_slot_trk = {CPT_TRK_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      watch_slot[k] = u_dut.tag_al_valid_s1[k] && (u_dut.tag_al_row_s1[k*ROW_W+:ROW_W] == watch);
      for (i = 0; i < TRACKERS; i = i + 1) begin
        if (watch_slot[k] && cand[k*TRACKERS+i]) begin
          watch_slot_trk = i[CPT_TRK_W-1:0];
        end
      end
    end
  end

  wire [LINES_PER_TBANK-1:0] bank_alloc = u_dut.gen_bank[TBANK].u_bank.tag_alloc_s1;
  wire watch_alloc_line = bank_alloc[pick_setway];
  wire watch_write = fw_valid && ({fw_tbank, fw_setway} == watch);
  wire watch_done = watch_write && fw_beat;
  wire watch_pend = line_pend[watch];

  reg watch_active_q;
  reg [CPT_TRK_W-1:0] watch_trk_q;
  reg [1:0] watch_beats_q;
  reg watch_done_q;
  reg watch_pend_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_active_q <= 1'b0;
      watch_trk_q <= {CPT_TRK_W{1'b0}};
      watch_beats_q <= 2'd0;
      watch_done_q <= 1'b0;
      watch_pend_q <= 1'b0;
    end else begin
      watch_done_q <= watch_done;
      watch_pend_q <= watch_pend;
      if (|watch_slot) begin
        watch_active_q <= 1'b1;
        watch_trk_q <= watch_slot_trk;
        watch_beats_q <= 2'd0;
      end else begin
        if (watch_done) begin
          watch_active_q <= 1'b0;
        end
        if (watch_write && (watch_beats_q != 2'd3)) begin
          watch_beats_q <= watch_beats_q + 1'b1;
        end
      end
    end
  end

  // the properties: pend of the watched line is set from the edge of its allocation up to the
  // edge that loads the last beat of its fill into the fill write stage, a tracker and the line
  // are allocated together, and pend clears exactly one cycle after the last beat is on fw,
  // after both beats of the fill
  always @(*) begin
    if (rst_n) begin
      assert (watch_pend == watch_active_q);
      assert ((|watch_slot) == watch_alloc_line);
      if (watch_done) begin
        assert (watch_pend && (watch_beats_q == 2'd1));
      end
      if (watch_pend_q && !watch_pend) begin
        assert (watch_done_q);
      end
      if (watch_done_q) begin
        assert (!watch_pend);
      end
      cover (watch_done_q && (watch_beats_q == 2'd2));
    end
  end

`else
  // each cycle allocates in as many offering tag banks as there are free trackers, at most
  // four, whatever the tag banks offer. The grant task counts the candidates, and the free task
  // shows that they number min(4, free trackers)
  localparam COUNT_W = 8;
  reg [COUNT_W-1:0] offers;
  reg [COUNT_W-1:0] granted;
  reg [COUNT_W-1:0] cand_count;
  always @(*) begin : grant_count
    integer t;
    integer l;
    integer k;
    reg offer;
    offers = {COUNT_W{1'b0}};
    granted = {COUNT_W{1'b0}};
    cand_count = {COUNT_W{1'b0}};
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      offer = 1'b0;
      for (l = 0; l < CPT_LANES; l = l + 1) begin
        offer = offer | u_dut.tag_need_s1[l*CPT_TBANKS+t];
      end
      offers = offers + offer;
      granted = granted + u_dut.tag_bank_al_s1[t];
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      cand_count = cand_count + cand_any[k];
    end
  end

`ifdef PEND_FREE
  reg [COUNT_W-1:0] free_count;
  always @(*) begin : free_trackers
    integer i;
    free_count = {COUNT_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      free_count = free_count + !busy[i];
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (cand_count == ((free_count < SLOTS) ? free_count : SLOTS));
    end
  end
`else
  wire [COUNT_W-1:0] expected = (offers < cand_count) ? offers : cand_count;

  always @(*) begin
    if (rst_n) begin
      assert (granted == expected);
      cover (offers > expected);
    end
  end
`endif
`endif

  // induction invariants
  // the input buffer, and one-hot sets of the entries of tag bank TBANK in every buffered pass
  wire [1:0] buf_count = u_dut.tag_buf_count_q;
  wire buf_rd = u_dut.tag_buf_rd_q;
  wire buffer_ok =
      buf_count <= 2'd2 &&
      u_dut.tag_buf_wr_q == (buf_rd ^ buf_count[0]) &&
      u_dut.tag_buf_rd_entry_q == {ENTRIES{buf_rd}} &&
      (!u_dut.tag_ps_ready_q || buf_count != 2'd2);

  function automatic sets_ok(input [PS_W-1:0] pass, input [ENTRIES*CPT_SETS-1:0] set_oh);
    integer l;
    integer e;
    sets_ok = 1'b1;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + TBANK;
      if (set_oh[e*CPT_SETS+:CPT_SETS] !=
          ({{(CPT_SETS - 1) {1'b0}}, 1'b1} << pass[PS_LINE_LSB+e*LE_W+LE_SET_LSB+:CPT_SET_W])) begin
        sets_ok = 1'b0;
      end
    end
  endfunction

  wire buf0_held = buf_count == 2'd2 || (buf_count == 2'd1 && !buf_rd);
  wire buf1_held = buf_count == 2'd2 || (buf_count == 2'd1 && buf_rd);
`ifndef PEND_GRANT
  wire buf0_ok = !buf0_held || sets_ok(u_dut.tag_buf0_pass_q, u_dut.tag_buf0_set_oh_q);
  wire buf1_ok = !buf1_held || sets_ok(u_dut.tag_buf1_pass_q, u_dut.tag_buf1_set_oh_q);
`else
  wire buf0_ok = 1'b1;
  wire buf1_ok = 1'b1;
`endif

  // the registered beat and the held request
  wire beat_ok =
      !bw_valid ||
      (bw_id < TRACKERS && busy[bw_id] && !waiting[bw_id] && !(fr_held && fr_held_id == bw_id) &&
       bw_row == trk_row[bw_id*ROW_W+:ROW_W] &&
       (bw_last ? !ar_open_q[bw_id] : (ar_open_q[bw_id] && beat_seen_q[bw_id])));

  wire request_ok = !fr_held || (fr_held_id < TRACKERS && busy[fr_held_id] && !waiting[fr_held_id] &&
                                 !ar_open_q[fr_held_id]);

  // candidates: one-hot free trackers, distinct, the lowest free trackers in ascending order,
  // short only when every free tracker is a candidate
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

`ifndef PEND_GRANT
  // the watched tracker names the watched row, and no other busy tracker does
  wire watch_trk_ok =
      !watch_active_q ||
      (watch_trk_q < TRACKERS && busy[watch_trk_q] && trk_row[watch_trk_q*ROW_W+:ROW_W] == watch &&
       watch_beats_q == ((beat_seen_q[watch_trk_q] && !(bw_valid && bw_id == watch_trk_q)) ||
                         (bw_valid && bw_id == watch_trk_q && bw_last)));

`else
  wire watch_trk_ok = 1'b1;
  wire watch_active_q = 1'b0;
  wire [CPT_TRK_W-1:0] watch_trk_q = {CPT_TRK_W{1'b0}};
`endif

  genvar trk;
  generate
    for (trk = 0; trk < TRACKERS; trk = trk + 1) begin : g_tracker
      wire tracker_ok =
          (!ar_open_q[trk] || (busy[trk] && !waiting[trk])) &&
          (!waiting[trk] || (busy[trk] && !ar_open_q[trk] && !(fr_held && fr_held_id == trk))) &&
          (!beat_seen_q[trk] || ar_open_q[trk]) &&
          (!WATCH || !(busy[trk] && trk_row[trk*ROW_W+:ROW_W] == watch) ||
           (watch_active_q && watch_trk_q == trk));

      always @(*) begin
        if (rst_n) begin
          assert (tracker_ok);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      assert (buffer_ok);
      assert (buf0_ok);
      assert (buf1_ok);
      assert (beat_ok);
      assert (request_ok);
      assert (cand_ok);
      assert (watch_trk_ok);
    end
  end

endmodule
