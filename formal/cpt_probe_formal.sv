module cpt_probe_formal (
    clk,
    rst_n,
    qa_valid,
    qa_data,
    pq_credit_free,
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam QUADS = CPT_QQ_DEPTH;
  localparam PASS_CREDITS = CPT_PQ_DEPTH;
  localparam QUAD_W = 6;
  localparam PASS_W = 5;
  localparam COUNT_W = QA_NPROBE_W;
  // cycles from a probe cycle on pc to its pass queue credit, when cpt_tag takes every pass
  localparam RETURN = 5;

  input clk;
  input rst_n;
  input qa_valid;
  input [QA_W-1:0] qa_data;
  input pq_credit_free;
  input pick;

  wire qq_credit;
  wire pc_valid;
  wire [PC_W-1:0] pc_data;
  wire pq_credit;

  cpt_probe u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .qa_valid(qa_valid),
      .qa_data(qa_data),
      .qq_credit(qq_credit),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pq_credit(pq_credit)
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

  // cpt_desc sends a quad only with a quad queue credit, and cpt_addr returns a pass queue
  // credit only for a probe cycle that it has taken, or in the progress task exactly five
  // cycles after each probe cycle
  reg [QUAD_W-1:0] quad_credits_q;
  reg [PASS_W-1:0] passes_out_q;
  reg [RETURN:1] return_q;

`ifdef PROBE_PROGRESS
  assign pq_credit = return_q[RETURN];
`else
  assign pq_credit = pq_credit_free;
`endif

  always @(*) begin
    if (rst_n) begin
      if (qa_valid) begin
        assume (quad_credits_q != {QUAD_W{1'b0}});
      end
      if (pq_credit) begin
        assume (passes_out_q != {PASS_W{1'b0}});
      end
    end
  end

  // quads taken and not yet finished on pc
  reg [QUAD_W-1:0] quads_q;
  wire quad_done = pc_valid && pc_data[PC_LAST_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_credits_q <= QUADS;
      passes_out_q <= {PASS_W{1'b0}};
      return_q <= {RETURN{1'b0}};
      quads_q <= {QUAD_W{1'b0}};
    end else begin
      quad_credits_q <= quad_credits_q - qa_valid + qq_credit;
      passes_out_q <= passes_out_q + pc_valid - pq_credit;
      return_q <= {return_q[RETURN-1:1], pc_valid};
      quads_q <= quads_q + qa_valid - quad_done;
    end
  end

  // probe cycles of a quad: the largest lane count, one for an error quad
  reg [COUNT_W-1:0] qa_nmax;
  always @(*) begin : largest
    integer lane;
    qa_nmax = 1;
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin
      if (!qa_data[QA_ERR_BIT] && (qa_data[QA_NPROBE_LSB+lane*COUNT_W+:COUNT_W] > qa_nmax)) begin
        qa_nmax = qa_data[QA_NPROBE_LSB+lane*COUNT_W+:COUNT_W];
      end
    end
  end

  // one tracked quad, picked at any arrival, with the quads ahead of it and its probe cycles
  reg track_in_q;
  reg track_done_q;
  reg [CPT_SLOT_W-1:0] track_slot_q;
  reg track_err_q;
  reg [COUNT_W-1:0] track_nmax_q;
  reg [QUAD_W-1:0] track_ahead_q;
  reg [COUNT_W-1:0] track_count_q;
  reg [1:0] track_age_q;

  wire track_take = qa_valid && pick && !track_in_q && !track_done_q;
  wire track_cycle = pc_valid && track_in_q && (track_ahead_q == {QUAD_W{1'b0}});
  wire track_out = track_cycle && pc_data[PC_LAST_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_ahead_q <= {QUAD_W{1'b0}};
      track_count_q <= {COUNT_W{1'b0}};
      track_age_q <= 2'd0;
    end else begin
      if (track_take) begin
        track_in_q <= 1'b1;
        track_ahead_q <= quads_q - quad_done;
        track_count_q <= {COUNT_W{1'b0}};
        track_age_q <= 2'd1;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (track_in_q) begin
        if (quad_done) begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
        if (track_cycle) begin
          track_count_q <= track_count_q + 1'b1;
        end
        if (track_age_q != 2'd2) begin
          track_age_q <= track_age_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (track_take) begin
      track_slot_q <= qa_data[QA_SLOT_LSB+:CPT_SLOT_W];
      track_err_q <= qa_data[QA_ERR_BIT];
      track_nmax_q <= qa_nmax;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // quads leave in arrival order, each as a run of exactly Nmax probe cycles with its
      // slot and error flag, the first and last marked
      assert (!pc_valid || (quads_q != {QUAD_W{1'b0}}));
      if (track_cycle) begin
        assert (pc_data[PC_SLOT_LSB+:CPT_SLOT_W] == track_slot_q);
        assert (pc_data[PC_ERR_BIT] == track_err_q);
        assert (pc_data[PC_FIRST_BIT] == (track_count_q == {COUNT_W{1'b0}}));
        assert (pc_data[PC_LAST_BIT] == (track_count_q + 1'b1 == track_nmax_q));
      end

      // at most the 8 pass queue credits in use
      assert (passes_out_q <= PASS_CREDITS);

`ifdef PROBE_PROGRESS
      // progress: with every pass taken at once by cpt_addr and cpt_tag, the quad's probe
      // cycles run back to back, from the later of two cycles after its arrival and the
      // cycle after the last probe cycle of the quad ahead
      if (track_in_q && (track_ahead_q == {QUAD_W{1'b0}}) && (track_age_q == 2'd2)) begin
        assert (pc_valid);
      end
      if (track_in_q && (track_count_q != {COUNT_W{1'b0}})) begin
        assert (pc_valid);
      end
`endif

      cover (track_out && (track_nmax_q == 5'd3) && (quads_q >= 6'd2));
    end
  end

endmodule
