module cpt_tag_link_formal (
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

  localparam CREDITS = CPT_PEND_DEPTH;
  localparam ENTRIES = CPT_PASS_LINES;
  localparam HELD_W = 2;
  localparam OUT_W = 8;
  localparam TAG_W = CPT_ECLASS_W + CPT_LINE_ADDR_W;
  localparam LINES_PER_TB = CPT_SETS * CPT_WAYS;
  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  // line fields of a pass as the harness keeps them: {eclass, err, line entries}
  localparam SH_W = CPT_ECLASS_W + 1 + ENTRIES * LE_W;
  localparam COUNT_W = 8;
  // with LINK_NARROW every line address and stored tag has its bits above the lowest two at zero,
  // which leaves four addresses in each of four element sizes, more than the four lanes and four
  // ways of a set can tell apart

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

  // start in reset
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // cpt_data returns a pending queue credit only for a pass that it holds
  reg [OUT_W-1:0] pending_q;
  always @(*) begin
    if (rst_n && pd_credit) begin
      assume (pending_q != {OUT_W{1'b0}});
    end
  end

  // passes taken on ps and not yet sent on pd, kept in a ring of four by their line fields
  reg [HELD_W-1:0] held_q;
  reg [1:0] ring_wr_q;
  reg [1:0] ring_rd_q;
  reg [SH_W-1:0] ring0_q;
  reg [SH_W-1:0] ring1_q;
  reg [SH_W-1:0] ring2_q;
  reg [SH_W-1:0] ring3_q;
  reg head_seen_q;
  reg settled_q;
  wire accept = ps_valid && ps_ready;
  wire [SH_W-1:0] ps_fields = {
    ps_data[PS_ECLASS_LSB+:CPT_ECLASS_W], ps_data[PS_ERR_BIT], ps_data[PS_LINE_LSB+:ENTRIES*LE_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {OUT_W{1'b0}};
      held_q <= {HELD_W{1'b0}};
      ring_wr_q <= 2'd0;
      ring_rd_q <= 2'd0;
      head_seen_q <= 1'b0;
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      pending_q <= pending_q + pd_valid - pd_credit;
      held_q <= held_q + accept - pd_valid;
      ring_wr_q <= ring_wr_q + accept;
      ring_rd_q <= ring_rd_q + pd_valid;
      head_seen_q <= (held_q - pd_valid) != {HELD_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (accept && (ring_wr_q == 2'd0)) begin
      ring0_q <= ps_fields;
    end
    if (accept && (ring_wr_q == 2'd1)) begin
      ring1_q <= ps_fields;
    end
    if (accept && (ring_wr_q == 2'd2)) begin
      ring2_q <= ps_fields;
    end
    if (accept && (ring_wr_q == 2'd3)) begin
      ring3_q <= ps_fields;
    end
  end

  function [SH_W-1:0] ring_entry;
    input [1:0] index;
    begin
      case (index)
        2'd0: ring_entry = ring0_q;
        2'd1: ring_entry = ring1_q;
        2'd2: ring_entry = ring2_q;
        default: ring_entry = ring3_q;
      endcase
    end
  endfunction

  // the lookup pass is the oldest taken and not yet sent; it is new when the pass before it
  // left at the last edge or the lookup stage was empty
  wire [HELD_W-1:0] lookup_count = held_q - pd_valid;
  wire lookup = lookup_count != {HELD_W{1'b0}};
  wire lookup_first = lookup && (pd_valid || !head_seen_q);
  wire [1:0] head_index = ring_rd_q + pd_valid;
  wire [SH_W-1:0] head_fields = ring_entry(head_index);
  wire [CPT_ECLASS_W-1:0] head_eclass = head_fields[SH_W-1-:CPT_ECLASS_W];
  wire head_err = head_fields[ENTRIES*LE_W];

  // line state of every tag bank, index (tbank * 16 + set) * 4 + way
  wire [CPT_LINES-1:0] st_hit;
  wire [CPT_LINES-1:0] st_pend;
  wire [CPT_LINES*TAG_W-1:0] st_tag;
  wire [CPT_LINES*CPT_REF_W-1:0] st_cnt;
  genvar gt;
  generate
    for (gt = 0; gt < CPT_TBANKS; gt = gt + 1) begin : gen_state
      assign st_hit[gt*LINES_PER_TB+:LINES_PER_TB] = u_dut.gen_bank[gt].u_bank.tag_hit_q;
      assign st_pend[gt*LINES_PER_TB+:LINES_PER_TB] = u_dut.gen_bank[gt].u_bank.tag_pend_q;
      assign st_tag[gt*LINES_PER_TB*TAG_W+:LINES_PER_TB*TAG_W] = u_dut.gen_bank[gt].u_bank.tag_tags_q;
      assign st_cnt[gt*LINES_PER_TB*CPT_REF_W+:LINES_PER_TB*CPT_REF_W] = u_dut.gen_bank[gt].u_bank.tag_cnt_q;
    end
  endgenerate

`ifdef LINK_NARROW
  always @(*) begin : narrow
    integer e;
    integer i;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      assume (ps_data[PS_LINE_LSB+e*LE_W+LE_ADDR_LSB+2+:CPT_LINE_ADDR_W-2] == {CPT_LINE_ADDR_W - 2{1'b0}});
    end
    for (i = 0; i < CPT_LINES; i = i + 1) begin
      assume (st_tag[i*TAG_W+2+:CPT_LINE_ADDR_W-2] == {CPT_LINE_ADDR_W - 2{1'b0}});
    end
  end
`endif

  // lines with a zero count and no pend
  reg [CPT_LINES-1:0] st_free;
  always @(*) begin : free_lines
    integer i;
    for (i = 0; i < CPT_LINES; i = i + 1) begin
      st_free[i] = (st_cnt[i*CPT_REF_W+:CPT_REF_W] == {CPT_REF_W{1'b0}}) && !st_pend[i];
    end
  end

  // the lines of the lookup pass by the placement rule: an entry reads the line of its address
  // and element size in its own tag bank and set, and the lowest lane that names a line in a
  // tag bank owns it
  reg [ENTRIES-1:0] head_valid;
  reg [ENTRIES-1:0] head_own;
  reg [ENTRIES-1:0] head_hit;
  reg [ENTRIES*CPT_WAYS-1:0] head_way_hit;
  reg [ENTRIES*CPT_WAYS-1:0] head_way_free;
  always @(*) begin : placement
    integer e;
    integer m;
    integer w;
    integer t;
    integer c;
    integer line;
    reg [CPT_LINE_ADDR_W-1:0] address;
    reg [CPT_SET_W-1:0] set;
    reg [TAG_W-1:0] way_tag;
    reg way_hit;
    reg way_free;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      t = e % CPT_TBANKS;
      address = head_fields[e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
      set = head_fields[e*LE_W+LE_SET_LSB+:CPT_SET_W];
      head_valid[e] = head_fields[e*LE_W+LE_VALID_BIT] && !head_err;
      head_own[e] = head_valid[e];
      for (m = t; m < e; m = m + CPT_TBANKS) begin
        if (head_fields[m*LE_W+LE_VALID_BIT] &&
            (head_fields[m*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W] == address) &&
            (head_fields[m*LE_W+LE_SET_LSB+:CPT_SET_W] == set)) begin
          head_own[e] = 1'b0;
        end
      end
      for (w = 0; w < CPT_WAYS; w = w + 1) begin
        way_tag  = {TAG_W{1'b0}};
        way_hit  = 1'b0;
        way_free = 1'b0;
        for (c = 0; c < CPT_SETS; c = c + 1) begin
          line = (t * CPT_SETS + c) * CPT_WAYS + w;
          way_tag = way_tag | ({TAG_W{set == c}} & st_tag[line*TAG_W+:TAG_W]);
          way_hit = way_hit | ((set == c) && st_hit[line]);
          way_free = way_free | ((set == c) && st_free[line]);
        end
        head_way_hit[e*CPT_WAYS+w] = head_valid[e] && way_hit && (way_tag == {head_eclass, address});
        head_way_free[e*CPT_WAYS+w] = way_free;
      end
      head_hit[e] = |head_way_hit[e*CPT_WAYS+:CPT_WAYS];
    end
  end

  // tracker state
  wire [CPT_TRACKERS-1:0] trk_busy = u_dut.u_fill.tag_busy_q;
  wire [SLOTS*CPT_TRACKERS-1:0] trk_cand = u_dut.u_fill.tag_cand_q;
  wire [SLOTS-1:0] trk_cand_any = u_dut.u_fill.tag_cand_any_q;
  wire fr_taken = fr_valid && fr_ready;

  // the lowest free trackers, peeled off one by one
  reg [SLOTS*CPT_TRACKERS-1:0] rank_oh;
  reg [SLOTS-1:0] free_ge;
  always @(*) begin : rank_map
    integer k;
    reg [CPT_TRACKERS-1:0] left;
    left = ~trk_busy;
    for (k = 0; k < SLOTS; k = k + 1) begin
      rank_oh[k*CPT_TRACKERS+:CPT_TRACKERS] = left & (~left + 1'b1);
      free_ge[k] = |left;
      left = left & ~rank_oh[k*CPT_TRACKERS+:CPT_TRACKERS];
    end
  end

  // every fill read is answered with two beats on its own id, the last marked, and only after
  // its request was taken; phase 1 waits for the first beat and phase 2 for the last
  reg [CPT_TRACKERS*2-1:0] phase_q;
  wire [1:0] fb_phase = phase_q[fb_id[CPT_TRK_W-1:0]*2+:2];
  always @(*) begin
    if (rst_n && fb_valid) begin
      assume (fb_id < CPT_TRACKERS);
      assume (fb_phase != 2'd0);
      assume (fb_last == (fb_phase == 2'd2));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {CPT_TRACKERS * 2{1'b0}};
    end else begin
      if (fb_valid) begin
        phase_q[fb_id[CPT_TRK_W-1:0]*2+:2] <= fb_last ? 2'd0 : 2'd2;
      end
      if (fr_taken) begin
        phase_q[fr_id*2+:2] <= 2'd1;
      end
    end
  end

`ifdef LINK_ALLOC
  // victims: a way of the entry's set that has a zero count, no pend and is not matched by a
  // lookup of this pass in that set
  reg [ENTRIES-1:0] unheld;
  reg [ENTRIES-1:0] victim;
  reg [ENTRIES-1:0] need;
  reg [CPT_TBANKS-1:0] offer;
  reg [COUNT_W-1:0] offers;
  always @(*) begin : victims
    integer e;
    integer m;
    integer w;
    integer t;
    reg [CPT_SET_W-1:0] set;
    reg matched;
    offers = {COUNT_W{1'b0}};
    unheld = head_own & ~u_dut.tag_held_q & {ENTRIES{lookup}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      t = e % CPT_TBANKS;
      set = head_fields[e*LE_W+LE_SET_LSB+:CPT_SET_W];
      victim[e] = 1'b0;
      for (w = 0; w < CPT_WAYS; w = w + 1) begin
        matched = 1'b0;
        for (m = t; m < ENTRIES; m = m + CPT_TBANKS) begin
          if (unheld[m] && head_way_hit[m*CPT_WAYS+w] &&
              (head_fields[m*LE_W+LE_SET_LSB+:CPT_SET_W] == set)) begin
            matched = 1'b1;
          end
        end
        if (head_way_free[e*CPT_WAYS+w] && !matched) begin
          victim[e] = 1'b1;
        end
      end
      need[e] = unheld[e] && !head_hit[e] && victim[e];
    end
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      offer[t] = 1'b0;
      for (e = t; e < ENTRIES; e = e + CPT_TBANKS) begin
        offer[t] = offer[t] | need[e];
      end
      offers = offers + offer[t];
    end
  end

  reg [COUNT_W-1:0] granted;
  always @(*) begin : grant_count
    integer t;
    granted = {COUNT_W{1'b0}};
    for (t = 0; t < CPT_TBANKS; t = t + 1) begin
      granted = granted + u_dut.tag_bank_al_s1[t];
    end
  end

  wire [COUNT_W-1:0] limit = free_ge[0] + free_ge[1] + free_ge[2] + free_ge[3];
  wire [COUNT_W-1:0] expected = (offers < limit) ? offers : limit;

  always @(*) begin
    if (rst_n) begin
      // a miss with a victim is a candidate for allocation exactly in its own cycle, and every
      // cycle allocates one line in each of the first offering tag banks, as many as there are
      // free trackers, at most four
      assert (u_dut.tag_need_s1 == need);
      assert (granted == expected);
      cover (lookup_first && (granted == 3'd4) && (offers == 4'd8));
      cover (lookup && (offers > granted) && (unheld & ~head_hit & ~victim) != {ENTRIES{1'b0}});
    end
  end
`endif

`ifdef LINK_INDUCTION
  // induction invariants: the harness against the input buffer, the pending queue credits and the
  // tracker list
  wire [1:0] buf_count = u_dut.tag_buf_count_q;
  wire buf_rd = u_dut.tag_buf_rd_q;

  function [SH_W-1:0] buffer_fields;
    input [PS_W-1:0] pass;
    begin
      buffer_fields = {
        pass[PS_ECLASS_LSB+:CPT_ECLASS_W], pass[PS_ERR_BIT], pass[PS_LINE_LSB+:ENTRIES*LE_W]
      };
    end
  endfunction

  // owner lanes and one-hot sets of a buffered pass, by the harness rule
  function [ENTRIES*CPT_SETS+ENTRIES-1:0] buffer_lookup;
    input [SH_W-1:0] fields;
    integer e;
    integer m;
    integer c;
    reg [CPT_SET_W-1:0] set;
    begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        set = fields[e*LE_W+LE_SET_LSB+:CPT_SET_W];
        for (c = 0; c < CPT_SETS; c = c + 1) begin
          buffer_lookup[ENTRIES+e*CPT_SETS+c] = set == c;
        end
        buffer_lookup[e] = fields[e*LE_W+LE_VALID_BIT] && !fields[ENTRIES*LE_W];
        for (m = e % CPT_TBANKS; m < e; m = m + CPT_TBANKS) begin
          if (fields[m*LE_W+LE_VALID_BIT] &&
              (fields[m*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W] == fields[e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W]) &&
              (fields[m*LE_W+LE_SET_LSB+:CPT_SET_W] == set)) begin
            buffer_lookup[e] = 1'b0;
          end
        end
      end
    end
  endfunction

  wire [SH_W-1:0] buf0_fields = buffer_fields(u_dut.tag_buf0_pass_q);
  wire [SH_W-1:0] buf1_fields = buffer_fields(u_dut.tag_buf1_pass_q);
  wire [SH_W-1:0] head_stored = buf_rd ? buf1_fields : buf0_fields;
  wire [SH_W-1:0] next_stored = buf_rd ? buf0_fields : buf1_fields;
  wire [ENTRIES*CPT_SETS+ENTRIES-1:0] buf0_lookup = {u_dut.tag_buf0_set_oh_q, u_dut.tag_buf0_own_q};
  wire [ENTRIES*CPT_SETS+ENTRIES-1:0] buf1_lookup = {u_dut.tag_buf1_set_oh_q, u_dut.tag_buf1_own_q};
  wire [ENTRIES*CPT_SETS+ENTRIES-1:0] head_lookup = buf_rd ? buf1_lookup : buf0_lookup;
  wire [ENTRIES*CPT_SETS+ENTRIES-1:0] next_lookup = buf_rd ? buf0_lookup : buf1_lookup;

  always @(*) begin : invariants
    integer k;
    if (rst_n) begin
      // buffer and credits
      assert ({1'b0, u_dut.tag_credit_q} + {1'b0, pending_q} + pd_valid == CREDITS);
      assert (held_q == buf_count + pd_valid);
      assert (buf_count <= 2'd2);
      assert (u_dut.tag_buf_wr_q == (buf_rd ^ buf_count[0]));
      assert (u_dut.tag_buf_rd_entry_q == {ENTRIES{buf_rd}});
      assert (ring_wr_q == ring_rd_q + held_q);
      assert (settled_q || (!ps_ready && (held_q == {HELD_W{1'b0}})));
      if (settled_q) begin
        assert (ps_ready == (buf_count != 2'd2));
      end
      assert (head_seen_q || !pd_valid);
      if (buf_count != 2'd0) begin
        assert (head_stored == head_fields);
        assert (head_lookup == buffer_lookup(head_fields));
      end
      if (buf_count == 2'd2) begin
        assert (next_stored == ring_entry(head_index + 2'd1));
        assert (next_lookup == buffer_lookup(ring_entry(head_index + 2'd1)));
      end
      if (!lookup || lookup_first) begin
        assert (u_dut.tag_held_q == {ENTRIES{1'b0}});
      end

      // the candidates are the lowest free trackers
      for (k = 0; k < SLOTS; k = k + 1) begin
        assert (trk_cand_any[k] == free_ge[k]);
        if (free_ge[k]) begin
          assert (trk_cand[k*CPT_TRACKERS+:CPT_TRACKERS] == rank_oh[k*CPT_TRACKERS+:CPT_TRACKERS]);
        end
      end

    end
  end
`endif

endmodule
