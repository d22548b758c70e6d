module cpt_data_line_formal (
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
    ret_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam LINES = CPT_PASS_LINES;
  localparam TEXELS = CPT_LANES * CPT_TEXELS;
  localparam ROWS = CPT_SETS * CPT_WAYS;
  localparam PARITIES = 2;
  localparam COLUMNS = CPT_DROW_BITS / 64;
  localparam CREDIT_W = $clog2(CPT_RETQ_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDITS = CPT_RETQ_DEPTH;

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

  wire pd_credit;
  wire [CPT_PASS_LINES-1:0] rel_valid;
  wire [CPT_PASS_LINES*CPT_SETWAY_W-1:0] rel_setway;
  wire tx_valid;
  wire [TX_W-1:0] tx_data;

  cpt_data u_dut (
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
      .ret_credit(ret_credit)
  );

  // start in reset
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // the head of the pending queue is a cut point, so the head pass is any pass in any cycle
  wire head_valid = u_dut.data_head_valid_s0;
  wire [PD_W-1:0] head = u_dut.data_head_s0;
  wire head_qfirst = head[PD_QFIRST_BIT];

  function [CPT_SETWAY_W-1:0] line_setway;
    input [PD_W-1:0] pass;
    input integer line;
    reg [PL_W-1:0] entry;
    begin
      entry = pass[PD_LINE_LSB+line*PL_W+:PL_W];
      line_setway = {entry[PL_SET_LSB+:CPT_SET_W], entry[PL_WAY_LSB+:CPT_WAY_W]};
    end
  endfunction

  // every texel that a pass reads names a valid line of its lane, as cpt_tag pushes it
  // (a_pass_consistent) and as the queue keeps it
  reg head_consistent;

  always @(*) begin : consistency
    integer texel;
    integer line;
    head_consistent = 1'b1;
    for (texel = 0; texel < TEXELS; texel = texel + 1) begin
      line = (texel / CPT_TEXELS) * CPT_TBANKS + head[PD_TEX_LSB+texel*TE_W+TE_TB_LSB+:TE_TB_W];
      if (head[PD_TEX_LSB+texel*TE_W+TE_EN_BIT] && !head[PD_LINE_LSB+line*PL_W+PL_VALID_BIT]) begin
        head_consistent = 1'b0;
      end
    end
  end

  // quads started on tx whose return credit is not back
  reg [CREDIT_W-1:0] quads_q;

  // beat taken on fw in the cycle before, which the fill write stage holds in this cycle
  reg stage_valid_q;
  reg [CPT_TBANK_W-1:0] stage_tbank_q;
  reg [CPT_SETWAY_W-1:0] stage_setway_q;

  // cpt_tag writes only lines whose fill is pending, and cpt_ret returns a credit only for a
  // quad started on tx
  always @(*) begin
    if (rst_n) begin
      if (fw_valid) begin
        assume (line_pend[fw_tbank*ROWS+fw_setway]);
      end
      if (ret_credit) begin
        assume (quads_q != {CREDIT_W{1'b0}});
      end
      if (head_valid) begin
        assume (head_consistent);
      end
    end
  end

  // expected line wait of the head pass, and the issue rule on top of it
  reg [LINES-1:0] line_wait;
  reg [LINES-1:0] line_beat_now;
  reg [LINES-1:0] line_valid;
  reg [LINES-1:0] line_pending;

  always @(*) begin : wait_rule
    integer line;
    reg [CPT_TBANK_W-1:0] tbank;
    reg [CPT_SETWAY_W-1:0] setway;
    for (line = 0; line < LINES; line = line + 1) begin
      tbank = line % CPT_TBANKS;
      setway = line_setway(head, line);
      line_valid[line] = head[PD_LINE_LSB+line*PL_W+PL_VALID_BIT];
      line_pending[line] = line_pend[tbank*ROWS+setway];
      line_wait[line] = line_valid[line] && (line_pending[line] ||
          (stage_valid_q && (stage_tbank_q == tbank) && (stage_setway_q == setway)));
      line_beat_now[line] = line_valid[line] && fw_valid && (fw_tbank == tbank) &&
          (fw_setway == setway);
    end
  end

  wire credit_held = (quads_q < CREDITS);
  wire ready = head_valid && (line_wait == {LINES{1'b0}}) && (!head_qfirst || credit_held);
  wire take = ready && head_qfirst;
  reg  ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quads_q <= {CREDIT_W{1'b0}};
      stage_valid_q <= 1'b0;
      stage_tbank_q <= {CPT_TBANK_W{1'b0}};
      stage_setway_q <= {CPT_SETWAY_W{1'b0}};
      ready_q <= 1'b0;
    end else begin
      quads_q <= quads_q + take - ret_credit;
      stage_valid_q <= fw_valid;
      if (fw_valid) begin
        stage_tbank_q  <= fw_tbank;
        stage_setway_q <= fw_setway;
      end
      ready_q <= ready;
    end
  end

  always @(*) begin : properties
    integer line;
    integer parity;
    if (rst_n) begin
      // a line of the head pass waits exactly while its pend bit is set or a beat of it is in
      // the fill write stage
      assert (u_dut.data_line_wait_s0 == line_wait);

      // the head pass issues in every cycle in which it is ready, and only then, and it is on
      // tx in the next cycle with one pending queue credit back
      assert (u_dut.data_issue_s0 == ready);
      assert (tx_valid == ready_q);
      assert (pd_credit == ready_q);
      assert (quads_q <= CREDITS);
      assert (u_dut.data_ret_credits_q == CREDITS - quads_q);

      // a pass never issues while a beat of one of its lines is on fw or in the stage, and a
      // bank read is only of a valid line whose fill is complete
      if (u_dut.data_issue_s0) begin
        assert (line_beat_now == {LINES{1'b0}});
      end
      for (line = 0; line < LINES; line = line + 1) begin
        for (parity = 0; parity < PARITIES; parity = parity + 1) begin
          if (u_dut.data_read_en_s0[line*PARITIES+parity]) begin
            assert (line_valid[line] && !line_pending[line] && !line_wait[line]);
          end
        end
      end

      cover (head_valid && (line_pending == {LINES{1'b0}}) && (line_wait != {LINES{1'b0}}));
      cover (take && (quads_q == CREDITS - 1'b1));
      cover (head_valid && head_qfirst && !ready && (line_wait == {LINES{1'b0}}));
    end
  end

  // at the macro ports: a column written at an edge is written with the row of the beat held
  // by the stage, and no read of that edge names the same row
  genvar tbank;
  genvar parity;
  genvar lane;
  genvar column;
  generate
    for (tbank = 0; tbank < CPT_TBANKS; tbank = tbank + 1) begin : g_tbank
      for (parity = 0; parity < PARITIES; parity = parity + 1) begin : g_parity
        for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
          for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
            wire rd_en = u_dut.g_bank_tbank[tbank].g_bank[parity].u_bank.g_copy[lane]
                .g_column[column].u_column.rd_en;
            wire [CPT_SETWAY_W-1:0] rd_addr = u_dut.g_bank_tbank[tbank].g_bank[parity].u_bank
                .g_copy[lane].g_column[column].u_column.rd_addr;
            wire wr_en = u_dut.g_bank_tbank[tbank].g_bank[parity].u_bank.g_copy[lane]
                .g_column[column].u_column.wr_en;
            wire [CPT_SETWAY_W-1:0] wr_addr = u_dut.g_bank_tbank[tbank].g_bank[parity].u_bank
                .g_copy[lane].g_column[column].u_column.wr_addr;

            always @(*) begin
              if (rst_n) begin
                if (wr_en) begin
                  assert (stage_valid_q && (stage_tbank_q == tbank) && (wr_addr == stage_setway_q));
                end
                assert (!(rd_en && wr_en && (rd_addr == wr_addr)));
                if ((tbank == 0) && (parity == 0) && (lane == 0) && (column == 0)) begin
                  cover (rd_en && wr_en);
                end
              end
            end
          end
        end
      end
    end
  endgenerate

endmodule
