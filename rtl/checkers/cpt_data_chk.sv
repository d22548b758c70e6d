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
    tx_valid,
    tx_data,
    ret_credit,
    head_valid,
    head_data,
    issue,
    pend_count,
    pend_full,
    ret_credits
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int LINES = CPT_LANES * CPT_TBANKS;
  localparam int TEXELS = CPT_LANES * CPT_TEXELS;
  localparam int COUNT_W = $clog2(CPT_PEND_DEPTH + 3);
  localparam int CREDIT_W = $clog2(CPT_RETQ_DEPTH + 1);
  localparam int PTR_W = $clog2(CPT_PEND_DEPTH);
  localparam int HELD_W = $clog2(CPT_PEND_DEPTH + 1);
  localparam int PCOUT_W = CPT_SLOT_W + 1 + SB_W;

  input logic clk;
  input logic rst_n;
  input logic pd_valid;
  input logic [PD_W-1:0] pd_data;
  input logic pd_credit;
  input logic [511:0] line_pend;
  input logic [511:0] line_err;
  input logic [31:0] rel_valid;
  input logic [191:0] rel_setway;
  input logic tx_valid;
  input logic [TX_W-1:0] tx_data;
  input logic ret_credit;
  input logic head_valid;
  input logic [PD_W-1:0] head_data;
  input logic issue;
  input logic [COUNT_W-1:0] pend_count;
  input logic pend_full;
  input logic [CREDIT_W-1:0] ret_credits;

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

  // line entry fields
  function automatic logic [PL_W-1:0] line_entry(input logic [PD_W-1:0] pass, input int line);
    return pass[PD_LINE_LSB+line*PL_W+:PL_W];
  endfunction

  function automatic logic [5:0] line_setway(input logic [PD_W-1:0] pass, input int line);
    int lsb = PD_LINE_LSB + line * PL_W;
    return {pass[lsb+PL_SET_LSB+:CPT_SET_W], pass[lsb+PL_WAY_LSB+:CPT_WAY_W]};
  endfunction

  function automatic int state_index(input logic [PD_W-1:0] pass, input int line);
    return (line % CPT_TBANKS) * CPT_SETS * CPT_WAYS + int'(line_setway(pass, line));
  endfunction

  // any valid line of the pass shows the state bit
  function automatic logic pass_pending(input logic [PD_W-1:0] pass, input logic [511:0] state);
    logic any = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (line_entry(pass, line) [PL_VALID_BIT] && state[state_index(pass, line)]) begin
        any = 1'b1;
      end
    end
    return any;
  endfunction

  // every released line is a valid line of the pass, with its set and way
  function automatic logic release_matches(input logic [31:0] valid, input logic [191:0] setway,
                                           input logic [PD_W-1:0] pass);
    logic ok = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      if (valid[line]) begin
        if (!line_entry(pass, line) [PL_VALID_BIT]) ok = 1'b0;
        if (setway[line*6+:6] != line_setway(pass, line)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // bank reads name valid lines, texels name enabled bank reads
  function automatic logic pass_consistent(input logic [PD_W-1:0] pass);
    logic ok = 1'b1;
    logic [4:0] fmt = pass[PD_SB_LSB+SB_FMT_LSB+:5];
    logic wide = (fmt == CPT_FMT_BC3) || (fmt == CPT_FMT_BC5);
    for (int line = 0; line < LINES; line++) begin
      if (pass[PD_REL_LSB+line] && !line_entry(pass, line) [PL_VALID_BIT]) ok = 1'b0;
    end
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      for (int bank = 0; bank < CPT_DBANKS; bank++) begin
        logic [BE_W-1:0] entry = pass[PD_BANK_LSB+(lane*CPT_DBANKS+bank)*BE_W+:BE_W];
        int group = bank / CPT_DBANKS_PER_GROUP;
        int tbank = group * CPT_TBANKS_PER_GROUP + int'(entry[BE_TB_LSB+:2]);
        if (entry[BE_EN_BIT] && !line_entry(pass, lane * CPT_TBANKS + tbank) [PL_VALID_BIT]) begin
          ok = 1'b0;
        end
      end
      for (int texel = 0; texel < CPT_TEXELS; texel++) begin
        logic [TM_W-1:0] entry = pass[PD_TMAP_LSB+(lane*CPT_TEXELS+texel)*TM_W+:TM_W];
        int bank = int'(entry[TM_BANK_LSB+:4]);
        int next = (bank + 1) % CPT_DBANKS;
        if (entry[TM_EN_BIT]) begin
          if (!pass[PD_BANK_LSB+(lane*CPT_DBANKS+bank)*BE_W+BE_EN_BIT]) ok = 1'b0;
          if (wide && !pass[PD_BANK_LSB+(lane*CPT_DBANKS+next)*BE_W+BE_EN_BIT]) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic [TEXELS-1:0] texel_mask(input logic [PD_W-1:0] pass);
    logic [TEXELS-1:0] mask;
    for (int texel = 0; texel < TEXELS; texel++) begin
      mask[texel] = pass[PD_TMAP_LSB+texel*TM_W+TM_EN_BIT];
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

  // reference queue of probe cycle outputs, taken from last passes at the input
  logic [PCOUT_W-1:0] model_out[CPT_PEND_DEPTH];
  logic [PTR_W-1:0] out_wr;
  logic [PTR_W-1:0] out_rd;
  logic [HELD_W-1:0] out_held;
  wire pd_last = pd_valid && pd_data[PD_PLAST_BIT];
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
      if (pd_last) begin
        model_out[out_wr] <= pd_out;
        out_wr <= (out_wr == PTR_W'(CPT_PEND_DEPTH - 1)) ? '0 : out_wr + 1'b1;
      end
      if (tx_valid) begin
        out_rd <= (out_rd == PTR_W'(CPT_PEND_DEPTH - 1)) ? '0 : out_rd + 1'b1;
      end
      out_held <= out_held + HELD_W'(pd_last) - HELD_W'(tx_valid);
    end
  end

  // error and texel mask of the probe cycle, sampled as each pass issues
  logic cycle_err;
  logic [TEXELS-1:0] cycle_tvalid;
  logic tx_err_expected;
  logic [TEXELS-1:0] tx_tvalid_expected;
  wire head_err = head_data[PD_ERR_BIT] || pass_pending(head_data, line_err);
  wire [TEXELS-1:0] head_tvalid = texel_mask(head_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_err <= 1'b0;
      cycle_tvalid <= '0;
      tx_err_expected <= 1'b0;
      tx_tvalid_expected <= '0;
    end else if (issue) begin
      if (head_data[PD_PLAST_BIT]) begin
        cycle_err <= 1'b0;
        cycle_tvalid <= '0;
        tx_err_expected <= cycle_err || head_err;
        tx_tvalid_expected <= cycle_tvalid | head_tvalid;
      end else begin
        cycle_err <= cycle_err || head_err;
        cycle_tvalid <= cycle_tvalid | head_tvalid;
      end
    end
  end

  wire head_qfirst = head_data[PD_QFIRST_BIT];
  wire head_plast = head_data[PD_PLAST_BIT];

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

  // issue rule
  a_issue_has_head :
  assert property (issue |-> head_valid);
  a_issue_lines_present :
  assert property (issue |-> !pass_pending(head_data, line_pend));
  a_issue_credit_held :
  assert property (issue && head_qfirst |-> ret_credits != '0);
  a_issue_when_ready :
  assert property (head_valid && !pass_pending(
      head_data, line_pend
  ) && (!head_qfirst || ret_credits != '0) |-> issue);
  a_pd_credit_per_pass :
  assert property (issue |=> pd_credit);
  a_pd_credit_only_pass :
  assert property (pd_credit |-> $past(issue));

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

  // output
  a_tx_on_last_pass :
  assert property (tx_valid |-> $past(issue && head_plast));
  a_last_pass_tx :
  assert property (issue && head_plast |=> tx_valid);
  a_tx_expected :
  assert property (tx_valid |-> out_held != '0);
  a_tx_in_order :
  assert property (tx_valid |-> tx_out == model_out[out_rd]);
  a_tx_error :
  assert property (tx_valid |-> tx_data[TX_ERR_BIT] == tx_err_expected);
  a_tx_tvalid :
  assert property (tx_valid |-> tx_data[TX_TVALID_LSB+:TEXELS] == tx_tvalid_expected);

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
    .tx_valid(tx_valid),
    .tx_data(tx_data),
    .ret_credit(ret_credit),
    .head_valid(data_head_valid_s0),
    .head_data(data_head_s0),
    .issue(data_issue_s0),
    .pend_count(data_pend_count),
    .pend_full(data_pend_full),
    .ret_credits(data_ret_credits_q)
);
