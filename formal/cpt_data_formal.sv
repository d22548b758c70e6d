module cpt_data_formal (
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
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  // pending queue entries at the small size, and the return queue credits at full size
  localparam DEPTH = 4;
  localparam CREDITS = CPT_RETQ_DEPTH;
  localparam HELD_W = 4;
  localparam OWED_W = 6;
  localparam LINES = CPT_PASS_LINES;
  localparam ENTRY_W = CPT_SLOT_W + 2;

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
  input pick;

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

  defparam u_dut.u_pend.DEPTH = DEPTH;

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

  // cpt_tag holds one pending queue credit per entry and pushes whole quads, first pass to
  // last, so a pass is a quad's first exactly when the pass before it was a last
  reg [HELD_W-1:0] tag_credits_q;
  reg pushed_last_q;
  wire pd_qfirst = pd_data[PD_QFIRST_BIT];
  wire pd_qlast = pd_data[PD_QLAST_BIT];

  // cpt_ret returns a credit only for a quad whose last pass has left
  reg [OWED_W-1:0] finished_q;
  reg tx_after_last_q;
  wire tx_qlast = tx_data[TX_QLAST_BIT];
  wire tx_first = tx_valid && tx_after_last_q;

  always @(*) begin
    if (rst_n) begin
      if (pd_valid) begin
        assume (tag_credits_q != {HELD_W{1'b0}});
        assume (pd_qfirst == pushed_last_q);
      end
      if (ret_credit) begin
        assume (finished_q != {OWED_W{1'b0}});
      end
    end
  end

  // passes pushed and not yet out on tx, and quads started on tx without a credit back
  reg [HELD_W-1:0] held_q;
  reg [OWED_W-1:0] quads_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_credits_q <= DEPTH;
      pushed_last_q <= 1'b1;
      finished_q <= {OWED_W{1'b0}};
      tx_after_last_q <= 1'b1;
      held_q <= {HELD_W{1'b0}};
      quads_q <= {OWED_W{1'b0}};
    end else begin
      tag_credits_q <= tag_credits_q - pd_valid + pd_credit;
      if (pd_valid) begin
        pushed_last_q <= pd_qlast;
      end
      if (tx_valid) begin
        tx_after_last_q <= tx_qlast;
      end
      finished_q <= finished_q + (tx_valid && tx_qlast) - ret_credit;
      held_q <= held_q + pd_valid - tx_valid;
      quads_q <= quads_q + tx_first - ret_credit;
    end
  end

  // one tracked pass, picked at any push, with the count of passes ahead of it
  reg track_in_q;
  reg track_done_q;
  reg [ENTRY_W-1:0] track_entry_q;
  reg track_err_q;
  reg [HELD_W-1:0] track_ahead_q;

  wire track_take = pd_valid && pick && !track_in_q && !track_done_q;
  wire track_out = tx_valid && track_in_q && (track_ahead_q == {HELD_W{1'b0}});
  wire [ENTRY_W-1:0] pd_entry = {pd_qfirst, pd_qlast, pd_data[PD_SLOT_LSB+:CPT_SLOT_W]};
  wire [CPT_SLOT_W:0] tx_entry = {tx_qlast, tx_data[TX_SLOT_LSB+:CPT_SLOT_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_ahead_q <= {HELD_W{1'b0}};
    end else begin
      if (track_take) begin
        track_in_q <= 1'b1;
        track_ahead_q <= held_q - tx_valid;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (tx_valid && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (track_take) begin
      track_entry_q <= pd_entry;
      track_err_q <= pd_data[PD_ERR_BIT];
    end
  end

`ifdef DATA_LINK
  // without the cut point, the tracked pass is ready when no valid line of it has its pend bit
  // set or a beat in the fill write stage, which holds the beat taken on fw in the cycle before
  localparam ROWS = CPT_SETS * CPT_WAYS;
  reg [LINES*PL_W-1:0] track_lines_q;
  reg stage_valid_q;
  reg [CPT_TBANK_W-1:0] stage_tbank_q;
  reg [CPT_SETWAY_W-1:0] stage_setway_q;
  reg track_lines_wait;

  always @(posedge clk) begin
    if (track_take) begin
      track_lines_q <= pd_data[PD_LINE_LSB+:LINES*PL_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= fw_valid;
    end
  end

  always @(posedge clk) begin
    if (fw_valid) begin
      stage_tbank_q  <= fw_tbank;
      stage_setway_q <= fw_setway;
    end
  end

  always @(*) begin : line_rule
    integer line;
    reg [PL_W-1:0] entry;
    reg [CPT_TBANK_W-1:0] tbank;
    reg [CPT_SETWAY_W-1:0] setway;
    track_lines_wait = 1'b0;
    for (line = 0; line < LINES; line = line + 1) begin
      entry = track_lines_q[line*PL_W+:PL_W];
      tbank = line % CPT_TBANKS;
      setway = {entry[PL_SET_LSB+:CPT_SET_W], entry[PL_WAY_LSB+:CPT_WAY_W]};
      if (entry[PL_VALID_BIT] && (line_pend[tbank*ROWS+setway] ||
          (stage_valid_q && (stage_tbank_q == tbank) && (stage_setway_q == setway)))) begin
        track_lines_wait = 1'b1;
      end
    end
  end

  wire lines_ready = !track_lines_wait;
`else
  // the line wait vector that cpt_data forms from the head is a cut point of the proof
  wire lines_ready = (u_dut.data_line_wait_s0 == {LINES{1'b0}});
`endif

  // the tracked pass is at the head once every pass ahead of it is out, until it issues. it
  // is ready when none of its lines waits and a return credit is held for a quad's first pass
  wire track_waiting = track_in_q && (tx_valid ? (track_ahead_q == 4'd1) :
      (track_ahead_q == {HELD_W{1'b0}}));
  wire track_ready = lines_ready &&
      (!track_entry_q[ENTRY_W-1] || ({1'b0, quads_q} + tx_first < CREDITS));
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= track_waiting && track_ready;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // passes leave in push order, each once, with their slot and last flag, and keep the
      // error flag that they were pushed with
      assert (!tx_valid || (held_q != {HELD_W{1'b0}}));
      if (track_out) begin
        assert (tx_entry == track_entry_q[CPT_SLOT_W:0]);
        assert (!track_err_q || tx_data[TX_ERR_BIT]);
      end

      // a quad starts only with a return credit, and never holds more than the 16 credits
      assert (quads_q <= CREDITS);

`ifdef DATA_PROGRESS
      // progress: the head pass issues in the first cycle in which it is ready, and reaches
      // tx in the next
      if (ready_q) begin
        assert (track_out);
      end
      if (track_out) begin
        assert (ready_q);
      end
`endif

      // one pending queue credit back per pass, a cycle after the pass leaves the queue
      assert (pd_credit == u_dut.data_valid_s1_q);

      cover (track_out && track_entry_q[ENTRY_W-1] && (quads_q >= 6'd2));
      cover (track_out && (held_q == DEPTH));
    end
  end

endmodule
