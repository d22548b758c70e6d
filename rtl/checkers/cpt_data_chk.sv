module cpt_data_chk (
    clk,
    rst_n,
    pd_valid,
    pd_data,
    pd_credit,
    line_pend,
    line_err,
    rel_valid,
    rel_setway,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    fw_data,
    tx_valid,
    tx_data,
    ret_credit,
    head_valid,
    head_data,
    issue,
    read_en,
    pend_count,
    pend_full,
    ret_credits,
    line_wait,
    stage_cols,
    stage_setway
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int LINES = CPT_PASS_LINES;
  localparam int TEXELS = CPT_LANES * CPT_TEXELS;
  localparam int PARITIES = 2;
  localparam int ROWS = CPT_SETS * CPT_WAYS;
  localparam int LINE_BITS = 512;
  localparam int BEAT_BITS = CPT_AXI_DATA_W;
  localparam int COUNT_W = $clog2(CPT_PEND_DEPTH + 3);
  localparam int CREDIT_W = $clog2(CPT_RETQ_DEPTH + 1);
  localparam int PTR_W = $clog2(CPT_PEND_DEPTH);
  localparam int HELD_W = $clog2(CPT_PEND_DEPTH + 1);
  localparam int PCOUT_W = CPT_SLOT_W + 1 + SB_W;
  localparam int BANKS = CPT_TBANKS * PARITIES;
  localparam int COLUMNS = CPT_DROW_BITS / 64;

  input logic clk;
  input logic rst_n;
  input logic pd_valid;
  input logic [PD_W-1:0] pd_data;
  input logic pd_credit;
  input logic [CPT_LINES-1:0] line_pend;
  input logic [CPT_LINES-1:0] line_err;
  input logic [LINES-1:0] rel_valid;
  input logic [LINES*CPT_SETWAY_W-1:0] rel_setway;
  input logic fw_valid;
  input logic [CPT_TBANK_W-1:0] fw_tbank;
  input logic [CPT_SETWAY_W-1:0] fw_setway;
  input logic fw_beat;
  input logic [CPT_ECLASS_W-1:0] fw_eclass;
  input logic [CPT_AXI_DATA_W-1:0] fw_data;
  input logic tx_valid;
  input logic [TX_W-1:0] tx_data;
  input logic ret_credit;
  input logic head_valid;
  input logic [PD_W-1:0] head_data;
  input logic issue;
  input logic [LINES*PARITIES-1:0] read_en;
  input logic [COUNT_W-1:0] pend_count;
  input logic pend_full;
  input logic [CREDIT_W-1:0] ret_credits;
  input logic [LINES-1:0] line_wait;
  input logic [BANKS*COLUMNS-1:0] stage_cols;
  input logic [BANKS*CPT_SETWAY_W-1:0] stage_setway;

  // rst_n is only used as an asynchronous reset here, so assertions are disabled through a
  // flop that it clears, which also skips the first edge after reset
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!out_of_reset);

  // record fields
  function automatic logic [PL_W-1:0] line_entry(input logic [PD_W-1:0] pass, input int line);
    return pass[PD_LINE_LSB+line*PL_W+:PL_W];
  endfunction

  function automatic logic [CPT_SETWAY_W-1:0] line_setway(input logic [PD_W-1:0] pass,
                                                          input int line);
    int lsb = PD_LINE_LSB + line * PL_W;
    return {pass[lsb+PL_SET_LSB+:CPT_SET_W], pass[lsb+PL_WAY_LSB+:CPT_WAY_W]};
  endfunction

  function automatic int state_index(input logic [PD_W-1:0] pass, input int line);
    return (line % CPT_TBANKS) * ROWS + int'(line_setway(pass, line));
  endfunction

  function automatic logic [TE_W-1:0] tex_entry(input logic [PD_W-1:0] pass, input int texel);
    return pass[PD_TEX_LSB+texel*TE_W+:TE_W];
  endfunction

  // any valid line of the pass shows the state bit
  function automatic logic pass_pending(input logic [PD_W-1:0] pass,
                                        input logic [CPT_LINES-1:0] state);
    logic any = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (line_entry(pass, line) [PL_VALID_BIT] && state[state_index(pass, line)]) begin
        any = 1'b1;
      end
    end
    return any;
  endfunction

  // every released line is a valid line of the pass, with its set and way
  function automatic logic release_matches(input logic [LINES-1:0] valid,
                                           input logic [LINES*CPT_SETWAY_W-1:0] setway,
                                           input logic [PD_W-1:0] pass);
    logic ok = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      if (valid[line]) begin
        if (!line_entry(pass, line) [PL_VALID_BIT]) ok = 1'b0;
        if (setway[line*CPT_SETWAY_W+:CPT_SETWAY_W] != line_setway(pass, line)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // released and read lines are valid line entries
  function automatic logic pass_consistent(input logic [PD_W-1:0] pass);
    logic ok = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      if (pass[PD_REL_LSB+line] && !line_entry(pass, line) [PL_VALID_BIT]) ok = 1'b0;
    end
    for (int texel = 0; texel < TEXELS; texel++) begin
      logic [TE_W-1:0] entry = tex_entry(pass, texel);
      int line = (texel / CPT_TEXELS) * CPT_TBANKS + int'(entry[TE_TB_LSB+:TE_TB_W]);
      if (entry[TE_EN_BIT] && !line_entry(pass, line) [PL_VALID_BIT]) ok = 1'b0;
    end
    return ok;
  endfunction

  // the texel select takes a lane's fine level from one group and its coarse level from the other
  function automatic logic levels_in_groups(input logic [PD_W-1:0] pass);
    logic ok = 1'b1;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      logic seen = 1'b0;
      logic fine_group = 1'b0;
      for (int texel = 0; texel < CPT_TEXELS; texel++) begin
        logic [TE_W-1:0] entry = tex_entry(pass, lane * CPT_TEXELS + texel);
        logic coarse = (texel >= CPT_TBANKS_PER_GROUP);
        logic group = entry[TE_TB_LSB+TE_TB_W-1] ^ coarse;
        if (entry[TE_EN_BIT]) begin
          if (seen && (group != fine_group)) ok = 1'b0;
          seen = 1'b1;
          fine_group = group;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic [TEXELS-1:0] texel_mask(input logic [PD_W-1:0] pass);
    logic [TEXELS-1:0] mask;
    for (int texel = 0; texel < TEXELS; texel++) begin
      mask[texel] = pass[PD_TEX_LSB+texel*TE_W+TE_EN_BIT];
    end
    return mask;
  endfunction

  // reference copy of the pending queue
  logic [  PD_W-1:0] model_pass [CPT_PEND_DEPTH];
  logic [ PTR_W-1:0] model_wr;
  logic [ PTR_W-1:0] model_rd;
  logic [HELD_W-1:0] model_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr   <= '0;
      model_rd   <= '0;
      model_held <= '0;
    end else begin
      if (pd_valid) begin
        model_pass[model_wr] <= pd_data;
        model_wr <= (model_wr == PTR_W'(CPT_PEND_DEPTH - 1)) ? '0 : model_wr + 1'b1;
      end
      if (issue) begin
        model_rd <= (model_rd == PTR_W'(CPT_PEND_DEPTH - 1)) ? '0 : model_rd + 1'b1;
      end
      model_held <= model_held + HELD_W'(pd_valid) - HELD_W'(issue);
    end
  end

  // shadow copy of the cache lines, written by fill beats
  logic [LINE_BITS-1:0] shadow[CPT_LINES];

  always_ff @(posedge clk) begin
    if (fw_valid) begin
      shadow[int'(fw_tbank)*ROWS+int'(fw_setway)][int'(fw_beat)*BEAT_BITS+:BEAT_BITS] <= fw_data;
    end
  end

  // expected element of each texel of the head pass, from its line's bytes
  function automatic logic [TEXELS*CPT_ELEM_W-1:0] expected_texels(input logic [PD_W-1:0] pass);
    logic [TEXELS*CPT_ELEM_W-1:0] texels = '0;
    logic [4:0] fmt = pass[PD_SB_LSB+SB_FMT_LSB+:5];
    int bytes = ((fmt == CPT_FMT_BC3) || (fmt == CPT_FMT_BC5)) ? 16 :
        ((fmt == CPT_FMT_RGBA16F) || (fmt == CPT_FMT_BC1) || (fmt == CPT_FMT_BC4)) ? 8 : 4;
    for (int texel = 0; texel < TEXELS; texel++) begin
      logic [TE_W-1:0] entry = tex_entry(pass, texel);
      int line = (texel / CPT_TEXELS) * CPT_TBANKS + int'(entry[TE_TB_LSB+:TE_TB_W]);
      int column = int'(entry[TE_COL_LSB+:TE_COL_W]);
      int parity = int'(entry[TE_PAR_BIT]);
      int offset = (bytes == 4) ? 16 * (2 * (column / 4) + parity) + 4 * (column % 4) :
          32 * parity + 4 * column;
      logic [LINE_BITS-1:0] bits = shadow[state_index(pass, line)];
      if (entry[TE_EN_BIT]) begin
        for (int b = 0; b < bytes; b++) begin
          texels[texel*CPT_ELEM_W+b*8+:8] = bits[(offset+b)*8+:8];
        end
      end
    end
    return texels;
  endfunction

  // reference queue of outputs, one per pass
  logic [PCOUT_W-1:0] model_out[CPT_PEND_DEPTH];
  logic [PTR_W-1:0] out_wr;
  logic [PTR_W-1:0] out_rd;
  logic [HELD_W-1:0] out_held;
  wire [PCOUT_W-1:0] pd_out = {
    pd_data[PD_SLOT_LSB+:CPT_SLOT_W], pd_data[PD_QLAST_BIT], pd_data[PD_SB_LSB+:SB_W]
  };
  wire [PCOUT_W-1:0] tx_out = {
    tx_data[TX_SLOT_LSB+:CPT_SLOT_W], tx_data[TX_QLAST_BIT], tx_data[TX_SB_LSB+:SB_W]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr   <= '0;
      out_rd   <= '0;
      out_held <= '0;
    end else begin
      if (pd_valid) begin
        model_out[out_wr] <= pd_out;
        out_wr <= (out_wr == PTR_W'(CPT_PEND_DEPTH - 1)) ? '0 : out_wr + 1'b1;
      end
      if (tx_valid) begin
        out_rd <= (out_rd == PTR_W'(CPT_PEND_DEPTH - 1)) ? '0 : out_rd + 1'b1;
      end
      out_held <= out_held + HELD_W'(pd_valid) - HELD_W'(tx_valid);
    end
  end

  // error, texel mask and data of the pass, sampled as it issues
  logic tx_err_expected;
  logic [TEXELS-1:0] tx_tvalid_expected;
  logic [TEXELS*CPT_ELEM_W-1:0] tx_texels_expected;
  wire head_err = head_data[PD_ERR_BIT] || pass_pending(head_data, line_err);

  always_ff @(posedge clk) begin
    if (issue) begin
      tx_err_expected <= head_err;
      tx_tvalid_expected <= texel_mask(head_data);
      tx_texels_expected <= expected_texels(head_data);
    end
  end

  wire head_qfirst = head_data[PD_QFIRST_BIT];

  // beat of the previous cycle, written into the macros in this cycle
  logic fw_prev_valid;
  logic [CPT_TBANK_W-1:0] fw_prev_tbank;
  logic [CPT_SETWAY_W-1:0] fw_prev_setway;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_prev_valid <= 1'b0;
    end else begin
      fw_prev_valid <= fw_valid;
    end
  end

  always_ff @(posedge clk) begin
    fw_prev_tbank  <= fw_tbank;
    fw_prev_setway <= fw_setway;
  end

  // a line of the pass is named by a write
  function automatic logic pass_written(input logic [PD_W-1:0] pass, input logic write,
                                        input logic [CPT_TBANK_W-1:0] write_tbank,
                                        input logic [CPT_SETWAY_W-1:0] write_setway);
    logic any = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (write && line_entry(pass, line) [PL_VALID_BIT] &&
          (int'(write_tbank) == line % CPT_TBANKS) && (write_setway == line_setway(pass, line))) begin
        any = 1'b1;
      end
    end
    return any;
  endfunction

  // line wait of the head pass: a valid line waits while its pend bit is set or a beat
  // of it is in the fill write stage
  function automatic logic [LINES-1:0] expected_wait(
      input logic [PD_W-1:0] pass, input logic [CPT_LINES-1:0] pend, input logic write,
      input logic [CPT_TBANK_W-1:0] write_tbank, input logic [CPT_SETWAY_W-1:0] write_setway);
    logic [LINES-1:0] waits;
    for (int line = 0; line < LINES; line++) begin
      waits[line] = line_entry(pass, line) [PL_VALID_BIT] && (pend[state_index(pass, line)] ||
          (write && (int'(write_tbank) == line % CPT_TBANKS) &&
           (write_setway == line_setway(pass, line))));
    end
    return waits;
  endfunction

  // a bank read at the edge that writes the same row of that bank from its fill write stage
  function automatic logic read_meets_write(input logic [LINES*PARITIES-1:0] reads,
                                            input logic [PD_W-1:0] pass,
                                            input logic [BANKS*COLUMNS-1:0] cols,
                                            input logic [BANKS*CPT_SETWAY_W-1:0] rows);
    logic meets = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      for (int parity = 0; parity < PARITIES; parity++) begin
        int bank = (line % CPT_TBANKS) * PARITIES + parity;
        if (reads[line*PARITIES+parity] && (cols[bank*COLUMNS+:COLUMNS] != '0) &&
            (rows[bank*CPT_SETWAY_W+:CPT_SETWAY_W] == line_setway(pass, line))) begin
          meets = 1'b1;
        end
      end
    end
    return meets;
  endfunction

  // every bank whose stage writes holds the beat of the previous cycle
  function automatic logic stage_holds_beat(input logic [BANKS*COLUMNS-1:0] cols,
                                            input logic [BANKS*CPT_SETWAY_W-1:0] rows,
                                            input logic write,
                                            input logic [CPT_TBANK_W-1:0] write_tbank,
                                            input logic [CPT_SETWAY_W-1:0] write_setway);
    logic ok = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (cols[bank*COLUMNS+:COLUMNS] != '0) begin
        if (!write || (int'(write_tbank) != bank / PARITIES)) ok = 1'b0;
        if (rows[bank*CPT_SETWAY_W+:CPT_SETWAY_W] != write_setway) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // quads started on tx whose return credit is not back, counted at the ports
  logic [CREDIT_W-1:0] model_quads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_quads <= '0;
    end else begin
      model_quads <= model_quads + CREDIT_W'(issue && head_qfirst) - CREDIT_W'(ret_credit);
    end
  end

  wire [LINES-1:0] head_wait = expected_wait(
      head_data, line_pend, fw_prev_valid, fw_prev_tbank, fw_prev_setway
  );

  // bank reads and fill writes
  function automatic logic read_hazard(
      input logic [LINES*PARITIES-1:0] reads, input logic [PD_W-1:0] pass,
      input logic [CPT_LINES-1:0] pend, input logic write,
      input logic [CPT_TBANK_W-1:0] write_tbank, input logic [CPT_SETWAY_W-1:0] write_setway);
    logic hazard = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (reads[line*PARITIES] || reads[line*PARITIES+1]) begin
        if (!line_entry(pass, line) [PL_VALID_BIT] || pend[state_index(pass, line)]) hazard = 1'b1;
        if (write && (int'(write_tbank) == line % CPT_TBANKS) && (write_setway == line_setway(
                pass, line
            ))) begin
          hazard = 1'b1;
        end
      end
    end
    return hazard;
  endfunction

  // reset state
  a_reset_quiet :
  assert property (disable iff (1'b0) !out_of_reset |-> !tx_valid && !pd_credit && rel_valid == '0);

  // pending queue
  a_push_not_full :
  assert property (pd_valid |-> 32'(pend_count) < CPT_PEND_DEPTH && !pend_full);
  a_count_matches :
  assert property (32'(pend_count) == 32'(model_held));
  a_head_valid :
  assert property (head_valid == (model_held != '0));
  a_head_in_order :
  assert property (head_valid |-> head_data == model_pass[model_rd]);
  a_pass_consistent :
  assert property (pd_valid |-> pass_consistent(pd_data));
  a_levels_in_groups :
  assert property (pd_valid |-> levels_in_groups(pd_data))
  else $error("cpt_data: texels of one lane and level in two groups, or both levels in one group");

  // issue rule
  a_issue_has_head :
  assert property (issue |-> head_valid);
  a_issue_lines_present :
  assert property (issue |-> !pass_pending(head_data, line_pend));
  a_issue_credit_held :
  assert property (issue && head_qfirst |-> ret_credits != '0);
  a_issue_after_write :
  assert property (issue |-> !pass_written(head_data, fw_valid, fw_tbank, fw_setway) &&
                   !pass_written(head_data, fw_prev_valid, fw_prev_tbank, fw_prev_setway))
  else $error("cpt_data: pass issued while a line it reads was written in this or the last cycle");
  a_issue_when_ready :
  assert property (head_valid && !pass_pending(head_data, line_pend) &&
                   !pass_written(head_data, fw_prev_valid, fw_prev_tbank, fw_prev_setway) &&
                   (!head_qfirst || ret_credits != '0) |-> issue);
  a_line_wait_exact :
  assert property (line_wait == head_wait)
  else $error("cpt_data: line wait of the head pass differs from its pend bits and fill write stage");
  a_issue_exact :
  assert property (issue == (head_valid && head_wait == '0 &&
                             (!head_qfirst || 32'(model_quads) < CPT_RETQ_DEPTH)));
  a_credits_match :
  assert property (32'(ret_credits) + 32'(model_quads) == CPT_RETQ_DEPTH);
  a_pd_credit_per_pass :
  assert property (issue |=> pd_credit);
  a_pd_credit_only_pass :
  assert property (pd_credit |-> $past(issue));

  // bank reads only of present lines, never of a row being filled
  a_read_only_on_issue :
  assert property (read_en != '0 |-> issue);
  a_read_present_row :
  assert property (!read_hazard(
      read_en, head_data, line_pend, fw_prev_valid, fw_prev_tbank, fw_prev_setway
  ))
  else $error("cpt_data: bank read of a pending line or of a row written in the same cycle");
  a_stage_holds_beat :
  assert property (stage_holds_beat(
      stage_cols, stage_setway, fw_prev_valid, fw_prev_tbank, fw_prev_setway
  ));
  a_read_not_written :
  assert property (!read_meets_write(read_en, head_data, stage_cols, stage_setway))
  else $error("cpt_data: bank read of the row that its fill write stage writes at the same edge");
  a_fill_pending_line :
  assert property (fw_valid |-> line_pend[int'(fw_tbank)*ROWS+int'(fw_setway)])
  else $error("cpt_data: fill write to a line that is not pending");
  a_fill_class_known :
  assert property (fw_valid |-> fw_eclass inside {CPT_ELEM_4B, CPT_ELEM_8B, CPT_ELEM_16B});

  // return credits
  a_credits_bounded :
  assert property (32'(ret_credits) <= CPT_RETQ_DEPTH);
  a_credit_return_room :
  assert property (ret_credit |-> 32'(ret_credits) < CPT_RETQ_DEPTH || (issue && head_qfirst));

  // reference release
  a_release_after_read :
  assert property (rel_valid != '0 |-> $past(issue));
  a_release_all :
  assert property (issue |=> rel_valid == $past(head_data[PD_REL_LSB+:LINES]));
  a_release_names_line :
  assert property (rel_valid != '0 |-> release_matches(rel_valid, rel_setway, $past(head_data)));

  // output, one per pass
  a_tx_per_pass :
  assert property (tx_valid == $past(issue));
  a_tx_expected :
  assert property (tx_valid |-> out_held != '0);
  a_tx_in_order :
  assert property (tx_valid |-> tx_out == model_out[out_rd]);
  a_tx_error :
  assert property (tx_valid |-> tx_data[TX_ERR_BIT] == tx_err_expected);
  a_tx_tvalid :
  assert property (tx_valid |-> tx_data[TX_TVALID_LSB+:TEXELS] == tx_tvalid_expected);
  a_tx_texels :
  assert property (tx_valid && !tx_err_expected |->
                   tx_data[TX_DATA_LSB+:TEXELS*CPT_ELEM_W] == tx_texels_expected)
  else $error("cpt_data: texel data differs from the bytes written by its fill");

endmodule

bind cpt_data cpt_data_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pd_valid(pd_valid),
    .pd_data(pd_data),
    .pd_credit(pd_credit),
    .line_pend(line_pend),
    .line_err(line_err),
    .rel_valid(rel_valid),
    .rel_setway(rel_setway),
    .fw_valid(fw_valid),
    .fw_tbank(fw_tbank),
    .fw_setway(fw_setway),
    .fw_beat(fw_beat),
    .fw_eclass(fw_eclass),
    .fw_data(fw_data),
    .tx_valid(tx_valid),
    .tx_data(tx_data),
    .ret_credit(ret_credit),
    .head_valid(data_head_valid_s0),
    .head_data(data_head_s0),
    .issue(data_issue_s0),
    .read_en(data_read_en_s0),
    .pend_count(data_pend_count),
    .pend_full(data_pend_full),
    .ret_credits(data_ret_credits_q),
    .line_wait(data_line_wait_s0),
    .stage_cols({
        g_bank_tbank[7].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[7].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[6].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[6].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[5].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[5].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[4].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[4].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[3].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[3].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[2].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[2].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[1].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[1].g_bank[0].u_bank.fill_cols_q,
        g_bank_tbank[0].g_bank[1].u_bank.fill_cols_q,
        g_bank_tbank[0].g_bank[0].u_bank.fill_cols_q
    }),
    .stage_setway({
        g_bank_tbank[7].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[7].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[6].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[6].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[5].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[5].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[4].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[4].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[3].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[3].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[2].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[2].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[1].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[1].g_bank[0].u_bank.fill_setway_q,
        g_bank_tbank[0].g_bank[1].u_bank.fill_setway_q,
        g_bank_tbank[0].g_bank[0].u_bank.fill_setway_q
    })
);
