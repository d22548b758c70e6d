// no property reads descriptor or request data, so the rams are black boxes with free outputs
(* blackbox *)
module cpt_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter COLUMN_W = WIDTH
) (
    input clk,
    input rd_en,
    input [$clog2(DEPTH)-1:0] rd_addr,
    output [WIDTH-1:0] rd_data,
    input [WIDTH/COLUMN_W-1:0] wr_en,
    input [$clog2(DEPTH)-1:0] wr_addr,
    input [WIDTH-1:0] wr_data
);
endmodule

module cpt_desc_ready_formal (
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

  // small caches: four entries and four read slots of each kind, 3-bit indices, so that
  // entries are replaced
  localparam INDEX_W = 3;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;

  localparam REQUESTS = CPT_RQ_DEPTH;
  localparam HELD_W = 6;
  localparam POS_W = $clog2(CPT_RQ_DEPTH) + 1;
  localparam WAIT_W = 6;
  localparam KIND_TEX = 1'b0;
  localparam KIND_SMP = 1'b1;

  // with dr_ready low for at most one cycle in a row, a read transfers on dr at the latest
  // this many cycles after the look-up that took its slot. a texture read waits for at most
  // SLOTS - 1 texture reads ahead of it, a sampler read also for the texture reads, which go
  // first: those queued at its look-up and those of up to SLOTS later look-ups
  localparam [WAIT_W-1:0] TEX_READ_BOUND = 2 * SLOTS + 2;
  localparam [WAIT_W-1:0] SMP_READ_BOUND = 6 * SLOTS + 2;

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

  defparam u_dut.u_tex.INDEX_W = INDEX_W;
  defparam u_dut.u_tex.ENTRIES = ENTRIES;
  defparam u_dut.u_tex.ENTRY_W = ENTRY_W;
  defparam u_dut.u_tex.SLOTS = SLOTS;
  defparam u_dut.u_tex.SLOT_W = SLOT_W;
  defparam u_dut.u_smp.INDEX_W = INDEX_W;
  defparam u_dut.u_smp.ENTRIES = ENTRIES;
  defparam u_dut.u_smp.ENTRY_W = ENTRY_W;
  defparam u_dut.u_smp.SLOTS = SLOTS;
  defparam u_dut.u_smp.SLOT_W = SLOT_W;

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

  // cpt_req pushes only with a request queue credit and cpt_probe returns a quad queue credit
  // only for a quad that it holds, as in cpt_desc:prove
  reg [HELD_W-1:0] rq_credits_q;
  reg [HELD_W-1:0] quads_out_q;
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

  // memory answers only reads in flight on their own id, two beats for a texture descriptor
  // and one for a sampler descriptor, beats of different reads in any order
  wire dr_fire = dr_valid && dr_ready;
  reg [SLOTS-1:0] tex_flight_q;
  reg [SLOTS-1:0] smp_flight_q;
  reg [SLOTS-1:0] tex_second_q;
  reg [WAIT_W-1:0] dr_stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tex_flight_q <= {SLOTS{1'b0}};
      smp_flight_q <= {SLOTS{1'b0}};
      tex_second_q <= {SLOTS{1'b0}};
      dr_stall_q   <= {WAIT_W{1'b0}};
    end else begin
      if (dd_valid && (dd_kind == KIND_TEX)) begin
        tex_second_q[dd_slot[SLOT_W-1:0]] <= !dd_last;
        if (dd_last) begin
          tex_flight_q[dd_slot[SLOT_W-1:0]] <= 1'b0;
        end
      end
      if (dd_valid && (dd_kind == KIND_SMP)) begin
        smp_flight_q[dd_slot[SLOT_W-1:0]] <= 1'b0;
      end
      if (dr_fire && (dr_kind == KIND_TEX)) begin
        tex_flight_q[dr_slot[SLOT_W-1:0]] <= 1'b1;
      end
      if (dr_fire && (dr_kind == KIND_SMP)) begin
        smp_flight_q[dr_slot[SLOT_W-1:0]] <= 1'b1;
      end
      dr_stall_q <= (dr_valid && !dr_ready) ? dr_stall_q + 1'b1 : {WAIT_W{1'b0}};
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (rq_valid) begin
        assume (rq_credits_q != {HELD_W{1'b0}});
        assume (rq_data[QR_TEXIDX_LSB+INDEX_W+:CPT_TEXIDX_W-INDEX_W] == {(CPT_TEXIDX_W - INDEX_W) {1'b0}});
        assume (rq_data[QR_SMPIDX_LSB+INDEX_W+:CPT_SMPIDX_W-INDEX_W] == {(CPT_SMPIDX_W - INDEX_W) {1'b0}});
      end
      if (qq_credit) begin
        assume (quads_out_q != {HELD_W{1'b0}});
      end
      if (dd_valid) begin
        assume (dd_slot < SLOTS);
        if (dd_kind == KIND_TEX) begin
          assume (tex_flight_q[dd_slot[SLOT_W-1:0]]);
          assume (dd_last == tex_second_q[dd_slot[SLOT_W-1:0]]);
        end else begin
          assume (smp_flight_q[dd_slot[SLOT_W-1:0]]);
          assume (dd_last);
        end
      end
`ifdef DESC_READ_BOUND
      // the ready behaviour that cpt_fill:progress assumes of ARREADY
      assume ((dr_stall_q == {WAIT_W{1'b0}}) || dr_ready);
`endif
    end
  end

  // one tracked quad, picked at any push, with the quads ahead of it, its queue position, its
  // look-up results and the progress of its own reads
  reg track_in_q;
  reg track_done_q;
  reg [HELD_W-1:0] track_ahead_q;
  reg [POS_W-1:0] track_pos_q;
  reg track_looked_q;
  reg track_tex_hit_q;
  reg track_smp_hit_q;
  reg [SLOT_W-1:0] track_tex_slot_q;
  reg [SLOT_W-1:0] track_smp_slot_q;
  reg tex_sent_q;
  reg smp_sent_q;
  reg tex_done_q;
  reg smp_done_q;
  reg tex_fail_q;
  reg smp_fail_q;
  reg [WAIT_W-1:0] tex_wait_q;
  reg [WAIT_W-1:0] smp_wait_q;

  wire track_take = rq_valid && pick && !track_in_q && !track_done_q;
  wire track_out = qd_valid && track_in_q && (track_ahead_q == {HELD_W{1'b0}});
  wire track_in_b = track_in_q && !track_looked_q && u_dut.b_valid_q &&
      (u_dut.commit_pos_q == track_pos_q);
  wire track_commit = track_in_b && u_dut.b_commit;

  wire tex_miss = track_looked_q && !track_tex_hit_q;
  wire smp_miss = track_looked_q && !track_smp_hit_q;
  wire tex_send = tex_miss && !tex_sent_q && dr_fire && (dr_kind == KIND_TEX) &&
      (dr_slot == track_tex_slot_q);
  wire smp_send = smp_miss && !smp_sent_q && dr_fire && (dr_kind == KIND_SMP) &&
      (dr_slot == track_smp_slot_q);
  wire tex_beat = tex_sent_q && !tex_done_q && dd_valid && (dd_kind == KIND_TEX) &&
      (dd_slot == track_tex_slot_q);
  wire smp_beat = smp_sent_q && !smp_done_q && dd_valid && (dd_kind == KIND_SMP) &&
      (dd_slot == track_smp_slot_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_ahead_q <= {HELD_W{1'b0}};
      track_pos_q <= {POS_W{1'b0}};
      track_looked_q <= 1'b0;
      track_tex_hit_q <= 1'b0;
      track_smp_hit_q <= 1'b0;
      track_tex_slot_q <= {SLOT_W{1'b0}};
      track_smp_slot_q <= {SLOT_W{1'b0}};
      tex_sent_q <= 1'b0;
      smp_sent_q <= 1'b0;
      tex_done_q <= 1'b0;
      smp_done_q <= 1'b0;
      tex_fail_q <= 1'b0;
      smp_fail_q <= 1'b0;
      tex_wait_q <= {WAIT_W{1'b0}};
      smp_wait_q <= {WAIT_W{1'b0}};
    end else begin
      if (track_take) begin
        track_in_q <= 1'b1;
        track_ahead_q <= held_q - qd_valid;
        track_pos_q <= u_dut.wr_pos_q;
      end else if (track_out) begin
        track_in_q   <= 1'b0;
        track_done_q <= 1'b1;
      end else if (qd_valid && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end

      if (track_commit) begin
        track_looked_q   <= 1'b1;
        track_tex_hit_q  <= u_dut.tex_b_hit;
        track_smp_hit_q  <= u_dut.smp_b_hit;
        track_tex_slot_q <= u_dut.tex_b_slot[SLOT_W-1:0];
        track_smp_slot_q <= u_dut.smp_b_slot[SLOT_W-1:0];
      end

      if (tex_send) begin
        tex_sent_q <= 1'b1;
      end
      if (smp_send) begin
        smp_sent_q <= 1'b1;
      end
      if (tex_beat) begin
        tex_fail_q <= tex_fail_q || dd_err;
        tex_done_q <= dd_last;
      end
      if (smp_beat) begin
        smp_fail_q <= smp_fail_q || dd_err;
        smp_done_q <= 1'b1;
      end

      // cycles since the look-up, while the read has not transferred
      if (track_commit) begin
        tex_wait_q <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
        smp_wait_q <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else begin
        if (tex_miss && !tex_sent_q && !tex_send) begin
          tex_wait_q <= tex_wait_q + 1'b1;
        end
        if (smp_miss && !smp_sent_q && !smp_send) begin
          smp_wait_q <= smp_wait_q + 1'b1;
        end
      end
    end
  end

  // the tracked quad is at the head once it has been pushed and every quad ahead of it has
  // been sent on qd or is on qd now
  wire track_head = track_in_q && (qd_valid ? (track_ahead_q == 6'd1) :
      (track_ahead_q == {HELD_W{1'b0}}));
  wire ready = u_dut.head_known && u_dut.h_tex_ready && u_dut.h_smp_ready;

  // a descriptor is present at the head when its look-up hit (the index held, or being read
  // for a quad ahead) or when the last beat of the quad's own read transferred at an earlier
  // edge. a quad still in stage b has only its look-up result
  wire tex_present = track_looked_q ? (track_tex_hit_q || tex_done_q) : u_dut.tex_b_hit;
  wire smp_present = track_looked_q ? (track_smp_hit_q || smp_done_q) : u_dut.smp_b_hit;

  always @(*) begin
    if (rst_n) begin
      // a quad at the head has been looked up or is being looked up
      if (track_head) begin
        assert (track_looked_q || track_in_b);
      end

      // readiness at the head: ready exactly while both descriptors are present, so a quad
      // whose look-ups both hit is ready in its first cycle at the head, and one that read a
      // descriptor is ready from the cycle after the last beat of that read
      if (track_head) begin
        assert (ready == (tex_present && smp_present));
      end

      // a quad whose own read failed leaves as an error quad
      if (track_out && (tex_fail_q || smp_fail_q)) begin
        assert (qd_data[QD_ERR_BIT]);
      end

`ifndef DESC_READ_BOUND
      cover (track_head && track_in_b && ready);
      cover (track_head && tex_miss && smp_miss && ready);
      cover (track_out && tex_fail_q);
      cover (track_out && smp_fail_q && !tex_fail_q);
`else
      // reads of the tracked quad transfer within their bounds of its look-up
      if (tex_miss && !tex_sent_q) begin
        assert (tex_wait_q <= TEX_READ_BOUND);
      end
`ifdef DESC_READ_SAMPLER
      if (smp_miss && !smp_sent_q) begin
        assert (smp_wait_q <= SMP_READ_BOUND);
      end
`endif

      cover (tex_send && (tex_wait_q >= 2 * SLOTS - 1));
      cover (smp_send && (smp_wait_q >= 4 * SLOTS));
`endif
    end
  end

`ifdef DESC_READY_INDUCTION
  // induction invariants: queue positions, the request queue counts, the look-up results held
  // for every quad in the queue, and the place of every read of each kind (read queue, dr
  // register, in flight, finished)
  localparam BUF_W = POS_W - 1;
  localparam KINDS = 2;
  localparam COUNT_W = SLOT_W + 1;

  wire [POS_W-1:0] head_pos = u_dut.head_pos_q;
  wire [POS_W-1:0] commit_pos = u_dut.commit_pos_q;
  wire [POS_W-1:0] wr_pos = u_dut.wr_pos_q;
  wire sent_r = u_dut.valid_r_q;
  wire [POS_W-1:0] queued = wr_pos - head_pos;
  wire [POS_W-1:0] looked = commit_pos - head_pos;
  wire [POS_W-1:0] track_offset = track_pos_q - head_pos;
  wire track_queued = track_in_q && (track_offset < queued);
  wire [BUF_W-1:0] track_index = track_pos_q[BUF_W-1:0];

  wire [1:0] fifo_head = u_dut.u_rq.g_slice[0].u_fifo.head_count_q;
  wire fifo_pending = u_dut.u_rq.g_slice[0].u_fifo.rd_pending_q;
  wire [POS_W-1:0] fifo_ram = u_dut.u_rq.g_slice[0].u_fifo.ram_count_q;

  wire [KINDS*SLOTS-1:0] busy = {u_dut.u_smp.slot_busy_q, u_dut.u_tex.slot_busy_q};
  wire [KINDS*SLOTS-1:0] done = {u_dut.u_smp.slot_done_q, u_dut.u_tex.slot_done_q};
  wire [KINDS*SLOTS-1:0] bad = {u_dut.u_smp.slot_bad_q, u_dut.u_tex.slot_bad_q};
  wire [KINDS*SLOTS-1:0] flight = {smp_flight_q, tex_flight_q};
  wire [KINDS*SLOT_W-1:0] queue_head = {u_dut.u_smp.queue_head_q, u_dut.u_tex.queue_head_q};
  wire [KINDS*SLOT_W-1:0] queue_tail = {u_dut.u_smp.queue_tail_q, u_dut.u_tex.queue_tail_q};
  wire [KINDS*COUNT_W-1:0] queue_count = {u_dut.u_smp.queue_count_q, u_dut.u_tex.queue_count_q};
  wire [KINDS*SLOTS*SLOT_W-1:0] queue_flat;
  wire [CPT_RQ_DEPTH-1:0] hit_flat[0:KINDS-1];
  wire [CPT_RQ_DEPTH*CPT_DESC_SLOT_W-1:0] slot_flat[0:KINDS-1];

  assign hit_flat[0] = u_dut.tex_hit_q;
  assign hit_flat[1] = u_dut.smp_hit_q;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_queue
      assign queue_flat[g*SLOT_W+:SLOT_W] = u_dut.u_tex.queue_q[g];
      assign queue_flat[(SLOTS+g)*SLOT_W+:SLOT_W] = u_dut.u_smp.queue_q[g];
    end
    for (g = 0; g < CPT_RQ_DEPTH; g = g + 1) begin : g_position
      assign slot_flat[0][g*CPT_DESC_SLOT_W+:CPT_DESC_SLOT_W] = u_dut.tex_slot_q[g];
      assign slot_flat[1][g*CPT_DESC_SLOT_W+:CPT_DESC_SLOT_W] = u_dut.smp_slot_q[g];
    end
  endgenerate

  wire [KINDS-1:0] track_miss = {smp_miss, tex_miss};
  wire [KINDS-1:0] track_hit = {track_smp_hit_q, track_tex_hit_q};
  wire [KINDS*SLOT_W-1:0] track_slot = {track_smp_slot_q, track_tex_slot_q};
  wire [KINDS-1:0] track_sent = {smp_sent_q, tex_sent_q};
  wire [KINDS-1:0] track_done = {smp_done_q, tex_done_q};
  wire [KINDS-1:0] track_fail = {smp_fail_q, tex_fail_q};
  wire [KINDS-1:0] read_err = {u_dut.u_smp.read_err_q, u_dut.u_tex.read_err_q};
  wire [KINDS*SLOTS-1:0] second = {{SLOTS{1'b0}}, tex_second_q};

  always @(*) begin : invariants
    integer k;
    integer s;
    integer i;
    integer j;
    integer p;
    integer r;
    reg [COUNT_W-1:0] count;
    reg [SLOT_W-1:0] place;
    reg [SLOT_W-1:0] slot;
    reg in_queue;
    reg in_dr;
    reg [BUF_W-1:0] offset_p;
    reg [BUF_W-1:0] offset_r;
    reg owned_p;
    reg owned_r;
    reg [SLOT_W+2:0] behind;
    reg [SLOTS-1:0] held_behind;
    reg [WAIT_W-1:0] left;
    if (rst_n) begin
      // positions and counts
      assert (queued <= CPT_RQ_DEPTH);
      assert (looked <= queued);
      assert (!u_dut.b_valid_q || (looked < queued));
      assert (u_dut.b_valid_q || (commit_pos == wr_pos));
      assert (u_dut.rq_credit_q == sent_r);
      assert (held_q == queued + sent_r);
      assert (rq_credits_q == REQUESTS - queued - sent_r);
      assert (u_dut.dr_slot_q < SLOTS);

      // request queue, slice 0 speaks for all
      assert (fifo_head <= 2'd2);
      assert (fifo_head + fifo_pending <= 2'd2);
      assert ((fifo_ram == {POS_W{1'b0}}) || (fifo_head + fifo_pending == 2'd2));
      assert ((fifo_head != 2'd0) || (!fifo_pending && (fifo_ram == {POS_W{1'b0}})));
      assert (fifo_ram + fifo_pending + fifo_head == queued);

      // the tracked quad
      if (track_in_q) begin
        if (track_queued) begin
          assert (track_ahead_q == track_offset + sent_r);
        end else begin
          assert ((head_pos == track_pos_q + 1'b1) && sent_r && (track_ahead_q == {HELD_W{1'b0}}));
        end
        if (!track_looked_q) begin
          assert (track_queued && (looked <= track_offset));
        end else if (track_queued) begin
          assert (looked > track_offset);
        end
      end
      if (!track_in_q && !track_done_q) begin
        assert (!track_looked_q && !tex_sent_q && !smp_sent_q && !tex_done_q && !smp_done_q);
        assert (!tex_fail_q && !smp_fail_q);
      end
      if (!tex_miss) begin
        assert (!tex_sent_q && !tex_done_q && !tex_fail_q);
      end
      if (!smp_miss) begin
        assert (!smp_sent_q && !smp_done_q && !smp_fail_q);
      end
      assert (!tex_done_q || tex_sent_q);
      assert (!smp_done_q || smp_sent_q);
      assert (!(track_in_q && track_done_q));
      if ((track_in_q && !track_queued) || track_done_q) begin
        assert ((!tex_miss || tex_done_q) && (!smp_miss || smp_done_q));
      end

      for (k = 0; k < KINDS; k = k + 1) begin
        count = queue_count[k*COUNT_W+:COUNT_W];
        assert (count <= SLOTS);
        assert (queue_tail[k*SLOT_W+:SLOT_W] == queue_head[k*SLOT_W+:SLOT_W] + count[SLOT_W-1:0]);

        // the results of the tracked quad stay at its position until it leaves
        if (track_queued && track_looked_q) begin
          assert (hit_flat[k][track_index] == track_hit[k]);
          if (!track_hit[k]) begin
            assert (slot_flat[k][track_index*CPT_DESC_SLOT_W+:SLOT_W] == track_slot[k*SLOT_W+:SLOT_W]);
          end
        end

        // every looked-up quad that missed owns a busy slot of its own
        for (p = 0; p < CPT_RQ_DEPTH; p = p + 1) begin
          offset_p = p[BUF_W-1:0] - head_pos[BUF_W-1:0];
          owned_p  = ({1'b0, offset_p} < looked) && !hit_flat[k][p];
          assert (slot_flat[k][p*CPT_DESC_SLOT_W+SLOT_W+:CPT_DESC_SLOT_W-SLOT_W] == {(CPT_DESC_SLOT_W - SLOT_W) {1'b0}});
          if (owned_p) begin
            assert (busy[k*SLOTS+slot_flat[k][p*CPT_DESC_SLOT_W+:SLOT_W]]);
          end
          for (r = p + 1; r < CPT_RQ_DEPTH; r = r + 1) begin
            offset_r = r[BUF_W-1:0] - head_pos[BUF_W-1:0];
            owned_r  = ({1'b0, offset_r} < looked) && !hit_flat[k][r];
            if (owned_p && owned_r) begin
              assert (slot_flat[k][p*CPT_DESC_SLOT_W+:SLOT_W] != slot_flat[k][r*CPT_DESC_SLOT_W+:SLOT_W]);
            end
          end
        end

        // each read is in exactly one place
        for (s = 0; s < SLOTS; s = s + 1) begin
          in_queue = 1'b0;
          for (i = 0; i < SLOTS; i = i + 1) begin
            place = queue_head[k*SLOT_W+:SLOT_W] + i[SLOT_W-1:0];
            if ((i < count) && (queue_flat[(k*SLOTS+place)*SLOT_W+:SLOT_W] == s[SLOT_W-1:0])) begin
              in_queue = 1'b1;
            end
            for (j = i + 1; j < SLOTS; j = j + 1) begin
              slot = queue_head[k*SLOT_W+:SLOT_W] + j[SLOT_W-1:0];
              if (j < count) begin
                assert (queue_flat[(k*SLOTS+place)*SLOT_W+:SLOT_W] != queue_flat[(k*SLOTS+slot)*SLOT_W+:SLOT_W]);
              end
            end
          end
          in_dr = u_dut.dr_valid_q && (u_dut.dr_kind_q == k[0]) && (u_dut.dr_slot_q == s);
          if (flight[k*SLOTS+s]) begin
            assert (busy[k*SLOTS+s] && !done[k*SLOTS+s]);
          end
          if (in_dr) begin
            assert (busy[k*SLOTS+s] && !done[k*SLOTS+s] && !flight[k*SLOTS+s]);
          end
          if (in_queue) begin
            assert (busy[k*SLOTS+s] && !done[k*SLOTS+s] && !flight[k*SLOTS+s] && !in_dr);
          end
          if (second[k*SLOTS+s]) begin
            assert (flight[k*SLOTS+s]);
          end

          // the reads of the tracked quad
          if (track_queued && track_miss[k] && (track_slot[k*SLOT_W+:SLOT_W] == s[SLOT_W-1:0])) begin
            assert (busy[k*SLOTS+s]);
            assert ((in_queue || in_dr) == !track_sent[k]);
            assert (flight[k*SLOTS+s] == (track_sent[k] && !track_done[k]));
            assert (done[k*SLOTS+s] == track_done[k]);
            assert (bad[k*SLOTS+s] == track_fail[k]);
          end
        end

        // on qd, a failed read of its own gives the tracked quad its error flag
        if (track_in_q && !track_queued && track_miss[k] && track_fail[k]) begin
          assert (read_err[k]);
        end
      end

`ifdef DESC_READ_BOUND
      // the cycles left to each read of the tracked quad: two per read that can go before it
      // (a stall is followed by a transfer), one for a stall now, and two to pass the dr
      // register. the texture reads that can go before a sampler read are those queued and
      // one per slot not yet held by a quad behind the tracked one
      assert (dr_stall_q <= {{(WAIT_W - 1) {1'b0}}, 1'b1});
`ifdef DESC_READ_SAMPLER
      // counted by slot, not by queue position, because the slots of the quads behind it
      // are distinct
      held_behind = {SLOTS{1'b0}};
      for (p = 0; p < CPT_RQ_DEPTH; p = p + 1) begin
        offset_p = p[BUF_W-1:0] - head_pos[BUF_W-1:0];
        if (({1'b0, offset_p} < looked) && ({1'b0, offset_p} > track_offset) && !hit_flat[0][p]) begin
          held_behind[slot_flat[0][p*CPT_DESC_SLOT_W+:SLOT_W]] = 1'b1;
        end
      end
      behind = {(SLOT_W + 3) {1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        behind = behind + held_behind[s];
      end
`endif
      for (k = 0; k < KINDS; k = k + 1) begin
        count = queue_count[k*COUNT_W+:COUNT_W];
        if (track_queued && track_miss[k] && !track_sent[k]) begin
          in_dr = u_dut.dr_valid_q && (u_dut.dr_kind_q == k[0]) &&
              (u_dut.dr_slot_q == track_slot[k*SLOT_W+:SLOT_W]);
          left = {WAIT_W{1'b0}};
          if (!in_dr) begin
            for (i = 0; i < SLOTS; i = i + 1) begin
              place = queue_head[k*SLOT_W+:SLOT_W] + i[SLOT_W-1:0];
              if ((i < count) && (queue_flat[(k*SLOTS+place)*SLOT_W+:SLOT_W] == track_slot[k*SLOT_W+:SLOT_W])) begin
                left = 2 * i + 2;
              end
            end
`ifdef DESC_READ_SAMPLER
            if (k == 1) begin
              left = left + 2 * (queue_count[0+:COUNT_W] + SLOTS - behind);
            end
`endif
          end
          left = left + ((dr_stall_q == {WAIT_W{1'b0}}) ? 1'b1 : 1'b0);
          if (k == 0) begin
            assert (tex_wait_q + left <= TEX_READ_BOUND);
          end
`ifdef DESC_READ_SAMPLER
          if (k == 1) begin
            assert (smp_wait_q + left <= SMP_READ_BOUND);
          end
`endif
        end
      end
`endif
    end
  end
`endif

endmodule
