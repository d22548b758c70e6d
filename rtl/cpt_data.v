module cpt_data (
    clk,
    rst_n,
    // pending queue write
    pd_valid,
    pd_data,
    pd_credit,
    line_pend,
    line_err,
    // reference release
    rel_valid,
    rel_setway,
    // fill write
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    fw_data,
    // to cpt_fmt
    tx_valid,
    tx_data,
    ret_credit
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  input clk;
  input rst_n;
  // pending queue write
  input pd_valid;
  input [PD_W-1:0] pd_data;
  output pd_credit;
  input [CPT_LINES-1:0] line_pend;
  input [CPT_LINES-1:0] line_err;
  // reference release
  output [CPT_PASS_LINES-1:0] rel_valid;
  output [CPT_PASS_LINES*CPT_SETWAY_W-1:0] rel_setway;
  // fill write
  input fw_valid;
  input [CPT_TBANK_W-1:0] fw_tbank;
  input [CPT_SETWAY_W-1:0] fw_setway;
  input fw_beat;
  input [CPT_ECLASS_W-1:0] fw_eclass;
  input [CPT_AXI_DATA_W-1:0] fw_data;
  // to cpt_fmt
  output tx_valid;
  output [TX_W-1:0] tx_data;
  input ret_credit;

  localparam LINES = CPT_PASS_LINES;
  localparam TEXELS = CPT_LANES * CPT_TEXELS;
  localparam SETWAY_W = CPT_SETWAY_W;
  localparam ROW_W = CPT_DROW_BITS;
  localparam PARITIES = 2;
  localparam PARITY_W = $clog2(PARITIES);
  localparam COLUMN_W = 64;
  localparam COLUMNS = ROW_W / COLUMN_W;
  localparam WORD_W = 32;
  localparam HALF_W = ROW_W / 2;
  localparam LANE_ROWS = CPT_TBANKS * PARITIES;
  localparam LANE_ROWS_W = LANE_ROWS * ROW_W;
  localparam GROUP_ROWS_W = LANE_ROWS_W / CPT_GROUPS;
  localparam BANK_W = CPT_TBANK_W - 1;
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;
  localparam COUNT_W = $clog2(CPT_PEND_DEPTH + 3);
  localparam CREDIT_W = $clog2(CPT_RETQ_DEPTH + 1);
  // 12 macros per slice of the pending queue
  localparam PEND_SLICES = 3;

  // pending queue
  wire data_issue_s0;
  wire data_head_valid_s0;
  wire [PD_W-1:0] data_head_s0;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_pend_full;
  wire [COUNT_W-1:0] data_pend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cpt_fifo_sliced #(
      .DEPTH (CPT_PEND_DEPTH),
      .WIDTH (PD_W),
      .SLICES(PEND_SLICES)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .push(pd_valid),
      .push_data(pd_data),
      .pop(data_issue_s0),
      .out_valid(data_head_valid_s0),
      .out_data(data_head_s0),
      .full(data_pend_full),
      .count(data_pend_count)
  );

  // line in the fill write stage, held for the issue rule
  reg data_fill_valid_s1_q;
  reg [CPT_TBANK_W-1:0] data_fill_tbank_s1_q;
  reg [SETWAY_W-1:0] data_fill_setway_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_fill_valid_s1_q <= 1'b0;
    end else begin
      data_fill_valid_s1_q <= fw_valid;
    end
  end

  always @(posedge clk) begin
    if (fw_valid) begin
      data_fill_tbank_s1_q  <= fw_tbank;
      data_fill_setway_s1_q <= fw_setway;
    end
  end

  // line state of the head pass; a line whose beat is in the fill write stage waits one more
  // cycle, because cpt_tag clears pend at the edge that loads the stage, one edge before the
  // macros are written
  wire [LINES-1:0] data_line_wait_s0;
  wire [LINES-1:0] data_line_err_s0;
  wire [LINES*SETWAY_W-1:0] data_line_setway_s0;

  genvar lane;
  genvar tbank;
  genvar parity;
  genvar texel;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_line_lane
      for (tbank = 0; tbank < CPT_TBANKS; tbank = tbank + 1) begin : g_line
        localparam LINE = lane * CPT_TBANKS + tbank;
        localparam [CPT_TBANK_W-1:0] TB = tbank;
        wire [PL_W-1:0] entry = data_head_s0[PD_LINE_LSB+LINE*PL_W+:PL_W];
        wire [SETWAY_W-1:0] setway = {entry[PL_SET_LSB+:CPT_SET_W], entry[PL_WAY_LSB+:CPT_WAY_W]};
        wire [LINES_PER_TBANK-1:0] pend_bank = line_pend[tbank*LINES_PER_TBANK+:LINES_PER_TBANK];
        wire [LINES_PER_TBANK-1:0] err_bank = line_err[tbank*LINES_PER_TBANK+:LINES_PER_TBANK];
        wire written = data_fill_valid_s1_q & (data_fill_tbank_s1_q == TB) &
            (data_fill_setway_s1_q == setway);

        assign data_line_wait_s0[LINE] = entry[PL_VALID_BIT] & (pend_bank[setway] | written);
        assign data_line_err_s0[LINE] = entry[PL_VALID_BIT] & err_bank[setway];
        assign data_line_setway_s0[LINE*SETWAY_W+:SETWAY_W] = setway;
      end
    end
  endgenerate

  // issue
  reg [CREDIT_W-1:0] data_ret_credits_q;
  wire data_qfirst_s0 = data_head_s0[PD_QFIRST_BIT];
  wire data_lines_ready_s0 = ~|data_line_wait_s0;
  wire data_credit_ok_s0 = ~data_qfirst_s0 | (data_ret_credits_q != {CREDIT_W{1'b0}});
  wire data_credit_take_s0 = data_issue_s0 & data_qfirst_s0;
  wire data_err_s0 = data_head_s0[PD_ERR_BIT] | (|data_line_err_s0);

  assign data_issue_s0 = data_head_valid_s0 & data_lines_ready_s0 & data_credit_ok_s0;

  // return credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_ret_credits_q <= CPT_RETQ_DEPTH[CREDIT_W-1:0];
    end else if (ret_credit != data_credit_take_s0) begin
      data_ret_credits_q <= ret_credit ? data_ret_credits_q + 1'b1 : data_ret_credits_q - 1'b1;
    end
  end

  // pending queue credit
  reg data_pd_credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pd_credit_q <= 1'b0;
    end else begin
      data_pd_credit_q <= data_issue_s0;
    end
  end

  assign pd_credit = data_pd_credit_q;

  // element class
  wire [TC_FMT_W-1:0] data_fmt_s0 = data_head_s0[PD_SB_LSB+SB_FMT_LSB+:TC_FMT_W];
  reg [CPT_ECLASS_W-1:0] data_class_s0;

  always @(*) begin
    case (data_fmt_s0)
      CPT_FMT_BC3, CPT_FMT_BC5: data_class_s0 = CPT_ELEM_16B;
      CPT_FMT_RGBA16F, CPT_FMT_BC1, CPT_FMT_BC4: data_class_s0 = CPT_ELEM_8B;
      default: data_class_s0 = CPT_ELEM_4B;
    endcase
  end

  // group of each lane's fine level; the coarse level sits in the other group, so every
  // enabled texel names it
  wire [CPT_LANES-1:0] data_fine_group_s0;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_group_lane
      wire [CPT_TEXELS-1:0] names_group1;

      for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_group_texel
        localparam [0:0] COARSE = (texel >= CPT_TBANKS_PER_GROUP);
        localparam LSB = PD_TEX_LSB + (lane * CPT_TEXELS + texel) * TE_W;
        assign names_group1[texel] = data_head_s0[LSB+TE_EN_BIT] &
            (data_head_s0[LSB+TE_TB_LSB+TE_TB_W-1] ^ COARSE);
      end

      assign data_fine_group_s0[lane] = |names_group1;
    end
  endgenerate

  // read stage
  reg data_valid_s1_q;
  reg [CPT_SLOT_W-1:0] data_slot_s1_q;
  reg data_err_s1_q;
  reg data_qlast_s1_q;
  reg [CPT_ECLASS_W-1:0] data_class_s1_q;
  reg [LINES-1:0] data_rel_s1_q;
  reg [LINES*SETWAY_W-1:0] data_line_setway_s1_q;
  reg [TEXELS*TE_W-1:0] data_tex_s1_q;
  reg [CPT_LANES-1:0] data_fine_group_s1_q;
  reg [SB_W-1:0] data_sb_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_s1_q <= 1'b0;
    end else begin
      data_valid_s1_q <= data_issue_s0;
    end
  end

  always @(posedge clk) begin
    data_slot_s1_q <= data_head_s0[PD_SLOT_LSB+:CPT_SLOT_W];
    data_err_s1_q <= data_err_s0;
    data_qlast_s1_q <= data_head_s0[PD_QLAST_BIT];
    data_class_s1_q <= data_class_s0;
    data_rel_s1_q <= data_head_s0[PD_REL_LSB+:LINES];
    data_line_setway_s1_q <= data_line_setway_s0;
    data_tex_s1_q <= data_head_s0[PD_TEX_LSB+:TEXELS*TE_W];
    data_fine_group_s1_q <= data_fine_group_s0;
    data_sb_s1_q <= data_head_s0[PD_SB_LSB+:SB_W];
  end

  // fill write decode, by 64-bit column; a 4-byte beat carries one row of each parity
  wire data_fw_wide = (fw_eclass != CPT_ELEM_4B);
  wire [ROW_W-1:0] data_fw_even = data_fw_wide ? fw_data : {2{fw_data[HALF_W-1:0]}};
  wire [ROW_W-1:0] data_fw_odd = data_fw_wide ? fw_data : {2{fw_data[ROW_W-1:HALF_W]}};
  wire [COLUMNS/2-1:0] data_fw_half_cols = {(COLUMNS / 2) {1'b1}};
  wire [COLUMNS-1:0] data_fw_narrow_cols = fw_beat ? {data_fw_half_cols, {(COLUMNS / 2) {1'b0}}} :
      {{(COLUMNS / 2) {1'b0}}, data_fw_half_cols};
  wire [COLUMNS-1:0] data_fw_even_cols = data_fw_wide ? {COLUMNS{~fw_beat}} : data_fw_narrow_cols;
  wire [COLUMNS-1:0] data_fw_odd_cols = data_fw_wide ? {COLUMNS{fw_beat}} : data_fw_narrow_cols;

  // read enables are collected for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINES*PARITIES-1:0] data_read_en_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CPT_LANES*LANE_ROWS_W-1:0] data_row_s1;

  // data banks: tag bank by row parity, one read copy per lane
  generate
    for (tbank = 0; tbank < CPT_TBANKS; tbank = tbank + 1) begin : g_bank_tbank
      for (parity = 0; parity < PARITIES; parity = parity + 1) begin : g_bank
        localparam BANK = tbank * PARITIES + parity;
        localparam [CPT_TBANK_W-1:0] TB = tbank;
        localparam [PARITY_W-1:0] PAR = parity;
        wire [COLUMNS-1:0] fill_cols = (parity == 0) ? data_fw_even_cols : data_fw_odd_cols;
        wire [ROW_W-1:0] fill_row = (parity == 0) ? data_fw_even : data_fw_odd;
        wire [CPT_LANES*SETWAY_W-1:0] setway;
        wire [CPT_LANES-1:0] read_en;
        wire [CPT_LANES*ROW_W-1:0] rows;

        // lanes in the line order of the pass
        for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
          localparam LINE = lane * CPT_TBANKS + tbank;
          assign setway[lane*SETWAY_W+:SETWAY_W] = data_line_setway_s0[LINE*SETWAY_W+:SETWAY_W];
          assign data_read_en_s0[LINE*PARITIES+parity] = read_en[lane];
          assign data_row_s1[lane*LANE_ROWS_W+BANK*ROW_W+:ROW_W] = rows[lane*ROW_W+:ROW_W];
        end

        cpt_data_bank u_bank (
            .clk(clk),
            .rst_n(rst_n),
            .tbank(TB),
            .parity(PAR),
            .data_head_s0(data_head_s0[PD_TEX_LSB+:TEXELS*TE_W]),
            .data_issue_s0(data_issue_s0),
            .data_setway_s0(setway),
            .fw_valid(fw_valid),
            .fw_tbank(fw_tbank),
            .fw_setway(fw_setway),
            .fw_cols(fill_cols),
            .fw_row(fill_row),
            .data_read_en_s0(read_en),
            .data_row_s1(rows)
        );
      end
    end
  endgenerate

  // texel select: the lane's rows are split by level first, so that every texel picks its
  // row by bank in group and parity among the eight rows of its own level
  wire [TEXELS-1:0] data_tvalid_s1;
  wire [TEXELS*CPT_ELEM_W-1:0] data_texels_s1;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_texel_lane
      wire [LANE_ROWS_W-1:0] rows = data_row_s1[lane*LANE_ROWS_W+:LANE_ROWS_W];
      wire [GROUP_ROWS_W-1:0] group0_rows = rows[0+:GROUP_ROWS_W];
      wire [GROUP_ROWS_W-1:0] group1_rows = rows[GROUP_ROWS_W+:GROUP_ROWS_W];
      wire fine_group = data_fine_group_s1_q[lane];
      wire [GROUP_ROWS_W-1:0] fine_rows = fine_group ? group1_rows : group0_rows;
      wire [GROUP_ROWS_W-1:0] coarse_rows = fine_group ? group0_rows : group1_rows;

      for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_texel
        localparam TEXEL = lane * CPT_TEXELS + texel;
        wire [GROUP_ROWS_W-1:0] level_rows = (texel < CPT_TBANKS_PER_GROUP) ? fine_rows : coarse_rows;
        wire [TE_W-1:0] entry = data_tex_s1_q[TEXEL*TE_W+:TE_W];
        wire [BANK_W-1:0] entry_bank = entry[TE_TB_LSB+:BANK_W];
        wire [TE_COL_W-1:0] entry_col = entry[TE_COL_LSB+:TE_COL_W];
        wire [ROW_W-1:0] row = level_rows[{entry_bank, entry[TE_PAR_BIT]}*ROW_W+:ROW_W];
        // 64- and 128-bit elements start at even and quad columns, so their upper words
        // select among fewer columns
        wire [WORD_W-1:0] word0 = row[entry_col*WORD_W+:WORD_W];
        wire [WORD_W-1:0] word1 = row[{entry_col[2:1], 1'b1}*WORD_W+:WORD_W];
        wire [2*WORD_W-1:0] words23 = row[{entry_col[2], 2'b10}*WORD_W+:2*WORD_W];
        reg [CPT_ELEM_W-1:0] element;

        always @(*) begin
          case (data_class_s1_q)
            CPT_ELEM_16B: element = {words23, word1, word0};
            CPT_ELEM_8B: element = {{(CPT_ELEM_W - 2 * WORD_W) {1'b0}}, word1, word0};
            default: element = {{(CPT_ELEM_W - WORD_W) {1'b0}}, word0};
          endcase
        end

        assign data_tvalid_s1[TEXEL] = entry[TE_EN_BIT];
        assign data_texels_s1[TEXEL*CPT_ELEM_W+:CPT_ELEM_W] =
            entry[TE_EN_BIT] ? element : {CPT_ELEM_W{1'b0}};
      end
    end
  endgenerate

  // output record
  assign tx_valid = data_valid_s1_q;
  assign tx_data[TX_SLOT_LSB+:CPT_SLOT_W] = data_slot_s1_q;
  assign tx_data[TX_ERR_BIT] = data_err_s1_q;
  assign tx_data[TX_QLAST_BIT] = data_qlast_s1_q;
  assign tx_data[TX_TVALID_LSB+:TEXELS] = data_tvalid_s1;
  assign tx_data[TX_DATA_LSB+:TEXELS*CPT_ELEM_W] = data_texels_s1;
  assign tx_data[TX_SB_LSB+:SB_W] = data_sb_s1_q;

  // reference release, the cycle after the bank read
  assign rel_valid = data_valid_s1_q ? data_rel_s1_q : {LINES{1'b0}};
  assign rel_setway = data_line_setway_s1_q;

endmodule
