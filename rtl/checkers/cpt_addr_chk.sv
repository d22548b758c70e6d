module cpt_addr_chk (
    clk,
    rst_n,
    pc_valid,
    pq_credit,
    ps_valid,
    ps_data,
    ps_ready,
    queue_push,
    queue_full,
    head_en,
    head_pass,
    head_line,
    head_tbank,
    head_bank,
    head_wide,
    pass_index,
    valid_s3,
    u_low_s3,
    u_high_s3,
    u_size_s3,
    v_low_s3,
    v_high_s3,
    v_size_s3
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int TEXELS = CPT_LANES * CPT_TEXELS;
  localparam int LEVELS = 2;
  localparam int PASS_W = 2;
  localparam int LINE_W = CPT_LINE_ADDR_W;
  localparam int TBANK_W = 3;
  localparam int BANK_W = 4;
  localparam int SIZE_W = 15;
  localparam int COORD_W = 14;
  localparam int AXES = CPT_LANES * LEVELS;
  localparam int COUNT_W = 5;

  input logic clk;
  input logic rst_n;
  input logic pc_valid;
  input logic pq_credit;
  input logic ps_valid;
  input logic [PS_W-1:0] ps_data;
  input logic ps_ready;
  input logic queue_push;
  input logic queue_full;
  input logic [TEXELS-1:0] head_en;
  input logic [TEXELS*PASS_W-1:0] head_pass;
  input logic [TEXELS*LINE_W-1:0] head_line;
  input logic [TEXELS*TBANK_W-1:0] head_tbank;
  input logic [TEXELS*BANK_W-1:0] head_bank;
  input logic head_wide;
  input logic [PASS_W-1:0] pass_index;
  input logic valid_s3;
  input logic [AXES*COORD_W-1:0] u_low_s3;
  input logic [AXES*COORD_W-1:0] u_high_s3;
  input logic [AXES*SIZE_W-1:0] u_size_s3;
  input logic [AXES*COORD_W-1:0] v_low_s3;
  input logic [AXES*COORD_W-1:0] v_high_s3;
  input logic [AXES*SIZE_W-1:0] v_size_s3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire pass_leave = ps_valid && ps_ready;

  // queue
  a_push_not_full :
  assert property (queue_push |-> !queue_full)
  else $error("cpt_addr: push into a full pass queue");

  // credits
  logic [COUNT_W-1:0] in_unit_q;
  logic [COUNT_W-1:0] queued_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_unit_q <= '0;
      queued_q  <= '0;
    end else begin
      in_unit_q <= in_unit_q + COUNT_W'(pc_valid) - COUNT_W'(pq_credit);
      queued_q  <= queued_q + COUNT_W'(queue_push) - COUNT_W'(pq_credit);
    end
  end

  a_credit_on_last_pass :
  assert property (pq_credit == (pass_leave && ps_data[PS_PLAST_BIT]))
  else $error("cpt_addr: credit not tied to the last pass of a probe cycle");

  a_credit_once :
  assert property (pq_credit |-> (queued_q != '0))
  else $error("cpt_addr: credit returned without a queued probe cycle");

  a_probe_has_credit :
  assert property (pc_valid |-> (in_unit_q < COUNT_W'(CPT_PQ_DEPTH)))
  else $error("cpt_addr: probe cycle sent without a pass queue credit");

  a_in_unit_bound :
  assert property (in_unit_q <= COUNT_W'(CPT_PQ_DEPTH))
  else $error("cpt_addr: more probe cycles than pass queue credits");

  // handshake
  a_ps_hold :
  assert property (ps_valid && !ps_ready |=> ps_valid && $stable(ps_data))
  else $error("cpt_addr: pass changed while stalled");

  a_ps_known :
  assert property (ps_valid |-> !$isunknown(ps_data[PS_QLAST_BIT:0]))
  else $error("cpt_addr: pass control bits unknown");

  // texels served by the head pass
  logic [TEXELS-1:0] in_pass;
  always_comb begin
    for (int t = 0; t < TEXELS; t++) begin
      in_pass[t] = head_en[t] && (head_pass[t*PASS_W+:PASS_W] == pass_index);
    end
  end

  // two texels of one lane in one pass share a line whenever they share a tag bank or a data bank
  logic [CPT_LANES-1:0] lane_conflict;
  always_comb begin
    lane_conflict = '0;
    for (int l = 0; l < CPT_LANES; l++) begin
      for (int a = 0; a < CPT_TEXELS; a++) begin
        for (int b = a + 1; b < CPT_TEXELS; b++) begin
          automatic int ta = l * CPT_TEXELS + a;
          automatic int tb = l * CPT_TEXELS + b;
          automatic logic [BANK_W-1:0] bank_a = head_bank[ta*BANK_W+:BANK_W];
          automatic logic [BANK_W-1:0] bank_b = head_bank[tb*BANK_W+:BANK_W];
          automatic
          logic
          share_bank = head_wide ? (bank_a[BANK_W-1:1] == bank_b[BANK_W-1:1]) : (bank_a == bank_b);
          automatic
          logic
          share_tbank = (head_tbank[ta*TBANK_W+:TBANK_W] == head_tbank[tb*TBANK_W+:TBANK_W]);
          automatic
          logic
          other_line = (head_line[ta*LINE_W+:LINE_W] != head_line[tb*LINE_W+:LINE_W]);
          if (in_pass[ta] && in_pass[tb] && other_line && (share_tbank || share_bank)) begin
            lane_conflict[l] = 1'b1;
          end
        end
      end
    end
  end

  a_no_conflict_in_pass :
  assert property (ps_valid |-> (lane_conflict == '0))
  else $error("cpt_addr: pass holds two lines in one tag bank or one data bank of a lane");

  // every texel of the pass is backed by its line entry and bank reads
  logic [TEXELS-1:0] texel_unbacked;
  always_comb begin
    for (int t = 0; t < TEXELS; t++) begin
      automatic int lane = t / CPT_TEXELS;
      automatic logic [TBANK_W-1:0] tbank = head_tbank[t*TBANK_W+:TBANK_W];
      automatic logic [BANK_W-1:0] bank = head_bank[t*BANK_W+:BANK_W];
      automatic
      logic [LE_W-1:0]
      line_entry = ps_data[PS_LINE_LSB+(lane*CPT_TBANKS+int'(tbank))*LE_W+:LE_W];
      automatic
      logic [BE_W-1:0]
      first_read = ps_data[PS_BANK_LSB+(lane*CPT_DBANKS+int'(bank))*BE_W+:BE_W];
      automatic
      logic [BE_W-1:0]
      second_read = ps_data[PS_BANK_LSB+(lane*CPT_DBANKS+(int'(bank)|1))*BE_W+:BE_W];
      texel_unbacked[t] = in_pass[t] && (!line_entry[LE_VALID_BIT] ||
          (line_entry[LE_ADDR_LSB+:LINE_W] != head_line[t*LINE_W+:LINE_W]) ||
          !first_read[BE_EN_BIT] || (first_read[BE_TB_LSB+:2] != tbank[1:0]) ||
          (head_wide && (!second_read[BE_EN_BIT] || (second_read[BE_TB_LSB+:2] != tbank[1:0]))));
    end
  end

  a_texel_backed :
  assert property (ps_valid |-> (texel_unbacked == '0))
  else $error("cpt_addr: texel of the pass without its line entry or bank read");

  // texel map entries name enabled bank reads
  logic [TEXELS-1:0] map_unbacked;
  always_comb begin
    for (int t = 0; t < TEXELS; t++) begin
      automatic int lane = t / CPT_TEXELS;
      automatic logic [TM_W-1:0] map = ps_data[PS_TMAP_LSB+t*TM_W+:TM_W];
      automatic logic [BANK_W-1:0] bank = map[TM_BANK_LSB+:BANK_W];
      automatic int read = PS_BANK_LSB + (lane * CPT_DBANKS + int'(bank)) * BE_W;
      map_unbacked[t] = map[TM_EN_BIT] && !ps_data[read+BE_EN_BIT];
    end
  end

  a_map_names_bank_read :
  assert property (ps_valid |-> (map_unbacked == '0))
  else $error("cpt_addr: texel map entry names a bank that is not read");

  // masked lanes and error probe cycles read nothing
  logic [CPT_LANES-1:0] lane_reads;
  always_comb begin
    for (int l = 0; l < CPT_LANES; l++) begin
      lane_reads[l] = 1'b0;
      for (int s = 0; s < CPT_TBANKS; s++) begin
        lane_reads[l] |= ps_data[PS_LINE_LSB+(l*CPT_TBANKS+s)*LE_W+LE_VALID_BIT];
      end
      for (int s = 0; s < CPT_DBANKS; s++) begin
        lane_reads[l] |= ps_data[PS_BANK_LSB+(l*CPT_DBANKS+s)*BE_W+BE_EN_BIT];
      end
      for (int k = 0; k < CPT_TEXELS; k++) begin
        lane_reads[l] |= ps_data[PS_TMAP_LSB+(l*CPT_TEXELS+k)*TM_W+TM_EN_BIT];
      end
    end
  end

  a_masked_lane_quiet :
  assert property (ps_valid |-> ((lane_reads & ~ps_data[PS_SB_LSB+SB_LMASK_LSB+:CPT_LANES]) == '0))
  else $error("cpt_addr: masked lane reads texels");

  a_error_quiet :
  assert property (ps_valid && ps_data[PS_ERR_BIT] |-> (lane_reads == '0) && ps_data[PS_PLAST_BIT])
  else $error("cpt_addr: error probe cycle reads texels or takes more than one pass");

  // texel coordinates inside their level
  logic coord_outside;
  always_comb begin
    coord_outside = 1'b0;
    for (int a = 0; a < AXES; a++) begin
      if ((SIZE_W'(u_low_s3[a*COORD_W+:COORD_W]) >= u_size_s3[a*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(u_high_s3[a*COORD_W+:COORD_W]) >= u_size_s3[a*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(v_low_s3[a*COORD_W+:COORD_W]) >= v_size_s3[a*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(v_high_s3[a*COORD_W+:COORD_W]) >= v_size_s3[a*SIZE_W+:SIZE_W])) begin
        coord_outside = 1'b1;
      end
    end
  end

  a_coord_inside_level :
  assert property (valid_s3 |-> !coord_outside)
  else $error("cpt_addr: texel coordinate outside its level");

  // coverage of the split
  c_two_passes :
  cover property (pass_leave && !ps_data[PS_PLAST_BIT] ##1 pass_leave && ps_data[PS_PLAST_BIT]);
  c_stall :
  cover property (ps_valid && !ps_ready);

endmodule

bind cpt_addr cpt_addr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pc_valid(pc_valid),
    .pq_credit(pq_credit),
    .ps_valid(ps_valid),
    .ps_data(ps_data),
    .ps_ready(ps_ready),
    .queue_push(u_split.push),
    .queue_full(u_split.queue_full),
    .head_en(u_split.head_en),
    .head_pass(u_split.head_pass),
    .head_line(u_split.head_line),
    .head_tbank(u_split.head_tbank),
    .head_bank(u_split.head_bank),
    .head_wide(u_split.head_wide),
    .pass_index(u_split.pass_index_q),
    .valid_s3(addr_valid_s3),
    .u_low_s3({
      g_lane[3].u_lane.x0_s3, g_lane[2].u_lane.x0_s3, g_lane[1].u_lane.x0_s3, g_lane[0].u_lane.x0_s3
    }),
    .u_high_s3({
      g_lane[3].u_lane.x1_s3, g_lane[2].u_lane.x1_s3, g_lane[1].u_lane.x1_s3, g_lane[0].u_lane.x1_s3
    }),
    .u_size_s3({
      g_lane[3].u_lane.u_axis_u.size_s3,
      g_lane[2].u_lane.u_axis_u.size_s3,
      g_lane[1].u_lane.u_axis_u.size_s3,
      g_lane[0].u_lane.u_axis_u.size_s3
    }),
    .v_low_s3({
      g_lane[3].u_lane.y0_s3, g_lane[2].u_lane.y0_s3, g_lane[1].u_lane.y0_s3, g_lane[0].u_lane.y0_s3
    }),
    .v_high_s3({
      g_lane[3].u_lane.y1_s3, g_lane[2].u_lane.y1_s3, g_lane[1].u_lane.y1_s3, g_lane[0].u_lane.y1_s3
    }),
    .v_size_s3({
      g_lane[3].u_lane.u_axis_v.size_s3,
      g_lane[2].u_lane.u_axis_v.size_s3,
      g_lane[1].u_lane.u_axis_v.size_s3,
      g_lane[0].u_lane.u_axis_v.size_s3
    })
);
