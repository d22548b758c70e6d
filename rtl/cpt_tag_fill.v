module cpt_tag_fill (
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
    cmp_err,
    err_fill
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  parameter TRACKERS = CPT_TRACKERS;
  parameter TRK_W = CPT_TRK_W;
  parameter ID_W = CPT_AXI_ID_W;
  parameter DATA_W = CPT_AXI_DATA_W;
  parameter LINE_ADDR_W = CPT_LINE_ADDR_W;
  parameter TBANK_W = CPT_TBANK_W;
  parameter SETWAY_W = CPT_SETWAY_W;

  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  // row of a line: {tag bank, set, way}
  localparam ROW_W = TBANK_W + SETWAY_W;

  input clk;
  input rst_n;
  // allocation, the k-th takes the k-th lowest free tracker
  input [SLOTS-1:0] al_valid;
  input [SLOTS*ROW_W-1:0] al_row;
  input [SLOTS*LINE_ADDR_W-1:0] al_line;
  input [CPT_ECLASS_W-1:0] al_eclass;
  output [SLOTS-1:0] trk_free;
  // fill requests
  output fr_valid;
  input fr_ready;
  output [TRK_W-1:0] fr_id;
  output [LINE_ADDR_W-1:0] fr_line;
  // fill beats
  input fb_valid;
  input [ID_W-1:0] fb_id;
  input [DATA_W-1:0] fb_data;
  input fb_err;
  input fb_last;
  // data bank write
  output fw_valid;
  output [TBANK_W-1:0] fw_tbank;
  output [SETWAY_W-1:0] fw_setway;
  output fw_beat;
  output [CPT_ECLASS_W-1:0] fw_eclass;
  output [DATA_W-1:0] fw_data;
  // fill completion, at the edge of the last bank write
  output cmp_valid;
  output [ROW_W-1:0] cmp_row;
  output cmp_err;
  output err_fill;

  reg [TRACKERS-1:0] tag_busy_q;
  reg [TRACKERS-1:0] tag_wait_q;
  reg [TRACKERS-1:0] tag_terr_q;
  reg [TRACKERS*ROW_W-1:0] tag_row_q;
  reg [TRACKERS*LINE_ADDR_W-1:0] tag_line_q;
  reg [TRACKERS*CPT_ECLASS_W-1:0] tag_eclass_q;

  // four lowest free trackers, held in flops a cycle ahead. allocations always take
  // the lowest free trackers, so the next four are the unused candidates followed by
  // the lowest four free trackers behind them, with a released tracker merged in.
  reg [SLOTS*TRACKERS-1:0] tag_cand_q;
  reg [SLOTS-1:0] tag_cand_any_q;

  // free trackers behind the candidates, from flops only
  reg [TRACKERS-1:0] tag_cand_all;
  reg [TRACKERS-1:0] tag_back_left;
  reg [SLOTS*TRACKERS-1:0] tag_back_oh;
  reg [SLOTS-1:0] tag_back_any;
  always @* begin : back_free
    integer k;
    tag_cand_all = {TRACKERS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      tag_cand_all = tag_cand_all | tag_cand_q[k*TRACKERS+:TRACKERS];
    end
    tag_back_left = ~tag_busy_q & ~tag_cand_all;
    for (k = 0; k < SLOTS; k = k + 1) begin
      tag_back_oh[k*TRACKERS+:TRACKERS] = tag_back_left & (~tag_back_left + 1'b1);
      tag_back_any[k] = |tag_back_left;
      tag_back_left = tag_back_left & ~tag_back_oh[k*TRACKERS+:TRACKERS];
    end
  end

  assign trk_free = tag_cand_any_q;

  reg [TRACKERS-1:0] tag_al_oh;
  always @* begin : alloc_decode
    integer k;
    tag_al_oh = {TRACKERS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      tag_al_oh = tag_al_oh | ({TRACKERS{al_valid[k]}} & tag_cand_q[k*TRACKERS+:TRACKERS]);
    end
  end

  // fill request, round robin from above the last grant
  reg tag_fr_valid_q;
  reg [TRK_W-1:0] tag_fr_id_q;
  reg [LINE_ADDR_W-1:0] tag_fr_line_q;
  reg [TRACKERS-1:0] tag_rr_mask_q;

  wire tag_fr_load = ~tag_fr_valid_q | fr_ready;
  wire [TRACKERS-1:0] tag_wait_hi = tag_wait_q & tag_rr_mask_q;
  wire [TRACKERS-1:0] tag_wait_pick = (|tag_wait_hi) ? tag_wait_hi : tag_wait_q;
  wire [TRACKERS-1:0] tag_grant_oh = tag_wait_pick & (~tag_wait_pick + 1'b1);
  wire tag_grant_any = |tag_wait_q;

  reg [TRK_W-1:0] tag_grant_id;
  reg [LINE_ADDR_W-1:0] tag_grant_line;
  always @* begin : grant_encode
    integer i;
    tag_grant_id   = {TRK_W{1'b0}};
    tag_grant_line = {LINE_ADDR_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      tag_grant_id = tag_grant_id | ({TRK_W{tag_grant_oh[i]}} & i[TRK_W-1:0]);
      tag_grant_line = tag_grant_line |
          ({LINE_ADDR_W{tag_grant_oh[i]}} & tag_line_q[i*LINE_ADDR_W+:LINE_ADDR_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_fr_valid_q <= 1'b0;
      tag_fr_id_q <= {TRK_W{1'b0}};
      tag_rr_mask_q <= {TRACKERS{1'b1}};
    end else if (tag_fr_load) begin
      tag_fr_valid_q <= tag_grant_any;
      if (tag_grant_any) begin
        tag_fr_id_q   <= tag_grant_id;
        tag_rr_mask_q <= ~((tag_grant_oh << 1) - 1'b1);
      end
    end
  end

  always @(posedge clk) begin
    if (tag_fr_load & tag_grant_any) begin
      tag_fr_line_q <= tag_grant_line;
    end
  end

  assign fr_valid = tag_fr_valid_q;
  assign fr_id = tag_fr_id_q;
  assign fr_line = tag_fr_line_q;

  // beat register, drops a beat whose tracker is free
  wire tag_fb_known_s0 = fb_valid & (fb_id < TRACKERS) & tag_busy_q[fb_id[TRK_W-1:0]];

  reg [ROW_W-1:0] tag_fb_row_s0;
  reg [CPT_ECLASS_W-1:0] tag_fb_eclass_s0;
  always @* begin : row_lookup
    integer i;
    tag_fb_row_s0 = {ROW_W{1'b0}};
    tag_fb_eclass_s0 = {CPT_ECLASS_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      tag_fb_row_s0 = tag_fb_row_s0 | ({ROW_W{fb_id == i[ID_W-1:0]}} & tag_row_q[i*ROW_W+:ROW_W]);
      tag_fb_eclass_s0 = tag_fb_eclass_s0 |
          ({CPT_ECLASS_W{fb_id == i[ID_W-1:0]}} & tag_eclass_q[i*CPT_ECLASS_W+:CPT_ECLASS_W]);
    end
  end

  reg tag_bw_valid_q;
  reg [TRK_W-1:0] tag_bw_id_q;
  reg tag_bw_last_q;
  reg tag_bw_err_q;
  reg [ROW_W-1:0] tag_bw_row_q;
  reg [CPT_ECLASS_W-1:0] tag_bw_eclass_q;
  reg [DATA_W-1:0] tag_bw_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_bw_valid_q <= 1'b0;
      tag_bw_id_q <= {TRK_W{1'b0}};
      tag_bw_last_q <= 1'b0;
      tag_bw_err_q <= 1'b0;
      tag_bw_row_q <= {ROW_W{1'b0}};
      tag_bw_eclass_q <= {CPT_ECLASS_W{1'b0}};
    end else begin
      tag_bw_valid_q <= tag_fb_known_s0;
      if (tag_fb_known_s0) begin
        tag_bw_id_q <= fb_id[TRK_W-1:0];
        tag_bw_last_q <= fb_last;
        tag_bw_err_q <= fb_err;
        tag_bw_row_q <= tag_fb_row_s0;
        tag_bw_eclass_q <= tag_fb_eclass_s0;
      end
    end
  end

  always @(posedge clk) begin
    if (tag_fb_known_s0) begin
      tag_bw_data_q <= fb_data;
    end
  end

  assign fw_valid  = tag_bw_valid_q;
  assign fw_tbank  = tag_bw_row_q[ROW_W-1:SETWAY_W];
  assign fw_setway = tag_bw_row_q[SETWAY_W-1:0];
  assign fw_beat   = tag_bw_last_q;
  assign fw_eclass = tag_bw_eclass_q;
  assign fw_data   = tag_bw_data_q;

  // completion: an error on either beat fails the line
  wire tag_bw_done = tag_bw_valid_q & tag_bw_last_q;
  wire tag_bw_fail = tag_bw_err_q | tag_terr_q[tag_bw_id_q];

  assign cmp_valid = tag_bw_done;
  assign cmp_row   = tag_bw_row_q;
  assign cmp_err   = tag_bw_fail;

  reg tag_err_fill_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_err_fill_q <= 1'b0;
    end else begin
      tag_err_fill_q <= tag_bw_done & tag_bw_fail;
    end
  end

  assign err_fill = tag_err_fill_q;

  // tracker state
  reg [TRACKERS-1:0] tag_busy_d;
  reg [TRACKERS-1:0] tag_wait_d;
  reg [TRACKERS-1:0] tag_terr_d;
  always @* begin
    tag_busy_d = tag_busy_q | tag_al_oh;
    tag_wait_d = tag_wait_q | tag_al_oh;
    tag_terr_d = tag_terr_q & ~tag_al_oh;
    if (tag_fr_load & tag_grant_any) begin
      tag_wait_d = tag_wait_d & ~tag_grant_oh;
    end
    if (tag_bw_valid_q) begin
      if (tag_bw_last_q) begin
        tag_busy_d[tag_bw_id_q] = 1'b0;
        tag_terr_d[tag_bw_id_q] = 1'b0;
      end else if (tag_bw_err_q) begin
        tag_terr_d[tag_bw_id_q] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= {TRACKERS{1'b0}};
      tag_wait_q <= {TRACKERS{1'b0}};
      tag_terr_q <= {TRACKERS{1'b0}};
    end else begin
      tag_busy_q <= tag_busy_d;
      tag_wait_q <= tag_wait_d;
      tag_terr_q <= tag_terr_d;
    end
  end

  // next candidates
  // the allocations of this cycle are candidates 0 to n-1, so the remaining list is
  // shifted down by n and refilled from behind; a tracker freed by this cycle's last
  // beat is then merged in at its place
  wire [TRACKERS-1:0] tag_rel_oh = {{TRACKERS - 1{1'b0}}, tag_bw_valid_q & tag_bw_last_q} << tag_bw_id_q;
  wire [TRACKERS-1:0] tag_rel_above = ~(tag_rel_oh | (tag_rel_oh - 1'b1));
  wire tag_rel_valid = |tag_rel_oh;

  reg [2*SLOTS*TRACKERS-1:0] tag_list_oh;
  reg [2*SLOTS-1:0] tag_list_any;
  reg [2*SLOTS-1:0] tag_list_after;
  reg [SLOTS:0] tag_taken_n;
  always @* begin : list_prep
    integer j;
    tag_list_oh  = {tag_back_oh, tag_cand_q};
    tag_list_any = {tag_back_any, tag_cand_any_q};
    for (j = 0; j < 2 * SLOTS; j = j + 1) begin
      tag_list_after[j] = |(tag_list_oh[j*TRACKERS+:TRACKERS] & tag_rel_above);
    end
    for (j = 0; j <= SLOTS; j = j + 1) begin
      tag_taken_n[j] = (j == 0 ? 1'b1 : al_valid[j-1]) & (j == SLOTS ? 1'b1 : ~al_valid[j]);
    end
  end

  // the list for every possible allocation count is formed from flops, and the count
  // of this cycle only picks one of them
  reg [(SLOTS+1)*SLOTS*TRACKERS-1:0] tag_next_oh;
  reg [(SLOTS+1)*SLOTS-1:0] tag_next_any;
  always @* begin : list_next
    integer k;
    integer n;
    integer base;
    reg [SLOTS-1:0] rel_before;
    for (n = 0; n <= SLOTS; n = n + 1) begin
      base = n * SLOTS;
      for (k = 0; k < SLOTS; k = k + 1) begin
        rel_before[k] = tag_rel_valid & (~tag_list_any[k+n] | tag_list_after[k+n]);
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (!rel_before[k]) begin
          tag_next_oh[(base+k)*TRACKERS+:TRACKERS] = tag_list_oh[(k+n)*TRACKERS+:TRACKERS];
          tag_next_any[base+k] = tag_list_any[k+n];
        end else if (k > 0 && rel_before[k-1]) begin
          tag_next_oh[(base+k)*TRACKERS+:TRACKERS] = tag_list_oh[(k+n-1)*TRACKERS+:TRACKERS];
          tag_next_any[base+k] = tag_list_any[k+n-1];
        end else begin
          tag_next_oh[(base+k)*TRACKERS+:TRACKERS] = tag_rel_oh;
          tag_next_any[base+k] = 1'b1;
        end
      end
    end
  end

  reg [SLOTS*TRACKERS-1:0] tag_cand_d;
  reg [SLOTS-1:0] tag_cand_any_d;
  always @* begin : list_pick
    integer n;
    tag_cand_d = {SLOTS * TRACKERS{1'b0}};
    tag_cand_any_d = {SLOTS{1'b0}};
    for (n = 0; n <= SLOTS; n = n + 1) begin
      tag_cand_d = tag_cand_d |
          ({SLOTS * TRACKERS{tag_taken_n[n]}} & tag_next_oh[n*SLOTS*TRACKERS+:SLOTS*TRACKERS]);
      tag_cand_any_d = tag_cand_any_d | ({SLOTS{tag_taken_n[n]}} & tag_next_any[n*SLOTS+:SLOTS]);
    end
  end

  always @(posedge clk or negedge rst_n) begin : cand_state
    integer k;
    if (!rst_n) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        tag_cand_q[k*TRACKERS+:TRACKERS] <= {{TRACKERS - 1{1'b0}}, 1'b1} << k;
      end
      tag_cand_any_q <= {SLOTS{1'b1}};
    end else begin
      tag_cand_q <= tag_cand_d;
      tag_cand_any_q <= tag_cand_any_d;
    end
  end

  // tracker fields, written through the candidate one-hots
  always @(posedge clk) begin : tracker_fields
    integer k;
    integer i;
    for (k = 0; k < SLOTS; k = k + 1) begin
      for (i = 0; i < TRACKERS; i = i + 1) begin
        if (al_valid[k] && tag_cand_q[k*TRACKERS+i]) begin
          tag_row_q[i*ROW_W+:ROW_W] <= al_row[k*ROW_W+:ROW_W];
          tag_line_q[i*LINE_ADDR_W+:LINE_ADDR_W] <= al_line[k*LINE_ADDR_W+:LINE_ADDR_W];
          tag_eclass_q[i*CPT_ECLASS_W+:CPT_ECLASS_W] <= al_eclass;
        end
      end
    end
  end

endmodule
