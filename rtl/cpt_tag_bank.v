module cpt_tag_bank (
    clk,
    rst_n,
    lk_valid,
    lk_addr,
    lk_set,
    lk_set_oh,
    lk_eclass,
    lk_hit,
    lk_hit_way,
    lk_vic_ok,
    lk_vic_way,
    al_valid,
    al_lane,
    inv_texel,
    cmp_valid,
    cmp_setway,
    cmp_err,
    rel_valid,
    rel_setway,
    line_pend,
    line_err
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam LINES = CPT_SETS * CPT_WAYS;
  localparam SETWAY_W = CPT_SETWAY_W;
  localparam LANE_W = 2;
  // stored tag: {element class, line address}
  localparam TAG_W = CPT_ECLASS_W + CPT_LINE_ADDR_W;

  input clk;
  input rst_n;
  // lookups, one per lane
  input [CPT_LANES-1:0] lk_valid;
  input [CPT_LANES*CPT_LINE_ADDR_W-1:0] lk_addr;
  input [CPT_LANES*CPT_SET_W-1:0] lk_set;
  input [CPT_LANES*CPT_SETS-1:0] lk_set_oh;
  input [CPT_ECLASS_W-1:0] lk_eclass;
  output [CPT_LANES-1:0] lk_hit;
  output [CPT_LANES*CPT_WAY_W-1:0] lk_hit_way;
  output [CPT_LANES-1:0] lk_vic_ok;
  output [CPT_LANES*CPT_WAY_W-1:0] lk_vic_way;
  // allocation for one lane
  input al_valid;
  input [LANE_W-1:0] al_lane;
  input inv_texel;
  // fill completion
  input cmp_valid;
  input [SETWAY_W-1:0] cmp_setway;
  input cmp_err;
  // releases, one per lane
  input [CPT_LANES-1:0] rel_valid;
  input [CPT_LANES*SETWAY_W-1:0] rel_setway;
  // line state, index set * 4 + way
  output [LINES-1:0] line_pend;
  output [LINES-1:0] line_err;

  reg [LINES*TAG_W-1:0] tag_tags_q;
  reg [LINES-1:0] tag_hit_q;
  reg [LINES-1:0] tag_pend_q;
  reg [LINES-1:0] tag_err_q;
  reg [LINES*CPT_REF_W-1:0] tag_cnt_q;
  reg [CPT_SETS*CPT_WAY_W-1:0] tag_vptr_q;

  // per-line precompute
  reg [LINES-1:0] tag_free_s1;
  always @* begin : free_lines
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      tag_free_s1[i] = (tag_cnt_q[i*CPT_REF_W+:CPT_REF_W] == {CPT_REF_W{1'b0}}) & ~tag_pend_q[i];
    end
  end

  // set read and tag compare, one-hot set select
  reg [CPT_WAYS*TAG_W-1:0] tag_rd_tag_s1[0:CPT_LANES-1];
  reg [CPT_WAYS-1:0] tag_rd_hit_s1[0:CPT_LANES-1];
  reg [CPT_WAYS-1:0] tag_rd_free_s1[0:CPT_LANES-1];
  reg [CPT_WAY_W-1:0] tag_rd_vptr_s1[0:CPT_LANES-1];
  reg [CPT_WAYS-1:0] tag_way_hit_s1[0:CPT_LANES-1];
  always @* begin : set_read
    integer l;
    integer s;
    integer w;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      tag_rd_tag_s1[l]  = {CPT_WAYS * TAG_W{1'b0}};
      tag_rd_hit_s1[l]  = {CPT_WAYS{1'b0}};
      tag_rd_free_s1[l] = {CPT_WAYS{1'b0}};
      tag_rd_vptr_s1[l] = {CPT_WAY_W{1'b0}};
      for (s = 0; s < CPT_SETS; s = s + 1) begin
        for (w = 0; w < CPT_WAYS; w = w + 1) begin
          tag_rd_tag_s1[l][w*TAG_W+:TAG_W] =
              tag_rd_tag_s1[l][w*TAG_W+:TAG_W] |
              ({TAG_W{lk_set_oh[l*CPT_SETS+s]}} & tag_tags_q[(s*CPT_WAYS+w)*TAG_W+:TAG_W]);
        end
        tag_rd_hit_s1[l] = tag_rd_hit_s1[l] | ({CPT_WAYS{lk_set_oh[l*CPT_SETS+s]}} & tag_hit_q[s*CPT_WAYS+:CPT_WAYS]);
        tag_rd_free_s1[l] = tag_rd_free_s1[l] |
            ({CPT_WAYS{lk_set_oh[l*CPT_SETS+s]}} & tag_free_s1[s*CPT_WAYS+:CPT_WAYS]);
        tag_rd_vptr_s1[l] = tag_rd_vptr_s1[l] |
            ({CPT_WAY_W{lk_set_oh[l*CPT_SETS+s]}} & tag_vptr_q[s*CPT_WAY_W+:CPT_WAY_W]);
      end
      for (w = 0; w < CPT_WAYS; w = w + 1) begin
        tag_way_hit_s1[l][w] = lk_valid[l] & tag_rd_hit_s1[l][w] &
            (tag_rd_tag_s1[l][w*TAG_W+:TAG_W] == {lk_eclass, lk_addr[l*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W]});
      end
    end
  end

  // hit way
  reg [CPT_LANES-1:0] tag_hit_any_s1;
  reg [CPT_LANES*CPT_WAY_W-1:0] tag_hit_way_s1;
  always @* begin : hit_encode
    integer l;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      tag_hit_any_s1[l] = |tag_way_hit_s1[l];
      tag_hit_way_s1[l*CPT_WAY_W+:CPT_WAY_W] = {
        tag_way_hit_s1[l][3] | tag_way_hit_s1[l][2], tag_way_hit_s1[l][3] | tag_way_hit_s1[l][1]
      };
    end
  end

  // victim: free, not matched by any lane of this pass in the same set,
  // first at or after the set's rotating pointer
  reg [CPT_WAYS-1:0] tag_same_hit_s1[0:CPT_LANES-1];
  reg [CPT_WAYS-1:0] tag_vic_cand_s1[0:CPT_LANES-1];
  reg [CPT_WAYS-1:0] tag_vic_rot_s1;
  reg [CPT_WAY_W-1:0] tag_vic_off_s1;
  reg [CPT_LANES-1:0] tag_vic_ok_s1;
  reg [CPT_LANES*CPT_WAY_W-1:0] tag_vic_way_s1;
  always @* begin : victim
    integer l;
    integer m;
    for (l = 0; l < CPT_LANES; l = l + 1) begin
      tag_same_hit_s1[l] = {CPT_WAYS{1'b0}};
      for (m = 0; m < CPT_LANES; m = m + 1) begin
        if (lk_set[l*CPT_SET_W+:CPT_SET_W] == lk_set[m*CPT_SET_W+:CPT_SET_W]) begin
          tag_same_hit_s1[l] = tag_same_hit_s1[l] | tag_way_hit_s1[m];
        end
      end
      tag_vic_cand_s1[l] = tag_rd_free_s1[l] & ~tag_same_hit_s1[l];
      case (tag_rd_vptr_s1[l])
        2'd0: tag_vic_rot_s1 = tag_vic_cand_s1[l];
        2'd1: tag_vic_rot_s1 = {tag_vic_cand_s1[l][0], tag_vic_cand_s1[l][3:1]};
        2'd2: tag_vic_rot_s1 = {tag_vic_cand_s1[l][1:0], tag_vic_cand_s1[l][3:2]};
        default: tag_vic_rot_s1 = {tag_vic_cand_s1[l][2:0], tag_vic_cand_s1[l][3]};
      endcase
      casez (tag_vic_rot_s1)
        4'b???1: tag_vic_off_s1 = 2'd0;
        4'b??10: tag_vic_off_s1 = 2'd1;
        4'b?100: tag_vic_off_s1 = 2'd2;
        default: tag_vic_off_s1 = 2'd3;
      endcase
      tag_vic_ok_s1[l] = |tag_vic_cand_s1[l];
      tag_vic_way_s1[l*CPT_WAY_W+:CPT_WAY_W] = tag_rd_vptr_s1[l] + tag_vic_off_s1;
    end
  end

  assign lk_hit = tag_hit_any_s1;
  assign lk_hit_way = tag_hit_way_s1;
  assign lk_vic_ok = tag_vic_ok_s1;
  assign lk_vic_way = tag_vic_way_s1;

  // allocation target, decoded per lane ahead of the late al_valid
  wire [CPT_WAY_W-1:0] tag_al_way_s1 = tag_vic_way_s1[al_lane*CPT_WAY_W+:CPT_WAY_W];
  wire [CPT_LINE_ADDR_W-1:0] tag_al_addr_s1 = lk_addr[al_lane*CPT_LINE_ADDR_W+:CPT_LINE_ADDR_W];
  reg [LINES-1:0] tag_al_line_s1;
  reg [CPT_SETS-1:0] tag_al_set_oh_s1;
  always @* begin : alloc_target
    integer i;
    integer l;
    integer s;
    for (s = 0; s < CPT_SETS; s = s + 1) begin
      tag_al_set_oh_s1[s] = 1'b0;
      for (l = 0; l < CPT_LANES; l = l + 1) begin
        tag_al_set_oh_s1[s] = tag_al_set_oh_s1[s] | ((al_lane == l[LANE_W-1:0]) & lk_set_oh[l*CPT_SETS+s]);
      end
    end
    for (i = 0; i < LINES; i = i + 1) begin
      tag_al_line_s1[i] = tag_al_set_oh_s1[i/CPT_WAYS] & (tag_al_way_s1 == i[CPT_WAY_W-1:0]);
    end
  end

  // per-line events of this cycle
  reg [LINES-1:0] tag_alloc_s1;
  reg [LINES-1:0] tag_inc_s1;
  reg [LINES-1:0] tag_dec_s1;
  reg [LINES-1:0] tag_fill_done_s1;
  always @* begin : events
    integer i;
    integer l;
    for (i = 0; i < LINES; i = i + 1) begin
      tag_alloc_s1[i] = al_valid & tag_al_line_s1[i];
      tag_fill_done_s1[i] = cmp_valid & (cmp_setway == i[SETWAY_W-1:0]);
      tag_inc_s1[i] = 1'b0;
      tag_dec_s1[i] = 1'b0;
      for (l = 0; l < CPT_LANES; l = l + 1) begin
        tag_inc_s1[i] = tag_inc_s1[i] | (lk_set_oh[l*CPT_SETS+i/CPT_WAYS] & tag_way_hit_s1[l][i%CPT_WAYS]);
        tag_dec_s1[i] = tag_dec_s1[i] |
            (rel_valid[l] & (rel_setway[l*SETWAY_W+:SETWAY_W] == i[SETWAY_W-1:0]));
      end
    end
  end

  // line state
  reg [LINES-1:0] tag_hit_d;
  reg [LINES-1:0] tag_pend_d;
  reg [LINES-1:0] tag_err_d;
  reg [LINES*CPT_REF_W-1:0] tag_cnt_d;
  reg [CPT_REF_W-1:0] tag_cnt_old;
  always @* begin : next_state
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      tag_hit_d[i]  = tag_alloc_s1[i] | (tag_hit_q[i] & ~inv_texel & ~(tag_fill_done_s1[i] & cmp_err));
      tag_pend_d[i] = tag_alloc_s1[i] | (tag_pend_q[i] & ~tag_fill_done_s1[i]);
      tag_err_d[i] = ~tag_alloc_s1[i] & (tag_err_q[i] | (tag_fill_done_s1[i] & cmp_err));
      tag_cnt_old = tag_cnt_q[i*CPT_REF_W+:CPT_REF_W];
      if (tag_alloc_s1[i]) begin
        tag_cnt_d[i*CPT_REF_W+:CPT_REF_W] = {{CPT_REF_W - 1{1'b0}}, 1'b1};
      end else if (tag_inc_s1[i] & ~tag_dec_s1[i]) begin
        tag_cnt_d[i*CPT_REF_W+:CPT_REF_W] = tag_cnt_old + 1'b1;
      end else if (tag_dec_s1[i] & ~tag_inc_s1[i]) begin
        tag_cnt_d[i*CPT_REF_W+:CPT_REF_W] = tag_cnt_old - 1'b1;
      end else begin
        tag_cnt_d[i*CPT_REF_W+:CPT_REF_W] = tag_cnt_old;
      end
    end
  end

  reg [CPT_SETS*CPT_WAY_W-1:0] tag_vptr_d;
  always @* begin : next_pointer
    integer s;
    for (s = 0; s < CPT_SETS; s = s + 1) begin
      if (al_valid & tag_al_set_oh_s1[s]) begin
        tag_vptr_d[s*CPT_WAY_W+:CPT_WAY_W] = tag_al_way_s1 + 1'b1;
      end else begin
        tag_vptr_d[s*CPT_WAY_W+:CPT_WAY_W] = tag_vptr_q[s*CPT_WAY_W+:CPT_WAY_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_hit_q  <= {LINES{1'b0}};
      tag_pend_q <= {LINES{1'b0}};
      tag_err_q  <= {LINES{1'b0}};
      tag_cnt_q  <= {LINES * CPT_REF_W{1'b0}};
      tag_vptr_q <= {CPT_SETS * CPT_WAY_W{1'b0}};
    end else begin
      tag_hit_q  <= tag_hit_d;
      tag_pend_q <= tag_pend_d;
      tag_err_q  <= tag_err_d;
      tag_cnt_q  <= tag_cnt_d;
      tag_vptr_q <= tag_vptr_d;
    end
  end

  // tags are datapath and need no reset, a line is matched only with hit set
  always @(posedge clk) begin : tag_write
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (tag_alloc_s1[i]) begin
        tag_tags_q[i*TAG_W+:TAG_W] <= {lk_eclass, tag_al_addr_s1};
      end
    end
  end

  assign line_pend = tag_pend_q;
  assign line_err  = tag_err_q;

endmodule
