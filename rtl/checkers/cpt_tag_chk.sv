module cpt_tag_chk (
    clk,
    rst_n,
    ps_valid,
    ps_data,
    ps_ready,
    pd_valid,
    pd_data,
    pd_credit,
    line_pend,
    rel_valid,
    fr_valid,
    fr_ready,
    fr_id,
    fr_line,
    fb_valid,
    fb_id,
    fb_last,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    credit,
    line_alloc,
    line_inc,
    line_dec,
    line_cnt,
    trk_busy,
    trk_alloc,
    trk_cand,
    trk_cand_any,
    buf_rd,
    buf_rd_entry,
    line_hit,
    line_tag,
    held,
    own,
    hit,
    grant,
    all_held,
    need,
    bank_alloc
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int LINES = CPT_TBANKS * CPT_SETS * CPT_WAYS;
  localparam int ORDER_W = CPT_SLOT_W + 2;
  localparam int LINES_PER_TB = CPT_SETS * CPT_WAYS;
  localparam int ORDER_DEPTH = 4;
  localparam int REF_LIMIT = CPT_PEND_DEPTH + 1;
  localparam int TAG_W = CPT_ECLASS_W + CPT_LINE_ADDR_W;
  localparam int ENTRIES = CPT_PASS_LINES;
  localparam int FIELDS_W = CPT_ECLASS_W + 1 + ENTRIES * LE_W;

  input logic clk;
  input logic rst_n;
  input logic ps_valid;
  input logic [PS_W-1:0] ps_data;
  input logic ps_ready;
  input logic pd_valid;
  input logic [PD_W-1:0] pd_data;
  input logic pd_credit;
  input logic [LINES-1:0] line_pend;
  input logic [CPT_PASS_LINES-1:0] rel_valid;
  input logic fr_valid;
  input logic fr_ready;
  input logic [CPT_TRK_W-1:0] fr_id;
  input logic [CPT_LINE_ADDR_W-1:0] fr_line;
  input logic fb_valid;
  input logic [CPT_AXI_ID_W-1:0] fb_id;
  input logic fb_last;
  input logic fw_valid;
  input logic [CPT_TBANK_W-1:0] fw_tbank;
  input logic [CPT_SETWAY_W-1:0] fw_setway;
  input logic fw_beat;
  input logic [7:0] credit;
  input logic [LINES-1:0] line_alloc;
  input logic [LINES-1:0] line_inc;
  input logic [LINES-1:0] line_dec;
  input logic [LINES*CPT_REF_W-1:0] line_cnt;
  input logic [CPT_TRACKERS-1:0] trk_busy;
  input logic [CPT_TRACKERS-1:0] trk_alloc;
  input logic [CPT_FILLS_PER_CYCLE*CPT_TRACKERS-1:0] trk_cand;
  input logic [CPT_FILLS_PER_CYCLE-1:0] trk_cand_any;
  input logic buf_rd;
  input logic [CPT_PASS_LINES-1:0] buf_rd_entry;
  input logic [LINES-1:0] line_hit;
  input logic [LINES*TAG_W-1:0] line_tag;
  input logic [CPT_PASS_LINES-1:0] held;
  input logic [CPT_PASS_LINES-1:0] own;
  input logic [CPT_PASS_LINES-1:0] hit;
  input logic [CPT_PASS_LINES-1:0] grant;
  input logic all_held;
  input logic [CPT_PASS_LINES-1:0] need;
  input logic [CPT_TBANKS-1:0] bank_alloc;

  // rst_n is used only as an asynchronous reset, so assertions are gated by a flop it clears
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  wire active = out_of_reset;

  // per-line views
  logic [LINES-1:0] cnt_zero;
  logic [LINES-1:0] cnt_over;
  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      cnt_zero[i] = line_cnt[i*CPT_REF_W+:CPT_REF_W] == '0;
      cnt_over[i] = line_cnt[i*CPT_REF_W+:CPT_REF_W] > CPT_REF_W'(REF_LIMIT);
    end
  end

  // beats seen per fill ID
  logic [CPT_TRACKERS-1:0] first_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= '0;
    end else if (fb_valid && fb_id < CPT_TRACKERS) begin
      first_seen[fb_id] <= !fb_last;
    end
  end

  // line whose pend may clear at this edge: the last beat written in this cycle
  logic [LINES-1:0] pend_may_clear;
  always_comb begin
    pend_may_clear = '0;
    if (fw_valid && fw_beat) begin
      pend_may_clear[{fw_tbank, fw_setway}] = 1'b1;
    end
  end

  // pass order: slot and flags of every accepted pass, in order
  logic [ORDER_W-1:0] order_q[ORDER_DEPTH];
  logic [FIELDS_W-1:0] fields_q[ORDER_DEPTH];
  wire [FIELDS_W-1:0] fields_in = {
    ps_data[PS_ECLASS_LSB+:CPT_ECLASS_W], ps_data[PS_ERR_BIT], ps_data[PS_LINE_LSB+:ENTRIES*LE_W]
  };
  logic [1:0] order_wr;
  logic [1:0] order_rd;
  logic [2:0] order_count;
  wire [ORDER_W-1:0] order_in = {
    ps_data[PS_SLOT_LSB+:CPT_SLOT_W], ps_data[PS_QFIRST_BIT], ps_data[PS_QLAST_BIT]
  };
  wire [ORDER_W-1:0] order_out = {
    pd_data[PD_SLOT_LSB+:CPT_SLOT_W], pd_data[PD_QFIRST_BIT], pd_data[PD_QLAST_BIT]
  };
  wire ps_fire = ps_valid && ps_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (ps_fire) begin
        order_q[order_wr] <= order_in;
        fields_q[order_wr] <= fields_in;
        order_wr <= order_wr + 2'd1;
      end
      if (pd_valid) begin
        order_rd <= order_rd + 2'd1;
      end
      order_count <= order_count + 3'(ps_fire) - 3'(pd_valid);
    end
  end

  // handshakes
  a_ps_hold :
  assert property (@(posedge clk) disable iff (!active)
    ps_valid && !ps_ready |=> ps_valid && $stable(
      ps_data
  ));
  a_ps_ready_only_while_waiting :
  assert property (@(posedge clk) disable iff (!active) !ps_ready |-> order_count >= 3'd2);
  a_fr_hold :
  assert property (@(posedge clk) disable iff (!active)
    fr_valid && !fr_ready |=> fr_valid && $stable(
      fr_id
  ) && $stable(
      fr_line
  ));
  a_fr_busy :
  assert property (@(posedge clk) disable iff (!active) fr_valid |-> trk_busy[fr_id]);
  a_pd_credit :
  assert property (@(posedge clk) disable iff (!active) pd_valid |-> credit < CPT_PEND_DEPTH);
  a_pd_credit_return :
  assert property (@(posedge clk) disable iff (!active) pd_credit |-> credit < CPT_PEND_DEPTH);
  a_fb_id :
  assert property (@(posedge clk) disable iff (!active) fb_valid |-> fb_id < CPT_TRACKERS);
  a_fb_order :
  assert property (@(posedge clk) disable iff (!active)
    fb_valid && fb_id < CPT_TRACKERS |-> fb_last == first_seen[fb_id]);
  a_fb_allocated :
  assert property (@(posedge clk) disable iff (!active)
    fb_valid && fb_id < CPT_TRACKERS |-> trk_busy[fb_id]);
  // checked from the second edge of a reset, because flops come up random in simulation and the
  // edge-modelled clear only acts at the first edge when reset starts low
  a_reset_closed :
  assert property (@(posedge clk) !active ##1 !active |-> !ps_ready && !pd_valid && !fr_valid && !fw_valid);

  // lines
  a_victim_free :
  assert property (@(posedge clk) disable iff (!active)
    (line_alloc & ~(cnt_zero & ~line_pend & ~line_inc)) == '0);
  a_count_limit :
  assert property (@(posedge clk) disable iff (!active) cnt_over == '0);
  a_release_nonzero :
  assert property (@(posedge clk) disable iff (!active) (line_dec & cnt_zero) == '0);
  a_release_single :
  assert property (@(posedge clk) disable iff (!active) $countones(
      rel_valid
  ) == $countones(
      line_dec
  ));
  a_pend_referenced :
  assert property (@(posedge clk) disable iff (!active) (line_pend & cnt_zero) == '0);
  a_pend_clear_at_write :
  assert property (@(posedge clk) disable iff (!active) ($past(
      line_pend
  ) & ~line_pend & ~$past(
      pend_may_clear
  )) == '0);

  // at most one allocation per tag bank and cycle
  logic [CPT_TBANKS-1:0] bank_multi;
  always_comb begin
    for (int t = 0; t < CPT_TBANKS; t++) begin
      bank_multi[t] = $countones(line_alloc[t*LINES_PER_TB+:LINES_PER_TB]) > 1;
    end
  end

  a_alloc_per_bank :
  assert property (@(posedge clk) disable iff (!active) bank_multi == '0);
  a_write_pending :
  assert property (@(posedge clk) disable iff (!active) fw_valid |-> line_pend[{
    fw_tbank, fw_setway
  }]);

  // trackers and credits
  a_tracker_once :
  assert property (@(posedge clk) disable iff (!active) (trk_alloc & trk_busy) == '0);
  a_alloc_limit :
  assert property (@(posedge clk) disable iff (!active) $countones(
      trk_alloc
  ) <= CPT_FILLS_PER_CYCLE);
  a_alloc_tracker_per_line :
  assert property (@(posedge clk) disable iff (!active) $countones(
      trk_alloc
  ) == $countones(
      line_alloc
  ));
  a_busy_is_pending :
  assert property (@(posedge clk) disable iff (!active) $countones(
      trk_busy
  ) == $countones(
      line_pend
  ));
  a_credit_limit :
  assert property (@(posedge clk) disable iff (!active) credit <= CPT_PEND_DEPTH);

  // passes leave in order
  a_order :
  assert property (@(posedge clk) disable iff (!active)
    pd_valid |-> order_count != '0 && order_out == order_q[order_rd]);
  a_order_depth :
  assert property (@(posedge clk) disable iff (!active) order_count <= 3'd3);


  // tracker candidates are the four lowest free trackers
  logic [CPT_FILLS_PER_CYCLE*CPT_TRACKERS-1:0] lowest_free;
  logic [CPT_FILLS_PER_CYCLE-1:0] lowest_any;
  always_comb begin
    int found;
    found = 0;
    lowest_free = '0;
    lowest_any = '0;
    for (int i = 0; i < CPT_TRACKERS; i++) begin
      if (!trk_busy[i] && found < CPT_FILLS_PER_CYCLE) begin
        lowest_free[found*CPT_TRACKERS+i] = 1'b1;
        lowest_any[found] = 1'b1;
        found++;
      end
    end
  end

  logic cand_match;
  always_comb begin
    cand_match = trk_cand_any == lowest_any;
    for (int k = 0; k < CPT_FILLS_PER_CYCLE; k++) begin
      if (lowest_any[k] && trk_cand[k*CPT_TRACKERS+:CPT_TRACKERS] != lowest_free[k*CPT_TRACKERS+:CPT_TRACKERS]) begin
        cand_match = 1'b0;
      end
    end
  end

  a_cand_lowest_free :
  assert property (@(posedge clk) disable iff (!active) cand_match);

  // lookup pass: the oldest accepted pass not yet on pd, new when the one before it left at the
  // last edge or the lookup stage was empty
  logic lookup_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_seen <= 1'b0;
    end else begin
      lookup_seen <= order_count != 3'(pd_valid);
    end
  end

  wire lookup = order_count != 3'(pd_valid);
  wire lookup_first = lookup && (pd_valid || !lookup_seen);
  wire [1:0] head_index = order_rd + 2'(pd_valid);
  wire [FIELDS_W-1:0] head = fields_q[head_index];
  wire [CPT_ECLASS_W-1:0] head_eclass = head[FIELDS_W-1-:CPT_ECLASS_W];
  wire head_err = head[ENTRIES*LE_W];

  // the placement rule on the lookup pass: an entry reads the line of its address and element
  // size in its own tag bank and set, the lowest lane naming a line in a tag bank owns it, and a
  // miss has a victim in a way of its set with a zero count, no pend and no match by this pass
  logic [ENTRIES-1:0] head_valid;
  logic [ENTRIES-1:0] head_own;
  logic [ENTRIES-1:0] head_hit;
  logic [ENTRIES*CPT_WAYS-1:0] head_way_hit;
  logic [ENTRIES-1:0] head_unheld;
  logic [ENTRIES-1:0] head_need;
  logic [CPT_TBANKS-1:0] head_offer;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      automatic int t = e % CPT_TBANKS;
      automatic logic [CPT_LINE_ADDR_W-1:0] address = head[e*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
      automatic logic [CPT_SET_W-1:0] set = head[e*LE_W+LE_SET_LSB+:CPT_SET_W];
      head_valid[e] = head[e*LE_W+LE_VALID_BIT] && !head_err;
      head_own[e]   = head_valid[e];
      for (int m = t; m < e; m += CPT_TBANKS) begin
        if (head[m*LE_W+LE_VALID_BIT] && head[m*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W] == address &&
            head[m*LE_W+LE_SET_LSB+:CPT_SET_W] == set) begin
          head_own[e] = 1'b0;
        end
      end
      for (int w = 0; w < CPT_WAYS; w++) begin
        automatic int line = (t * CPT_SETS + int'(set)) * CPT_WAYS + w;
        head_way_hit[e*CPT_WAYS+w] = head_valid[e] && line_hit[line] &&
            line_tag[line*TAG_W+:TAG_W] == {head_eclass, address};
      end
      head_hit[e] = |head_way_hit[e*CPT_WAYS+:CPT_WAYS];
    end
    head_unheld = head_own & ~held & {ENTRIES{lookup}};
    for (int e = 0; e < ENTRIES; e++) begin
      automatic int t = e % CPT_TBANKS;
      automatic logic [CPT_SET_W-1:0] set = head[e*LE_W+LE_SET_LSB+:CPT_SET_W];
      automatic logic victim = 1'b0;
      for (int w = 0; w < CPT_WAYS; w++) begin
        automatic logic [8:0] line = 9'((t * CPT_SETS + int'(set)) * CPT_WAYS + w);
        automatic logic matched = 1'b0;
        for (int m = t; m < ENTRIES; m += CPT_TBANKS) begin
          if (head_unheld[m] && head_way_hit[m*CPT_WAYS+w] && head[m*LE_W+LE_SET_LSB+:CPT_SET_W] == set) begin
            matched = 1'b1;
          end
        end
        if (cnt_zero[line] && !line_pend[line] && !matched) victim = 1'b1;
      end
      head_need[e] = head_unheld[e] && !head_hit[e] && victim;
    end
    for (int t = 0; t < CPT_TBANKS; t++) begin
      head_offer[t] = 1'b0;
      for (int e = t; e < ENTRIES; e += CPT_TBANKS) head_offer[t] |= head_need[e];
    end
  end

  wire head_all_hit = &(~head_valid | head_hit);
  wire [7:0] free_trackers = 8'($countones(~trk_busy));
  wire [7:0] offers = 8'($countones(head_offer));
  wire [7:0] grant_limit = free_trackers < 8'(CPT_FILLS_PER_CYCLE) ? free_trackers : 8'(CPT_FILLS_PER_CYCLE);
  wire [7:0] grants_expected = offers < grant_limit ? offers : grant_limit;

  // a pass whose lines all hit is all-held in its first lookup cycle; a miss with a victim is
  // offered in its own cycle, and each cycle allocates in as many offering tag banks as there are
  // free trackers, at most four
  a_hit_held_first :
  assert property (@(posedge clk) disable iff (!active) lookup_first && head_all_hit |-> all_held);
  // the same per entry, in every lookup cycle: an entry is looked up by the owner that the
  // placement rule gives, an owned line that hits is held or taken, and all-held is this rule
  // over the entries of the pass
  wire [ENTRIES-1:0] taken = own & (hit | grant);
  a_own_rule :
  assert property (@(posedge clk) disable iff (!active) lookup |-> own == head_own);
  a_hit_entry_held :
  assert property (@(posedge clk) disable iff (!active) lookup |-> (head_own & head_hit & ~held & ~taken) == '0);
  a_all_held_rule :
  assert property (@(posedge clk) disable iff (!active) all_held == &(~own | held | taken));
  a_need_victim :
  assert property (@(posedge clk) disable iff (!active) need == head_need);
  a_grant_count :
  assert property (@(posedge clk) disable iff (!active) 8'($countones(
      bank_alloc
  )) == grants_expected);

  // pend of a line: set at the edge of its allocation, cleared exactly at the edge after the last
  // beat of its fill is on fw, when both beats of the fill have been written
  logic [LINES*2-1:0] beats_written;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_written <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (line_alloc[i]) begin
          beats_written[i*2+:2] <= 2'd0;
        end else if (fw_valid && {fw_tbank, fw_setway} == 9'(i) && beats_written[i*2+:2] != 2'd3) begin
          beats_written[i*2+:2] <= beats_written[i*2+:2] + 2'd1;
        end
      end
    end
  end

  a_pend_set_at_alloc :
  assert property (@(posedge clk) disable iff (!active) ($past(
      line_alloc
  ) & ~line_pend) == '0 && (line_pend & ~$past(
      line_pend
  ) & ~$past(
      line_alloc
  )) == '0);
  a_pend_clear_after_last :
  assert property (@(posedge clk) disable iff (!active) ($past(pend_may_clear) & line_pend) == '0);
  a_pend_whole_fill :
  assert property (@(posedge clk) disable iff (!active)
    fw_valid && fw_beat |-> beats_written[{fw_tbank, fw_setway}*2+:2] == 2'd1);

  c_hit_held_first :
  cover property (@(posedge clk) disable iff (!active) lookup_first && head_all_hit && head_valid != '0);
  c_grant_limited :
  cover property (@(posedge clk) disable iff (!active) offers > grants_expected);

  // copies of the input buffer read pointer
  a_rd_copies :
  assert property (@(posedge clk) disable iff (!active) buf_rd_entry == {CPT_PASS_LINES{buf_rd}});

endmodule

bind cpt_tag cpt_tag_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ps_valid(ps_valid),
    .ps_data(ps_data),
    .ps_ready(ps_ready),
    .pd_valid(pd_valid),
    .pd_data(pd_data),
    .pd_credit(pd_credit),
    .line_pend(line_pend),
    .rel_valid(rel_valid),
    .fr_valid(fr_valid),
    .fr_ready(fr_ready),
    .fr_id(fr_id),
    .fr_line(fr_line),
    .fb_valid(fb_valid),
    .fb_id(fb_id),
    .fb_last(fb_last),
    .fw_valid(fw_valid),
    .fw_tbank(fw_tbank),
    .fw_setway(fw_setway),
    .fw_beat(fw_beat),
    .credit(tag_credit_q),
    .line_alloc({
      gen_bank[7].u_bank.tag_alloc_s1,
      gen_bank[6].u_bank.tag_alloc_s1,
      gen_bank[5].u_bank.tag_alloc_s1,
      gen_bank[4].u_bank.tag_alloc_s1,
      gen_bank[3].u_bank.tag_alloc_s1,
      gen_bank[2].u_bank.tag_alloc_s1,
      gen_bank[1].u_bank.tag_alloc_s1,
      gen_bank[0].u_bank.tag_alloc_s1
    }),
    .line_inc({
      gen_bank[7].u_bank.tag_inc_s1,
      gen_bank[6].u_bank.tag_inc_s1,
      gen_bank[5].u_bank.tag_inc_s1,
      gen_bank[4].u_bank.tag_inc_s1,
      gen_bank[3].u_bank.tag_inc_s1,
      gen_bank[2].u_bank.tag_inc_s1,
      gen_bank[1].u_bank.tag_inc_s1,
      gen_bank[0].u_bank.tag_inc_s1
    }),
    .line_dec({
      gen_bank[7].u_bank.tag_dec_s1,
      gen_bank[6].u_bank.tag_dec_s1,
      gen_bank[5].u_bank.tag_dec_s1,
      gen_bank[4].u_bank.tag_dec_s1,
      gen_bank[3].u_bank.tag_dec_s1,
      gen_bank[2].u_bank.tag_dec_s1,
      gen_bank[1].u_bank.tag_dec_s1,
      gen_bank[0].u_bank.tag_dec_s1
    }),
    .line_cnt({
      gen_bank[7].u_bank.tag_cnt_q,
      gen_bank[6].u_bank.tag_cnt_q,
      gen_bank[5].u_bank.tag_cnt_q,
      gen_bank[4].u_bank.tag_cnt_q,
      gen_bank[3].u_bank.tag_cnt_q,
      gen_bank[2].u_bank.tag_cnt_q,
      gen_bank[1].u_bank.tag_cnt_q,
      gen_bank[0].u_bank.tag_cnt_q
    }),
    .trk_busy(u_fill.tag_busy_q),
    .trk_alloc(u_fill.tag_al_oh),
    .trk_cand(u_fill.tag_cand_q),
    .trk_cand_any(u_fill.tag_cand_any_q),
    .buf_rd(tag_buf_rd_q),
    .buf_rd_entry(tag_buf_rd_entry_q),
    .line_hit({
      gen_bank[7].u_bank.tag_hit_q,
      gen_bank[6].u_bank.tag_hit_q,
      gen_bank[5].u_bank.tag_hit_q,
      gen_bank[4].u_bank.tag_hit_q,
      gen_bank[3].u_bank.tag_hit_q,
      gen_bank[2].u_bank.tag_hit_q,
      gen_bank[1].u_bank.tag_hit_q,
      gen_bank[0].u_bank.tag_hit_q
    }),
    .line_tag({
      gen_bank[7].u_bank.tag_tags_q,
      gen_bank[6].u_bank.tag_tags_q,
      gen_bank[5].u_bank.tag_tags_q,
      gen_bank[4].u_bank.tag_tags_q,
      gen_bank[3].u_bank.tag_tags_q,
      gen_bank[2].u_bank.tag_tags_q,
      gen_bank[1].u_bank.tag_tags_q,
      gen_bank[0].u_bank.tag_tags_q
    }),
    .held(tag_held_q),
    .own(tag_own_s1),
    .hit(tag_hit_s1),
    .grant(tag_grant_s1),
    .all_held(tag_all_held_s1),
    .need(tag_need_s1),
    .bank_alloc(tag_bank_al_s1)
);
