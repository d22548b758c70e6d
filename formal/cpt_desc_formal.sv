module cpt_desc_formal (
    clk,
    rst_n,
    rq_valid,
    rq_data,
    qq_credit,
    dr_ready,
    dd_valid,
    dd_kind,
    dd_slot,
    dd_data,
    dd_last,
    dd_err,
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp,
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam REQUESTS = CPT_RQ_DEPTH;
  localparam QUADS = CPT_QQ_DEPTH;
  localparam HELD_W = 6;

  input clk;
  input rst_n;
  input rq_valid;
  input [QR_W-1:0] rq_data;
  input qq_credit;
  input dr_ready;
  input dd_valid;
  input dd_kind;
  input [CPT_DESC_SLOT_W-1:0] dd_slot;
  input [CPT_AXI_DATA_W-1:0] dd_data;
  input dd_last;
  input dd_err;
  input [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  input [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  input inv_tex;
  input inv_smp;
  input pick;

  wire rq_credit;
  wire qd_valid;
  wire [QD_W-1:0] qd_data;
  wire dr_valid;
  wire [CPT_AXI_ADDR_W-1:0] dr_addr;
  wire dr_kind;
  wire [CPT_DESC_SLOT_W-1:0] dr_slot;
  wire err_tex_read;
  wire err_smp_read;
  wire err_tex_bad;
  wire err_smp_bad;

  cpt_desc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_valid(rq_valid),
      .rq_data(rq_data),
      .rq_credit(rq_credit),
      .qd_valid(qd_valid),
      .qd_data(qd_data),
      .qq_credit(qq_credit),
      .dr_valid(dr_valid),
      .dr_ready(dr_ready),
      .dr_addr(dr_addr),
      .dr_kind(dr_kind),
      .dr_slot(dr_slot),
      .dd_valid(dd_valid),
      .dd_kind(dd_kind),
      .dd_slot(dd_slot),
      .dd_data(dd_data),
      .dd_last(dd_last),
      .dd_err(dd_err),
      .reg_tex_base(reg_tex_base),
      .reg_smp_base(reg_smp_base),
      .inv_tex(inv_tex),
      .inv_smp(inv_smp),
      .err_tex_read(err_tex_read),
      .err_smp_read(err_smp_read),
      .err_tex_bad(err_tex_bad),
      .err_smp_bad(err_smp_bad)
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

  // cpt_req pushes only with a request queue credit, and cpt_probe returns a quad queue
  // credit only for a quad that it holds
  reg [HELD_W-1:0] rq_credits_q;
  reg [HELD_W-1:0] quads_out_q;

  always @(*) begin
    if (rst_n) begin
      if (rq_valid) begin
        assume (rq_credits_q != {HELD_W{1'b0}});
      end
      if (qq_credit) begin
        assume (quads_out_q != {HELD_W{1'b0}});
      end
    end
  end

  // quads pushed and not yet sent on qd
  reg [HELD_W-1:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_credits_q <= REQUESTS;
      quads_out_q <= {HELD_W{1'b0}};
      held_q <= {HELD_W{1'b0}};
    end else begin
      rq_credits_q <= rq_credits_q - rq_valid + rq_credit;
      quads_out_q <= quads_out_q + qd_valid - qq_credit;
      held_q <= held_q + rq_valid - qd_valid;
    end
  end

  // one tracked quad, picked at any push, with the quads ahead of it
  reg track_in_q;
  reg track_done_q;
  reg [CPT_SLOT_W-1:0] track_slot_q;
  reg [HELD_W-1:0] track_ahead_q;

  wire track_take = rq_valid && pick && !track_in_q && !track_done_q;
  wire track_out = qd_valid && track_in_q && (track_ahead_q == {HELD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_ahead_q <= {HELD_W{1'b0}};
    end else begin
      if (track_take) begin
        track_in_q <= 1'b1;
        track_ahead_q <= held_q - qd_valid;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (qd_valid && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (track_take) begin
      track_slot_q <= rq_data[QR_SLOT_LSB+:CPT_SLOT_W];
    end
  end

  // the tracked quad at the head with both descriptors ready and a quad queue credit held
  wire track_waiting = track_in_q && (qd_valid ? (track_ahead_q == 6'd1) :
      (track_ahead_q == {HELD_W{1'b0}}));
  wire ready = u_dut.head_known && u_dut.h_tex_ready && u_dut.h_smp_ready &&
      (quads_out_q + qd_valid < QUADS);
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= track_waiting && ready;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // quads leave in push order, each once, with their own slot
      assert (!qd_valid || (held_q != {HELD_W{1'b0}}));
      if (track_out) begin
        assert (qd_data[QD_REQ_LSB+QR_SLOT_LSB+:CPT_SLOT_W] == track_slot_q);
      end

      // at most the 16 quad queue credits in use, and one request queue credit per quad sent
      assert (quads_out_q <= QUADS);
      assert (rq_credit == u_dut.valid_r_q);

      // progress: the head quad leaves in the first cycle in which both of its descriptors
      // are ready and a quad queue credit is held, and is on qd in the next
      if (ready_q) begin
        assert (track_out);
      end
      if (track_out) begin
        assert (ready_q);
      end

      cover (track_out && (held_q >= 6'd3));
    end
  end

endmodule
