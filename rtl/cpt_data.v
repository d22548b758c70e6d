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
    fw_group,
    fw_half,
    fw_row,
    fw_data,
    // to cpt_fmt
    tx_valid,
    tx_data,
    ret_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // pending queue write
  input pd_valid;
  input [PD_W-1:0] pd_data;
  output pd_credit;
  input [511:0] line_pend;
  input [511:0] line_err;
  // reference release
  output [31:0] rel_valid;
  output [191:0] rel_setway;
  // fill write
  input fw_valid;
  input fw_group;
  input fw_half;
  input [7:0] fw_row;
  input [255:0] fw_data;
  // to cpt_fmt
  output tx_valid;
  output [TX_W-1:0] tx_data;
  input ret_credit;

  localparam LINES = CPT_LANES * CPT_TBANKS;
  localparam READS = CPT_LANES * CPT_DBANKS;
  localparam TEXELS = CPT_LANES * CPT_TEXELS;
  localparam WORD_W = 64;
  localparam LANE_WORDS_W = CPT_DBANKS * WORD_W;
  localparam SETWAY_W = CPT_SET_W + CPT_WAY_W;
  localparam TB_W = 2;
  localparam BANK_W = 4;
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;
  localparam ROWS = 256;
  localparam CLASS_W = 2;
  localparam COUNT_W = $clog2(CPT_PEND_DEPTH + 3);
  localparam CREDIT_W = $clog2(CPT_RETQ_DEPTH + 1);

  // pending queue
  wire data_issue_s0;
  wire data_head_valid_s0;
  wire [PD_W-1:0] data_head_s0;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_pend_full;
  wire [COUNT_W-1:0] data_pend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cpt_fifo_ram #(
      .DEPTH(CPT_PEND_DEPTH),
      .WIDTH(PD_W)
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

  // line state of the head pass
  wire [LINES-1:0] data_line_pend_s0;
  wire [LINES-1:0] data_line_err_s0;
  wire [LINES*SETWAY_W-1:0] data_line_setway_s0;

  genvar lane;
  genvar tbank;
  genvar bank;
  genvar texel;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_line_lane
      for (tbank = 0; tbank < CPT_TBANKS; tbank = tbank + 1) begin : g_line
        localparam LINE = lane * CPT_TBANKS + tbank;
        wire [PL_W-1:0] entry = data_head_s0[PD_LINE_LSB+LINE*PL_W+:PL_W];
        wire [SETWAY_W-1:0] setway = {entry[PL_SET_LSB+:CPT_SET_W], entry[PL_WAY_LSB+:CPT_WAY_W]};
        wire [LINES_PER_TBANK-1:0] pend_bank = line_pend[tbank*LINES_PER_TBANK+:LINES_PER_TBANK];
        wire [LINES_PER_TBANK-1:0] err_bank = line_err[tbank*LINES_PER_TBANK+:LINES_PER_TBANK];

        assign data_line_pend_s0[LINE] = entry[PL_VALID_BIT] & pend_bank[setway];
        assign data_line_err_s0[LINE] = entry[PL_VALID_BIT] & err_bank[setway];
        assign data_line_setway_s0[LINE*SETWAY_W+:SETWAY_W] = setway;
      end
    end
  endgenerate

  // issue
  reg [CREDIT_W-1:0] data_ret_credits_q;
  wire data_qfirst_s0 = data_head_s0[PD_QFIRST_BIT];
  wire data_lines_ready_s0 = ~|data_line_pend_s0;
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
  reg  [ CLASS_W-1:0] data_class_s0;

  always @(*) begin
    case (data_fmt_s0)
      CPT_FMT_BC3, CPT_FMT_BC5: data_class_s0 = CPT_ELEM_16B;
      CPT_FMT_RGBA16F, CPT_FMT_BC1, CPT_FMT_BC4: data_class_s0 = CPT_ELEM_8B;
      default: data_class_s0 = CPT_ELEM_4B;
    endcase
  end

  // read stage
  reg data_valid_s1_q;
  reg [CPT_SLOT_W-1:0] data_slot_s1_q;
  reg data_err_s1_q;
  reg data_plast_s1_q;
  reg data_qlast_s1_q;
  reg [CLASS_W-1:0] data_class_s1_q;
  reg [LINES-1:0] data_rel_s1_q;
  reg [LINES*SETWAY_W-1:0] data_line_setway_s1_q;
  reg [TEXELS*TM_W-1:0] data_tmap_s1_q;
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
    data_plast_s1_q <= data_head_s0[PD_PLAST_BIT];
    data_qlast_s1_q <= data_head_s0[PD_QLAST_BIT];
    data_class_s1_q <= data_class_s0;
    data_rel_s1_q <= data_head_s0[PD_REL_LSB+:LINES];
    data_line_setway_s1_q <= data_line_setway_s0;
    data_tmap_s1_q <= data_head_s0[PD_TMAP_LSB+:TEXELS*TM_W];
    data_sb_s1_q <= data_head_s0[PD_SB_LSB+:SB_W];
  end

  // bank copies, one per lane
  wire [READS*WORD_W-1:0] data_word_s1;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_copy_lane
      for (bank = 0; bank < CPT_DBANKS; bank = bank + 1) begin : g_copy
        localparam READ = lane * CPT_DBANKS + bank;
        localparam GROUP = bank / CPT_DBANKS_PER_GROUP;
        localparam HALF = (bank / CPT_FILLS_PER_CYCLE) % 2;
        localparam FIRST_LINE = lane * CPT_TBANKS + GROUP * CPT_TBANKS_PER_GROUP;
        wire [BE_W-1:0] entry = data_head_s0[PD_BANK_LSB+READ*BE_W+:BE_W];
        wire [TB_W-1:0] entry_tb = entry[BE_TB_LSB+:TB_W];
        wire [CPT_TBANKS_PER_GROUP*SETWAY_W-1:0] group_setway =
            data_line_setway_s0[FIRST_LINE*SETWAY_W+:CPT_TBANKS_PER_GROUP*SETWAY_W];
        wire [SETWAY_W-1:0] setway = group_setway[entry_tb*SETWAY_W+:SETWAY_W];
        wire read_en = data_issue_s0 & entry[BE_EN_BIT];
        wire write_en = fw_valid & (fw_group == GROUP[0]) & (fw_half == HALF[0]);

        cpt_ram_1r1w #(
            .DEPTH(ROWS),
            .WIDTH(WORD_W)
        ) u_copy (
            .clk(clk),
            .rd_en(read_en),
            .rd_addr({entry_tb, setway}),
            .rd_data(data_word_s1[READ*WORD_W+:WORD_W]),
            .wr_en(write_en),
            .wr_addr(fw_row),
            .wr_data(fw_data[(bank%CPT_FILLS_PER_CYCLE)*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // texel extraction and assembly
  reg [TEXELS-1:0] data_tvalid_q;
  reg data_err_q;
  wire [TEXELS-1:0] data_tmap_en_s1;
  wire [TEXELS*CPT_ELEM_W-1:0] data_texels_s1;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_texel_lane
      wire [LANE_WORDS_W-1:0] words = data_word_s1[lane*LANE_WORDS_W+:LANE_WORDS_W];

      // rotated by one word, so the same select picks bank + 1
      wire [LANE_WORDS_W-1:0] words_next = {words[WORD_W-1:0], words[LANE_WORDS_W-1:WORD_W]};

      for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_texel
        localparam TEXEL = lane * CPT_TEXELS + texel;
        wire [TM_W-1:0] entry = data_tmap_s1_q[TEXEL*TM_W+:TM_W];
        wire [BANK_W-1:0] entry_bank = entry[TM_BANK_LSB+:BANK_W];
        wire [WORD_W-1:0] word_low = words[entry_bank*WORD_W+:WORD_W];
        wire [WORD_W-1:0] word_high = words_next[entry_bank*WORD_W+:WORD_W];
        wire [WORD_W/2-1:0] word_half = entry[TM_POS_BIT] ? word_low[WORD_W-1:WORD_W/2] :
            word_low[WORD_W/2-1:0];
        reg [CPT_ELEM_W-1:0] element;
        reg [CPT_ELEM_W-1:0] data_asm_q;

        always @(*) begin
          case (data_class_s1_q)
            CPT_ELEM_16B: element = {word_high, word_low};
            CPT_ELEM_8B: element = {{(CPT_ELEM_W - WORD_W) {1'b0}}, word_low};
            default: element = {{(CPT_ELEM_W - WORD_W / 2) {1'b0}}, word_half};
          endcase
        end

        always @(posedge clk) begin
          if (data_valid_s1_q && entry[TM_EN_BIT] && !data_plast_s1_q) begin
            data_asm_q <= element;
          end
        end

        assign data_tmap_en_s1[TEXEL] = entry[TM_EN_BIT];
        assign data_texels_s1[TEXEL*CPT_ELEM_W+:CPT_ELEM_W] =
            entry[TM_EN_BIT] ? element :
            data_tvalid_q[TEXEL] ? data_asm_q : {CPT_ELEM_W{1'b0}};
      end
    end
  endgenerate

  // probe cycle state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_tvalid_q <= {TEXELS{1'b0}};
      data_err_q <= 1'b0;
    end else if (data_valid_s1_q) begin
      if (data_plast_s1_q) begin
        data_tvalid_q <= {TEXELS{1'b0}};
        data_err_q <= 1'b0;
      end else begin
        data_tvalid_q <= data_tvalid_q | data_tmap_en_s1;
        data_err_q <= data_err_q | data_err_s1_q;
      end
    end
  end

  // output record
  assign tx_valid = data_valid_s1_q & data_plast_s1_q;
  assign tx_data[TX_SLOT_LSB+:CPT_SLOT_W] = data_slot_s1_q;
  assign tx_data[TX_ERR_BIT] = data_err_q | data_err_s1_q;
  assign tx_data[TX_QLAST_BIT] = data_qlast_s1_q;
  assign tx_data[TX_TVALID_LSB+:TEXELS] = data_tvalid_q | data_tmap_en_s1;
  assign tx_data[TX_DATA_LSB+:TEXELS*CPT_ELEM_W] = data_texels_s1;
  assign tx_data[TX_SB_LSB+:SB_W] = data_sb_s1_q;

  // reference release, the cycle after the bank read
  assign rel_valid = data_valid_s1_q ? data_rel_s1_q : {LINES{1'b0}};
  assign rel_setway = data_line_setway_s1_q;

endmodule
