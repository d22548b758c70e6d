module cpt_tag_wait_formal #(
    parameter TBANK = 0,
    // fills complete within FILL cycles of their allocation and the references of a pass are
    // released within RELEASE cycles of the pass leaving on pd. The bound task assumes what these
    // give at the lookup stage, not the two figures themselves
    parameter FILL = 20,
    parameter RELEASE = 20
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
    inv_texel
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam ENTRIES = CPT_PASS_LINES;
  localparam TRACKERS = CPT_TRACKERS;
  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  localparam TAG_W = CPT_ECLASS_W + CPT_LINE_ADDR_W;
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;
  localparam COUNT_W = 8;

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

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // start in reset
  always @(*) begin
    if (first) assume (!rst_n);
  end

  // input buffer and the lookup pass, which is the buffer head (cpt_tag:prove covers its order)
  wire [1:0] buf_count = u_dut.tag_buf_count_q;
  wire buf_rd = u_dut.tag_buf_rd_q;
  wire lookup = buf_count != 2'd0;
  wire [PS_W-1:0] pass = buf_rd ? u_dut.tag_buf1_pass_q : u_dut.tag_buf0_pass_q;
  wire buf0_held = buf_count == 2'd2 || (buf_count == 2'd1 && !buf_rd);
  wire buf1_held = buf_count == 2'd2 || (buf_count == 2'd1 && buf_rd);

  wire buffer_ok =
      buf_count <= 2'd2 &&
      u_dut.tag_buf_wr_q == (buf_rd ^ buf_count[0]) &&
      u_dut.tag_buf_rd_entry_q == {ENTRIES{buf_rd}} &&
      (!u_dut.tag_ps_ready_q || buf_count != 2'd2) &&
      (lookup || u_dut.tag_held_q == {ENTRIES{1'b0}});

  function automatic line_valid(input [PS_W-1:0] p, input integer e);
    line_valid = p[PS_LINE_LSB+e*LE_W+LE_VALID_BIT] & ~p[PS_ERR_BIT];
  endfunction

  function automatic [CPT_LINE_ADDR_W-1:0] line_addr(input [PS_W-1:0] p, input integer e);
    line_addr = p[PS_LINE_LSB+e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
  endfunction

  function automatic [CPT_SET_W-1:0] line_set(input [PS_W-1:0] p, input integer e);
    line_set = p[PS_LINE_LSB+e*LE_W+LE_SET_LSB+:CPT_SET_W];
  endfunction

  // the lowest lane that names a line in a tag bank owns it
  function automatic owner(input [PS_W-1:0] p, input integer e);
    integer m;
    owner = line_valid(p, e);
    for (m = e % CPT_TBANKS; m < e; m = m + CPT_TBANKS) begin
      if (line_valid(p, m) && line_addr(p, m) == line_addr(p, e) && line_set(p, m) == line_set(p, e)) owner = 1'b0;
    end
  endfunction

`ifdef WAIT_BUFFER
  // every buffered pass carries the owner rule and the one-hot sets of the pass itself, checked
  // for the entries of tag bank TBANK
  function automatic entries_ok(input [PS_W-1:0] p, input [ENTRIES-1:0] own, input [ENTRIES*CPT_SETS-1:0] set_oh);
    integer e;
    entries_ok = 1'b1;
    for (e = TBANK; e < ENTRIES; e = e + CPT_TBANKS) begin
      if (own[e] != owner(p, e)) entries_ok = 1'b0;
      if (set_oh[e*CPT_SETS+:CPT_SETS] != ({{(CPT_SETS - 1) {1'b0}}, 1'b1} << line_set(p, e))) entries_ok = 1'b0;
    end
  endfunction

  wire buf0_ok = !buf0_held || entries_ok(u_dut.tag_buf0_pass_q, u_dut.tag_buf0_own_q, u_dut.tag_buf0_set_oh_q);
  wire buf1_ok = !buf1_held || entries_ok(u_dut.tag_buf1_pass_q, u_dut.tag_buf1_own_q, u_dut.tag_buf1_set_oh_q);

  // the head fields that the tag banks read are those of the buffer head
  reg head_ok;
  always @(*) begin : head_fields
    integer e;
    head_ok = 1'b1;
    for (e = TBANK; e < ENTRIES; e = e + CPT_TBANKS) begin
      if (u_dut.tag_own_s1[e] != (lookup && owner(pass, e))) head_ok = 1'b0;
      if (u_dut.tag_addr_s1[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] != line_addr(pass, e)) head_ok = 1'b0;
      if (u_dut.tag_set_s1[e*CPT_SET_W+:CPT_SET_W] != line_set(pass, e)) head_ok = 1'b0;
      if (lookup && u_dut.tag_set_oh_s1[e*CPT_SETS+:CPT_SETS] != ({{(CPT_SETS - 1) {1'b0}}, 1'b1} << line_set(pass, e))) head_ok = 1'b0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (buffer_ok);
      assert (buf0_ok);
      assert (buf1_ok);
      assert (head_ok);
      assert (u_dut.tag_eclass_s1 == pass[PS_ECLASS_LSB+:CPT_ECLASS_W]);
    end
  end
`endif

`ifdef WAIT_VICTIM
  // the head fields are cut points here, with the one-hot set that the buffer task proves
  wire [ENTRIES*CPT_SETS-1:0] set_oh = u_dut.tag_set_oh_s1;
  wire [ENTRIES-1:0] own = u_dut.tag_own_s1;
  wire [ENTRIES*CPT_LINE_ADDR_W-1:0] addr = u_dut.tag_addr_s1;
  wire [ENTRIES*CPT_SET_W-1:0] set = u_dut.tag_set_s1;
  wire [CPT_ECLASS_W-1:0] eclass = u_dut.tag_eclass_s1;

  always @(*) begin : one_hot_sets
    integer l;
    integer e;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + TBANK;
      assume (set_oh[e*CPT_SETS+:CPT_SETS] == ({{(CPT_SETS - 1) {1'b0}}, 1'b1} << set[e*CPT_SET_W+:CPT_SET_W]));
    end
  end

  // line state of the picked tag bank, free in every cycle (cut points)
  wire [LINES_PER_TBANK*TAG_W-1:0] tags = u_dut.gen_bank[TBANK].u_bank.tag_tags_q;
  wire [LINES_PER_TBANK-1:0] hits = u_dut.gen_bank[TBANK].u_bank.tag_hit_q;
  wire [LINES_PER_TBANK-1:0] pends = u_dut.gen_bank[TBANK].u_bank.tag_pend_q;
  wire [LINES_PER_TBANK*CPT_REF_W-1:0] counts = u_dut.gen_bank[TBANK].u_bank.tag_cnt_q;

  // the set is read as an AND-OR over its one-hot select, in the form of the tag bank, so that the
  // solver can share the read with the design and is left with the offer rule itself
  function automatic [CPT_WAYS*TAG_W-1:0] set_tags(input [CPT_SETS-1:0] oh);
    integer s;
    integer w;
    set_tags = {CPT_WAYS * TAG_W{1'b0}};
    for (s = 0; s < CPT_SETS; s = s + 1) begin
      for (w = 0; w < CPT_WAYS; w = w + 1) begin
        set_tags[w*TAG_W+:TAG_W] = set_tags[w*TAG_W+:TAG_W] | ({TAG_W{oh[s]}} & tags[(s*CPT_WAYS+w)*TAG_W+:TAG_W]);
      end
    end
  endfunction

  // a way is free with a zero count and pend clear
  reg [LINES_PER_TBANK-1:0] free_lines;
  always @(*) begin : free_ways
    integer i;
    for (i = 0; i < LINES_PER_TBANK; i = i + 1) begin
      free_lines[i] = counts[i*CPT_REF_W+:CPT_REF_W] == {CPT_REF_W{1'b0}} && !pends[i];
    end
  end

  function automatic [CPT_WAYS-1:0] set_free(input [CPT_SETS-1:0] oh);
    integer s;
    set_free = {CPT_WAYS{1'b0}};
    for (s = 0; s < CPT_SETS; s = s + 1) begin
      set_free = set_free | ({CPT_WAYS{oh[s]}} & free_lines[s*CPT_WAYS+:CPT_WAYS]);
    end
  endfunction

  function automatic [CPT_WAYS-1:0] set_hits(input [CPT_SETS-1:0] oh);
    integer s;
    set_hits = {CPT_WAYS{1'b0}};
    for (s = 0; s < CPT_SETS; s = s + 1) begin
      set_hits = set_hits | ({CPT_WAYS{oh[s]}} & hits[s*CPT_WAYS+:CPT_WAYS]);
    end
  endfunction

  // an unheld owned line of the lookup pass misses and has a victim: a way of its set with a
  // zero count, pend clear and no match by an unheld lookup of this pass in that set
  reg [CPT_LANES-1:0] unheld;
  reg [CPT_LANES*CPT_WAYS-1:0] way_hit;
  reg [CPT_LANES-1:0] need;
  always @(*) begin : offer_rule
    integer l;
    integer m;
    integer w;
    integer e;
    reg [CPT_WAYS*TAG_W-1:0] read_tags;
    reg [CPT_WAYS-1:0] read_hits;
    reg [CPT_WAYS-1:0] read_free;
    reg [CPT_WAYS-1:0] matched;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + TBANK;
      unheld[l] = own[e] && !u_dut.tag_held_q[e];
      read_tags = set_tags(set_oh[e*CPT_SETS+:CPT_SETS]);
      read_hits = set_hits(set_oh[e*CPT_SETS+:CPT_SETS]);
      for (w = 0; w < CPT_WAYS; w = w + 1) begin
        way_hit[l*CPT_WAYS+w] = read_hits[w] && read_tags[w*TAG_W+:TAG_W] == {eclass, addr[e*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W]};
      end
    end
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      e = l * CPT_TBANKS + TBANK;
      read_free = set_free(set_oh[e*CPT_SETS+:CPT_SETS]);
      matched = {CPT_WAYS{1'b0}};
      for (m = 0; m < CPT_LANES; m = m + 1) begin
        if (unheld[m] && set[(m*CPT_TBANKS+TBANK)*CPT_SET_W+:CPT_SET_W] == set[e*CPT_SET_W+:CPT_SET_W]) begin
          matched = matched | way_hit[m*CPT_WAYS+:CPT_WAYS];
        end
      end
      need[l] = unheld[l] && way_hit[l*CPT_WAYS+:CPT_WAYS] == {CPT_WAYS{1'b0}} && (read_free & ~matched) != {CPT_WAYS{1'b0}};
    end
  end

  reg [CPT_LANES-1:0] offered;
  always @(*) begin : offered_lines
    integer l;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      offered[l] = u_dut.tag_need_s1[l*CPT_TBANKS+TBANK];
    end
  end

  always @(*) begin
    if (rst_n) begin
      // a missing line with a victim is offered in every lookup cycle, and no other line is
      assert (offered == need);
    end
  end
`endif

`ifdef WAIT_TRACKERS
  // trackers, candidates and the registered beat
  wire [TRACKERS-1:0] busy = u_dut.u_fill.tag_busy_q;
  wire [SLOTS*TRACKERS-1:0] cand = u_dut.u_fill.tag_cand_q;
  wire [SLOTS-1:0] cand_any = u_dut.u_fill.tag_cand_any_q;
  wire bw_valid = u_dut.u_fill.tag_bw_valid_q;
  wire [CPT_TRK_W-1:0] bw_id = u_dut.u_fill.tag_bw_id_q;
  wire bw_last = u_dut.u_fill.tag_bw_last_q;
  wire [SLOTS-1:0] al_valid = u_dut.tag_al_valid_s1;

  // allocations are cut points here and keep to the rule that the grant task proves: the first k
  // offered trackers
  always @(*) begin : allocations
    integer k;
    for (k = 1; k < SLOTS; k = k + 1) begin
      if (al_valid[k]) assume (al_valid[k-1]);
    end
    assume ((al_valid & ~cand_any) == {SLOTS{1'b0}});
  end

  // the read channel never gives the last beat of one id in two cycles in a row, which AXI4 with
  // two beats a read and one read outstanding per id keeps
  reg last_q;
  reg [CPT_AXI_ID_W-1:0] last_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 1'b0;
      last_id_q <= {CPT_AXI_ID_W{1'b0}};
    end else begin
      last_q <= fb_valid && fb_last;
      last_id_q <= fb_id;
    end
  end

  always @(*) begin
    if (fb_valid && fb_last && last_q) assume (fb_id != last_id_q);
  end

  wire beat_ok = !(bw_valid && bw_last) || (bw_id < TRACKERS && busy[bw_id] && last_q && last_id_q == bw_id);

  // candidates: one-hot free trackers, distinct, in a run from the first and in ascending order,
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
    // a released tracker is merged in by its number, which needs the order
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

  // the candidates are distinct free trackers, fewer than four only when every free tracker is
  // one, so exactly min(4, free trackers) slots are offered, and an allocation of the first k
  // offered slots takes k distinct free trackers. The counts follow from cand_ok and are not
  // summed here, to keep 96-bit tallies out of the induction
  always @(*) begin
    if (rst_n) begin
      assert (beat_ok);
      assert (cand_ok);
      assert (u_dut.tag_trk_free == cand_any);
      assert ((u_dut.u_fill.tag_al_oh & busy) == {TRACKERS{1'b0}});
    end
  end
`endif

`ifdef WAIT_GRANT
  // the offers of the tag banks and the offered slots are cut points, the slots a run from the
  // first as the trackers task proves
  wire [SLOTS-1:0] slot_free = u_dut.tag_trk_free;

  always @(*) begin : runs
    integer k;
    for (k = 1; k < SLOTS; k = k + 1) begin
      if (slot_free[k]) assume (slot_free[k-1]);
    end
  end

  reg [CPT_TBANKS-1:0] offer;
  reg [COUNT_W-1:0] offers;
  reg [COUNT_W-1:0] granted;
  reg [COUNT_W-1:0] limit;
  reg [COUNT_W-1:0] slots;
  always @(*) begin : tallies
    integer t;
    integer l;
    integer k;
    offers = {COUNT_W{1'b0}};
    granted = {COUNT_W{1'b0}};
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      offer[t] = 1'b0;
      for (l = 0; l < CPT_LANES; l = l + 1) offer[t] = offer[t] | u_dut.tag_need_s1[l*CPT_TBANKS+t];
      offers  = offers + offer[t];
      granted = granted + u_dut.tag_bank_al_s1[t];
    end
    limit = {COUNT_W{1'b0}};
    slots = {COUNT_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      limit = limit + slot_free[k];
      slots = slots + u_dut.tag_al_valid_s1[k];
    end
  end

  // one line granted per allocating tag bank, the lowest lane that it offers
  reg grant_ok;
  always @(*) begin : grants
    integer t;
    integer l;
    integer m;
    integer g;
    grant_ok = 1'b1;
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      g = 0;
      for (l = 0; l < CPT_LANES; l = l + 1) begin
        if (u_dut.tag_grant_s1[l*CPT_TBANKS+t]) begin
          g = g + 1;
          if (!u_dut.tag_need_s1[l*CPT_TBANKS+t]) grant_ok = 1'b0;
          for (m = 0; m < l; m = m + 1) begin
            if (u_dut.tag_need_s1[m*CPT_TBANKS+t]) grant_ok = 1'b0;
          end
        end
      end
      if (g != (u_dut.tag_bank_al_s1[t] ? 1 : 0)) grant_ok = 1'b0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // exactly min(offered slots, offering tag banks) tag banks allocate, one slot each, so a
      // tracker is taken whenever one is offered and a tag bank offers
      assert (granted == (offers < limit ? offers : limit));
      assert (slots == granted);
      assert ((u_dut.tag_al_valid_s1 & ~slot_free) == {SLOTS{1'b0}});
      assert (grant_ok);
    end
  end
`endif

`ifdef WAIT_BOUND
  // cycles of the lookup pass at the lookup stage, zero in its first lookup cycle
  localparam AGE_W = 6;
  localparam integer SETTLE = FILL > RELEASE ? FILL : RELEASE;
  localparam integer BOUND = SETTLE + 8;
  reg [AGE_W-1:0] age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= {AGE_W{1'b0}};
    end else if (!lookup || u_dut.tag_done_s1) begin
      age_q <= {AGE_W{1'b0}};
    end else if (age_q != {AGE_W{1'b1}}) begin
      age_q <= age_q + 1'b1;
    end
  end

  // the tag bank outputs and the tracker offer are cut points, and two premises are assumed, not
  // proved: from SETTLE cycles after the first lookup cycle every unheld line of the pass hits or
  // has a victim, because every earlier fill has completed and every reference of the passes ahead
  // has been released, and from FILL cycles four slots are offered, because at least 64 trackers
  // are free
  always @(*) begin
    if (rst_n && lookup && age_q >= SETTLE) begin
      assume ((u_dut.tag_lookup_s1 & ~u_dut.tag_hit_s1 & ~u_dut.tag_vic_ok_s1) == {ENTRIES{1'b0}});
    end
    if (rst_n && lookup && age_q >= FILL) begin
      assume (u_dut.tag_trk_free == {SLOTS{1'b1}});
    end
  end

  // unheld lines of the lookup pass per tag bank, and the cycles that the allocation order (the
  // first four offering tag banks, one line each) needs for them when every line offers
  reg [3*CPT_TBANKS-1:0] left;
  reg [3:0] cycles;
  always @(*) begin : greedy
    integer t;
    integer l;
    integer n;
    integer k;
    reg [3*CPT_TBANKS-1:0] rest;
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      left[t*3+:3] = 3'd0;
      for (l = 0; l < CPT_LANES; l = l + 1) begin
        left[t*3+:3] = left[t*3+:3] + (lookup && u_dut.tag_own_s1[l*CPT_TBANKS+t] && !u_dut.tag_held_q[l*CPT_TBANKS+t]);
      end
    end
    rest = left;
    cycles = 4'd0;
    for (n = 0; n < 8; n = n + 1) begin
      if (rest != {3 * CPT_TBANKS{1'b0}}) cycles = cycles + 1'b1;
      k = 0;
      for (t = 0; t < CPT_TBANKS; t = t + 1) begin
        if (rest[t*3+:3] != 3'd0 && k < SLOTS) begin
          rest[t*3+:3] = rest[t*3+:3] - 1'b1;
          k = k + 1;
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (buffer_ok);
      assert (!lookup || age_q < SETTLE || cycles == 4'd0 || age_q - SETTLE + cycles <= 8);
      // the counter property
      assert (!lookup || age_q < BOUND - 1 || u_dut.tag_all_held_s1);
      // the bound is reached: a pass still takes lines in the last cycle of the window
      cover (lookup && age_q == BOUND - 1 && (u_dut.tag_own_s1 & ~u_dut.tag_held_q) != {ENTRIES{1'b0}});
    end
  end
`endif

endmodule
