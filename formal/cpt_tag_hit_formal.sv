module cpt_tag_hit_formal #(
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
    pick_lane,
    pick_way
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam ENTRIES = CPT_PASS_LINES;
  localparam TAG_W = CPT_ECLASS_W + CPT_LINE_ADDR_W;
  localparam LANE_W = 2;
  localparam OUT_W = 8;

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
  // one lane and one way, held for the whole trace
  input [LANE_W-1:0] pick_lane;
  input [CPT_WAY_W-1:0] pick_way;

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

  // start in reset, picks constant
  reg first_q = 1'b1;
  reg [LANE_W-1:0] pick_lane_q;
  reg [CPT_WAY_W-1:0] pick_way_q;
  always @(posedge clk) begin
    first_q <= 1'b0;
    pick_lane_q <= pick_lane;
    pick_way_q <= pick_way;
  end
  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (pick_lane == pick_lane_q);
      assume (pick_way == pick_way_q);
    end
  end

  // input buffer
  wire [1:0] buf_count = u_dut.tag_buf_count_q;
  wire buf_rd = u_dut.tag_buf_rd_q;
  wire head = buf_count != 2'd0;
  wire [PS_W-1:0] head_pass = buf_rd ? u_dut.tag_buf1_pass_q : u_dut.tag_buf0_pass_q;
  wire buf0_held = buf_count == 2'd2 || (buf_count == 2'd1 && !buf_rd);
  wire buf1_held = buf_count == 2'd2 || (buf_count == 2'd1 && buf_rd);

  // owner of an entry by the placement rule: the lowest lane that names the same line in the
  // same tag bank
  function automatic owner(input [PS_W-1:0] pass, input integer entry);
    integer m;
    integer other;
    begin
      owner = pass[PS_LINE_LSB+entry*LE_W+LE_VALID_BIT] && !pass[PS_ERR_BIT];
      for (m = 0; m < CPT_LANES; m = m + 1) begin
        other = m * CPT_TBANKS + entry % CPT_TBANKS;
        if ((other < entry) && pass[PS_LINE_LSB+other*LE_W+LE_VALID_BIT] &&
            (pass[PS_LINE_LSB+other*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W] ==
             pass[PS_LINE_LSB+entry*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W]) &&
            (pass[PS_LINE_LSB+other*LE_W+LE_SET_LSB+:CPT_SET_W] == pass[PS_LINE_LSB+entry*LE_W+LE_SET_LSB+:CPT_SET_W])) begin
          owner = 1'b0;
        end
      end
    end
  endfunction

  function automatic [CPT_SETS-1:0] set_onehot(input [PS_W-1:0] pass, input integer entry);
    set_onehot = {{(CPT_SETS - 1) {1'b0}}, 1'b1} << pass[PS_LINE_LSB+entry*LE_W+LE_SET_LSB+:CPT_SET_W];
  endfunction

  // the arrival fields of one entry of a buffered pass agree with the placement rule
  function automatic entry_ok(input [PS_W-1:0] pass, input [ENTRIES-1:0] own,
                              input [ENTRIES*CPT_SETS-1:0] set_oh, input integer entry);
    entry_ok = (own[entry] == owner(pass, entry)) &&
        (set_oh[entry*CPT_SETS+:CPT_SETS] == set_onehot(pass, entry));
  endfunction

  wire buffer_ok =
      buf_count <= 2'd2 &&
      u_dut.tag_buf_wr_q == (buf_rd ^ buf_count[0]) &&
      u_dut.tag_buf_rd_entry_q == {ENTRIES{buf_rd}} &&
      (!u_dut.tag_ps_ready_q || buf_count != 2'd2) &&
      (head || u_dut.tag_held_q == {ENTRIES{1'b0}});

`ifndef HIT_COMBINE
  // the entries of tag bank TBANK, one per lane, of which the picked lane is watched
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;
  wire [LINES_PER_TBANK-1:0] bank_hit = u_dut.gen_bank[TBANK].u_bank.tag_hit_q;
  wire [LINES_PER_TBANK*TAG_W-1:0] bank_tags = u_dut.gen_bank[TBANK].u_bank.tag_tags_q;
  wire [CPT_ECLASS_W-1:0] head_eclass = head_pass[PS_ECLASS_LSB+:CPT_ECLASS_W];

  wire [CPT_LANES-1:0] lane_buf0_ok;
  wire [CPT_LANES-1:0] lane_buf1_ok;
  wire [CPT_LANES-1:0] lane_own;
  wire [CPT_LANES*CPT_LINE_ADDR_W-1:0] lane_addr;
  wire [CPT_LANES*CPT_SET_W-1:0] lane_set;
  wire [CPT_LANES-1:0] lane_own_s1;
  wire [CPT_LANES-1:0] lane_held;
  wire [CPT_LANES-1:0] lane_taken;
  genvar gl;
  generate
    for (gl = 0; gl < CPT_LANES; gl = gl + 1) begin : gen_lane
      localparam integer E = gl * CPT_TBANKS + TBANK;
      assign lane_buf0_ok[gl] = entry_ok(u_dut.tag_buf0_pass_q, u_dut.tag_buf0_own_q, u_dut.tag_buf0_set_oh_q, E);
      assign lane_buf1_ok[gl] = entry_ok(u_dut.tag_buf1_pass_q, u_dut.tag_buf1_own_q, u_dut.tag_buf1_set_oh_q, E);
      assign lane_own[gl] = owner(head_pass, E);
      assign lane_addr[gl*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W] = head_pass[PS_LINE_LSB+E*LE_W+LE_ADDR_LSB+:CPT_LINE_ADDR_W];
      assign lane_set[gl*CPT_SET_W+:CPT_SET_W] = head_pass[PS_LINE_LSB+E*LE_W+LE_SET_LSB+:CPT_SET_W];
      assign lane_own_s1[gl] = u_dut.tag_own_s1[E];
      assign lane_held[gl] = u_dut.tag_held_q[E];
      assign lane_taken[gl] = u_dut.tag_taken_s1[E];
    end
  endgenerate

`ifdef HIT_NEED
  // the victim rule reads the lookups of every lane of the bank
  wire buf0_ok = !buf0_held || (&lane_buf0_ok);
  wire buf1_ok = !buf1_held || (&lane_buf1_ok);
`else
  wire buf0_ok = !buf0_held || lane_buf0_ok[pick_lane];
  wire buf1_ok = !buf1_held || lane_buf1_ok[pick_lane];
`endif

  // the line that the entry reads by the placement rule, in the picked way of its set
  wire [CPT_LINE_ADDR_W-1:0] entry_addr = lane_addr[pick_lane*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W];
  wire [CPT_SET_W-1:0] entry_set = lane_set[pick_lane*CPT_SET_W+:CPT_SET_W];
  wire [CPT_SETWAY_W-1:0] entry_line = {entry_set, pick_way};
  wire entry_own = lane_own[pick_lane];
  wire entry_hit = bank_hit[entry_line] && (bank_tags[entry_line*TAG_W+:TAG_W] == {head_eclass, entry_addr});

`ifdef HIT_NEED
  // a miss is offered for allocation exactly when it is owned, not held, and its set has a way
  // with a zero count, no pend and no match by an unheld lookup of this pass in that set
  wire [LINES_PER_TBANK-1:0] bank_pend = u_dut.gen_bank[TBANK].u_bank.tag_pend_q;
  wire [LINES_PER_TBANK*CPT_REF_W-1:0] bank_cnt = u_dut.gen_bank[TBANK].u_bank.tag_cnt_q;
  wire [CPT_LANES-1:0] lane_unheld = lane_own & ~lane_held & {CPT_LANES{head}};
  reg [CPT_LANES*CPT_WAYS-1:0] lane_way_hit;
  reg [CPT_LANES-1:0] lane_hit;
  always @(*) begin : lane_hits
    integer l;
    integer w;
    reg [CPT_SETWAY_W-1:0] line;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      for (w = 0; w < CPT_WAYS; w = w + 1) begin
        line = {lane_set[l*CPT_SET_W+:CPT_SET_W], w[CPT_WAY_W-1:0]};
        lane_way_hit[l*CPT_WAYS+w] = bank_hit[line] &&
            (bank_tags[line*TAG_W+:TAG_W] == {head_eclass, lane_addr[l*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W]});
      end
      lane_hit[l] = |lane_way_hit[l*CPT_WAYS+:CPT_WAYS];
    end
  end

  reg entry_victim;
  always @(*) begin : victims
    integer w;
    integer m;
    reg [CPT_SETWAY_W-1:0] line;
    reg matched;
    entry_victim = 1'b0;
    for (w = 0; w < CPT_WAYS; w = w + 1) begin
      line = {entry_set, w[CPT_WAY_W-1:0]};
      matched = 1'b0;
      for (m = 0; m < CPT_LANES; m = m + 1) begin
        if (lane_unheld[m] && lane_way_hit[m*CPT_WAYS+w] && (lane_set[m*CPT_SET_W+:CPT_SET_W] == entry_set)) begin
          matched = 1'b1;
        end
      end
      if ((bank_cnt[line*CPT_REF_W+:CPT_REF_W] == {CPT_REF_W{1'b0}}) && !bank_pend[line] && !matched) begin
        entry_victim = 1'b1;
      end
    end
  end

  wire entry_need = lane_unheld[pick_lane] && !lane_hit[pick_lane] && entry_victim;
  wire [CPT_LANES-1:0] lane_need_s1;
  generate
    for (gl = 0; gl < CPT_LANES; gl = gl + 1) begin : gen_need
      assign lane_need_s1[gl] = u_dut.tag_need_s1[gl*CPT_TBANKS+TBANK];
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      assert (buffer_ok);
      assert (buf0_ok);
      assert (buf1_ok);
      if (head) begin
        assert (lane_own_s1[pick_lane] == entry_own);
      end
      assert (lane_need_s1[pick_lane] == entry_need);
      cover (entry_need && (lane_unheld & ~lane_hit) != lane_unheld);
    end
  end
`else
  always @(*) begin
    if (rst_n) begin
      assert (buffer_ok);
      assert (buf0_ok);
      assert (buf1_ok);

      // the entry is looked up as its owner lane says, and a line it owns that hits by the
      // placement rule is held, or taken in this cycle
      if (head) begin
        assert (lane_own_s1[pick_lane] == entry_own);
        if (entry_own && entry_hit) begin
          assert (lane_held[pick_lane] || lane_taken[pick_lane]);
        end
      end
      cover (head && entry_own && entry_hit && !lane_held[pick_lane] && (pick_lane != 2'd0));
    end
  end
`endif
`else
  // cpt_data returns a pending queue credit only for a pass that it holds
  reg [OUT_W-1:0] pending_q;
  always @(*) begin
    if (rst_n && pd_credit) begin
      assume (pending_q != {OUT_W{1'b0}});
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {OUT_W{1'b0}};
    end else begin
      pending_q <= pending_q + pd_valid - pd_credit;
    end
  end
  wire credit_free = (pending_q + pd_valid) < CPT_PEND_DEPTH;

  // the per-entry rule of the tag bank tasks, over the lines of the pass
  wire [ENTRIES-1:0] own = u_dut.tag_own_s1;
  wire [ENTRIES-1:0] held = u_dut.tag_held_q;
  wire [ENTRIES-1:0] taken = own & (u_dut.tag_hit_s1 | u_dut.tag_grant_s1);
  wire entries_held = &(~own | held | taken);

  reg done_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= head && entries_held && credit_free;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (buffer_ok);
      assert ({1'b0, u_dut.tag_credit_q} + {1'b0, pending_q} + pd_valid == CPT_PEND_DEPTH);
      assert (u_dut.tag_taken_s1 == taken);

      // all-held is the rule of every entry, and an all-held pass with a credit free is on pd
      // in the next cycle
      assert (u_dut.tag_all_held_s1 == entries_held);
      if (done_q) begin
        assert (pd_valid);
      end
      cover (head && entries_held && credit_free && (held != {ENTRIES{1'b0}}));
    end
  end
`endif

endmodule
