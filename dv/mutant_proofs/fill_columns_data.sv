module fill_columns_data (
    clk,
    rst_n,
    pd_valid,
    pd_data,
    line_pend,
    line_err,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    fw_data,
    ret_credit,
    pick_tbank,
    pick_setway,
    pick_parity,
    pick_column,
    pick_lane
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam LINES = CPT_PASS_LINES;
  localparam TEXELS = CPT_LANES * CPT_TEXELS;
  localparam SLICES = 3;
  localparam PARITIES = 2;
  localparam COLUMNS = 4;
  localparam COLUMN_W = 64;
  localparam ROW_W = CPT_DROW_BITS;
  localparam BANKS = CPT_TBANKS * PARITIES;
  localparam LANE_ROWS_W = BANKS * ROW_W;
  localparam CELLS = PARITIES * COLUMNS;
  localparam LINES_PER_TBANK = CPT_SETS * CPT_WAYS;

  input clk;
  input rst_n;
  input pd_valid;
  input [PD_W-1:0] pd_data;
  input [CPT_LINES-1:0] line_pend;
  input [CPT_LINES-1:0] line_err;
  input fw_valid;
  input [CPT_TBANK_W-1:0] fw_tbank;
  input [CPT_SETWAY_W-1:0] fw_setway;
  input fw_beat;
  input [CPT_ECLASS_W-1:0] fw_eclass;
  input [CPT_AXI_DATA_W-1:0] fw_data;
  input ret_credit;
  // one line, one 64-bit cell of it and one read copy, held for the whole trace
  input [CPT_TBANK_W-1:0] pick_tbank;
  input [CPT_SETWAY_W-1:0] pick_setway;
  input pick_parity;
  input [1:0] pick_column;
  input [1:0] pick_lane;

  // outputs of both copies, in port order
  `define DATA_OUTPUTS(copy) \
      wire copy``_pd_credit; \
      wire [LINES-1:0] copy``_rel_valid; \
      wire [LINES*CPT_SETWAY_W-1:0] copy``_rel_setway; \
      wire copy``_tx_valid; \
      wire [TX_W-1:0] copy``_tx_data;

  `DATA_OUTPUTS(gold)
  `DATA_OUTPUTS(gate)

  `define DATA_PORTS(copy) \
      .clk(clk), \
      .rst_n(rst_n), \
      .pd_valid(pd_valid), \
      .pd_data(pd_data), \
      .pd_credit(copy``_pd_credit), \
      .line_pend(line_pend), \
      .line_err(line_err), \
      .rel_valid(copy``_rel_valid), \
      .rel_setway(copy``_rel_setway), \
      .fw_valid(fw_valid), \
      .fw_tbank(fw_tbank), \
      .fw_setway(fw_setway), \
      .fw_beat(fw_beat), \
      .fw_eclass(fw_eclass), \
      .fw_data(fw_data), \
      .tx_valid(copy``_tx_valid), \
      .tx_data(copy``_tx_data), \
      .ret_credit(ret_credit)

  cpt_data gold (`DATA_PORTS(gold));

  gate_cpt_data gate (`DATA_PORTS(gate));

  // both copies start from one common state, reset included
  reg first = 1'b1;
  reg [CPT_TBANK_W+CPT_SETWAY_W+5-1:0] pick_q;
  wire [CPT_TBANK_W+CPT_SETWAY_W+5-1:0] pick = {pick_tbank, pick_setway, pick_parity, pick_column, pick_lane};

  always @(posedge clk) begin
    first  <= 1'b0;
    pick_q <= pick;
  end

  always @(*) begin
    if (!first) assume (pick == pick_q);
  end

  wire [CPT_LINES-1:0] line_onehot = {{(CPT_LINES - 1) {1'b0}}, 1'b1} << {pick_tbank, pick_setway};
  wire line_pending = |(line_pend & line_onehot);

  // cells of the picked line written since the reset ended
  wire [CELLS-1:0] cells;

  fill_line_cells u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .fw_valid(fw_valid),
      .fw_tbank(fw_tbank),
      .fw_setway(fw_setway),
      .fw_beat(fw_beat),
      .fw_eclass(fw_eclass),
      .line_tbank(pick_tbank),
      .line_setway(pick_setway),
      .cells(cells)
  );

  wire cells_full = &cells;
  wire cell_written = cells[{pick_parity, pick_column}];

  // head of the pending queue, the same in both copies
  wire head_valid = gold.data_head_valid_s0;
  wire [PD_W-1:0] head = gold.data_head_s0;
  wire head_empty = gold.u_pend.g_slice[0].u_fifo.head_count_q == 2'd0;

  // the pass at the head, as cpt_tag wrote it: every enabled texel names a valid line entry
  // of its lane, the texels of a lane's fine level sit in one level group and those of its
  // coarse level in the other, and a valid entry that names the picked line finds it
  // pending or with every cell written since the reset
  genvar lane;
  genvar texel;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_head_lane
      wire [PL_W-1:0] entry = head[PD_LINE_LSB+(lane*CPT_TBANKS+pick_tbank)*PL_W+:PL_W];
      wire [CPT_SETWAY_W-1:0] setway = {entry[PL_SET_LSB+:CPT_SET_W], entry[PL_WAY_LSB+:CPT_WAY_W]};
      wire names_line = entry[PL_VALID_BIT] && (setway == pick_setway);
      wire [CPT_TEXELS-1:0] fine_group1;
      wire [CPT_TEXELS-1:0] fine_group0;

      for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_texel
        localparam LSB = PD_TEX_LSB + (lane * CPT_TEXELS + texel) * TE_W;
        localparam [0:0] COARSE = (texel >= CPT_TBANKS_PER_GROUP);
        wire enabled = head[LSB+TE_EN_BIT];
        wire [TE_TB_W-1:0] tbank = head[LSB+TE_TB_LSB+:TE_TB_W];
        wire named_valid = head[PD_LINE_LSB+(lane*CPT_TBANKS+tbank)*PL_W+PL_VALID_BIT];
        assign fine_group1[texel] = enabled && (tbank[TE_TB_W-1] ^ COARSE);
        assign fine_group0[texel] = enabled && !(tbank[TE_TB_W-1] ^ COARSE);

        always @(*) begin
          if (head_valid && enabled) assume (named_valid);
        end
      end

      always @(*) begin
        if (head_valid) begin
          assume (!(|fine_group1 && |fine_group0));
          if (names_line) assume (line_pending || cells_full);
        end
      end
    end
  endgenerate

  // bank registers of both copies, by bank index tbank * 2 + parity
  wire [BANKS*COLUMNS-1:0] gold_cols;
  wire [BANKS*COLUMNS-1:0] gate_cols;
  wire [BANKS*CPT_SETWAY_W-1:0] gold_setway;
  wire [BANKS*ROW_W-1:0] gold_row;
  wire [BANKS-1:0] same_cols;

  genvar tbank;
  genvar parity;
  generate
    for (tbank = 0; tbank < CPT_TBANKS; tbank = tbank + 1) begin : g_tbank
      for (parity = 0; parity < PARITIES; parity = parity + 1) begin : g_parity
        localparam BANK = tbank * PARITIES + parity;
        wire same_bank =
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_setway_q ==
                gate.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_setway_q &&
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_row_q ==
                gate.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_row_q;

        assign gold_cols[BANK*COLUMNS+:COLUMNS] =
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_cols_q;
        assign gate_cols[BANK*COLUMNS+:COLUMNS] =
            gate.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_cols_q;
        assign gold_setway[BANK*CPT_SETWAY_W+:CPT_SETWAY_W] =
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_setway_q;
        assign gold_row[BANK*ROW_W+:ROW_W] =
            gold.g_bank_tbank[tbank].g_bank[parity].u_bank.fill_row_q;

        // the mutated copy writes every column while the reset is active and in the first
        // cycle after it, when the pending queue is empty and no cell is counted as written
        assign same_cols[BANK] =
            gold_cols[BANK*COLUMNS+:COLUMNS] == gate_cols[BANK*COLUMNS+:COLUMNS] ||
            (gold_cols[BANK*COLUMNS+:COLUMNS] == 4'h0 && gate_cols[BANK*COLUMNS+:COLUMNS] == 4'hf &&
             head_empty && cells == {CELLS{1'b0}});

        always @(*) begin
          if (first) begin
            assume (same_bank);
            assume (same_cols[BANK]);
          end
          assert (same_bank);
          assert (same_cols[BANK]);
        end
      end
    end
  endgenerate

  // the pending queue
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire same_slice =
          gold.u_pend.g_slice[slice].u_fifo.wr_ptr_q == gate.u_pend.g_slice[slice].u_fifo.wr_ptr_q &&
          gold.u_pend.g_slice[slice].u_fifo.rd_ptr_q == gate.u_pend.g_slice[slice].u_fifo.rd_ptr_q &&
          gold.u_pend.g_slice[slice].u_fifo.ram_count_q == gate.u_pend.g_slice[slice].u_fifo.ram_count_q &&
          gold.u_pend.g_slice[slice].u_fifo.rd_pending_q == gate.u_pend.g_slice[slice].u_fifo.rd_pending_q &&
          gold.u_pend.g_slice[slice].u_fifo.head_count_q == gate.u_pend.g_slice[slice].u_fifo.head_count_q &&
          gold.u_pend.g_slice[slice].u_fifo.head_a_q == gate.u_pend.g_slice[slice].u_fifo.head_a_q &&
          gold.u_pend.g_slice[slice].u_fifo.head_b_q == gate.u_pend.g_slice[slice].u_fifo.head_b_q &&
          gold.u_pend.g_slice[slice].u_fifo.wr_en_q == gate.u_pend.g_slice[slice].u_fifo.wr_en_q &&
          gold.u_pend.g_slice[slice].u_fifo.wr_addr_q == gate.u_pend.g_slice[slice].u_fifo.wr_addr_q &&
          gold.u_pend.g_slice[slice].u_fifo.wr_data_q == gate.u_pend.g_slice[slice].u_fifo.wr_data_q &&
          gold.u_pend.g_slice[slice].u_fifo.fwd_sel_q == gate.u_pend.g_slice[slice].u_fifo.fwd_sel_q &&
          gold.u_pend.g_slice[slice].u_fifo.fwd_data_q == gate.u_pend.g_slice[slice].u_fifo.fwd_data_q &&
          gold.u_pend.g_slice[slice].u_fifo.rd_en_q == gate.u_pend.g_slice[slice].u_fifo.rd_en_q;

      // both copies write the same words at the same addresses of the pending queue, from write
      // registers that are compared above, so its macros read back one free value each (the
      // script cuts them). the forward register stays in the proof and is compared as state
      always @(*) begin
        assume (gold.u_pend.g_slice[slice].u_fifo.u_ram.rd_data ==
                gate.u_pend.g_slice[slice].u_fifo.u_ram.rd_data);
        if (first) assume (same_slice);
        assert (same_slice);
      end
    end
  endgenerate

  wire same_stages =
      gold.data_fill_valid_s1_q == gate.data_fill_valid_s1_q &&
      gold.data_fill_tbank_s1_q == gate.data_fill_tbank_s1_q &&
      gold.data_fill_setway_s1_q == gate.data_fill_setway_s1_q &&
      gold.data_ret_credits_q == gate.data_ret_credits_q &&
      gold.data_pd_credit_q == gate.data_pd_credit_q &&
      gold.data_valid_s1_q == gate.data_valid_s1_q &&
      gold.data_slot_s1_q == gate.data_slot_s1_q &&
      gold.data_err_s1_q == gate.data_err_s1_q &&
      gold.data_qlast_s1_q == gate.data_qlast_s1_q &&
      gold.data_class_s1_q == gate.data_class_s1_q &&
      gold.data_rel_s1_q == gate.data_rel_s1_q &&
      gold.data_line_setway_s1_q == gate.data_line_setway_s1_q &&
      gold.data_tex_s1_q == gate.data_tex_s1_q &&
      gold.data_fine_group_s1_q == gate.data_fine_group_s1_q &&
      gold.data_sb_s1_q == gate.data_sb_s1_q;

  // the picked cell of the picked line, as each copy holds it in the macros of its bank
  wire [4:0] bank_index = {pick_tbank, pick_parity};
  wire [COLUMNS-1:0] gold_bank_cols = gold_cols[bank_index*COLUMNS+:COLUMNS];
  wire [COLUMNS-1:0] gate_bank_cols = gate_cols[bank_index*COLUMNS+:COLUMNS];
  wire [CPT_SETWAY_W-1:0] bank_setway = gold_setway[bank_index*CPT_SETWAY_W+:CPT_SETWAY_W];
  wire [COLUMN_W-1:0] bank_word = gold_row[bank_index*ROW_W+pick_column*COLUMN_W+:COLUMN_W];
  wire gold_writes = gold_bank_cols[pick_column] && (bank_setway == pick_setway);
  wire gate_writes = gate_bank_cols[pick_column] && (bank_setway == pick_setway);
  reg [COLUMN_W-1:0] gold_cell_q;
  reg [COLUMN_W-1:0] gate_cell_q;

  always @(posedge clk) begin
    if (gold_writes) gold_cell_q <= bank_word;
    if (gate_writes) gate_cell_q <= bank_word;
  end

  // a written cell holds the same word in both copies, or both are about to write it
  wire same_cell = !cell_written || gold_cell_q == gate_cell_q || gold_writes;

  // a fill write stage that holds columns holds the line of the issue rule
  wire stage_named =
      gold_bank_cols == 4'h0 ||
      (gold.data_fill_valid_s1_q && gold.data_fill_tbank_s1_q == pick_tbank &&
       gold.data_fill_setway_s1_q == bank_setway);

  always @(*) begin
    if (first) begin
      assume (gold.data_row_s1 == gate.data_row_s1);
      assume (same_stages);
      assume (same_cell);
      assume (stage_named);
    end
    assert (same_stages);
    assert (same_cell);
    assert (stage_named);
  end

  // a read of the picked row by the picked copy finds the same word in both copies, and
  // neither copy writes it in that cycle
  wire [4:0] copy_index = {pick_lane, pick_tbank};
  wire picked_read = gold.data_read_en_s0[copy_index*PARITIES+pick_parity] &&
      gold.data_line_setway_s0[copy_index*CPT_SETWAY_W+:CPT_SETWAY_W] == pick_setway;

  always @(*) begin
    if (picked_read) begin
      assert (gold_cell_q == gate_cell_q);
      assert (gold_writes == gate_writes);
    end
  end

  // every macro read returns the same word in both copies, which the assertion above proves
  // for each macro and row in turn
  reg [LINES*PARITIES-1:0] read_q;

  always @(posedge clk) begin
    read_q <= gold.data_read_en_s0;
  end

  genvar bank;
  genvar column;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_read_lane
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read_bank
        localparam LINE = lane * CPT_TBANKS + bank / PARITIES;
        localparam LSB = lane * LANE_ROWS_W + bank * ROW_W;
        always @(*) begin
          if (read_q[LINE*PARITIES+bank%PARITIES]) begin
            assume (gold.data_row_s1[LSB+:ROW_W] == gate.data_row_s1[LSB+:ROW_W]);
          end
        end
      end
    end
  endgenerate

  // every output, tx_data while tx_valid is high
  always @(*) begin
    assert (gold_pd_credit == gate_pd_credit);
    assert (gold_rel_valid == gate_rel_valid);
    assert (gold_rel_setway == gate_rel_setway);
    assert (gold_tx_valid == gate_tx_valid);
    assert (!gold_tx_valid || gold_tx_data == gate_tx_data);
  end

endmodule
