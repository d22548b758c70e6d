module cpt_req_formal (
    clk,
    rst_n,
    req_valid,
    req_tag,
    rq_credit,
    slot_free,
    tag_rd_slot,
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam COUNT_W = CPT_SLOT_W + 1;
  localparam RQ_W = $clog2(CPT_RQ_DEPTH + 1);
  localparam AGE_W = 3;
  localparam [COUNT_W-1:0] SLOTS = CPT_SLOTS;
  localparam [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOTS - 1;
  localparam [RQ_W-1:0] RQ_DEPTH = CPT_RQ_DEPTH;
  // a request enters the request queue within PUSH_LATENCY cycles of its handshake
  localparam [AGE_W-1:0] PUSH_LATENCY = 3'd2;

  input clk;
  input rst_n;
  input req_valid;
  input [CPT_TAG_W-1:0] req_tag;
  input rq_credit;
  input slot_free;
  input [CPT_SLOT_W-1:0] tag_rd_slot;
  input pick;

  wire req_ready;
  wire rq_valid;
  wire [QR_W-1:0] rq_data;
  wire [CPT_TAG_W-1:0] tag_rd_data;
  wire [CPT_SLOT_W-1:0] slot_head;
  wire [CPT_SLOT_COUNT_W-1:0] slots_used;

  cpt_req u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_u({CPT_QUAD_FP32_W{1'b0}}),
      .req_v({CPT_QUAD_FP32_W{1'b0}}),
      .req_r({CPT_QUAD_FP32_W{1'b0}}),
      .req_deriv_explicit(1'b0),
      .req_dudx({CPT_QUAD_FP32_W{1'b0}}),
      .req_dvdx({CPT_QUAD_FP32_W{1'b0}}),
      .req_drdx({CPT_QUAD_FP32_W{1'b0}}),
      .req_dudy({CPT_QUAD_FP32_W{1'b0}}),
      .req_dvdy({CPT_QUAD_FP32_W{1'b0}}),
      .req_drdy({CPT_QUAD_FP32_W{1'b0}}),
      .req_lod_explicit(1'b0),
      .req_lod({CPT_FP16_W{1'b0}}),
      .req_tex({CPT_TEXIDX_W{1'b0}}),
      .req_smp({CPT_SMPIDX_W{1'b0}}),
      .req_ref({CPT_QUAD_FP32_W{1'b0}}),
      .req_tag(req_tag),
      .rq_valid(rq_valid),
      .rq_data(rq_data),
      .rq_credit(rq_credit),
      .cr_valid(),
      .cr_slot(),
      .cr_deriv_explicit(),
      .cr_u(),
      .cr_v(),
      .cr_r(),
      .cr_dudx(),
      .cr_dvdx(),
      .cr_drdx(),
      .cr_dudy(),
      .cr_dvdy(),
      .cr_drdy(),
      .tag_rd_slot(tag_rd_slot),
      .tag_rd_data(tag_rd_data),
      .slot_free(slot_free),
      .slot_head(slot_head),
      .slots_used(slots_used)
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

  wire accept = req_valid && req_ready;
  wire [CPT_SLOT_W-1:0] rq_slot = rq_data[QR_SLOT_LSB+:CPT_SLOT_W];

  function [CPT_SLOT_W-1:0] slot_after;
    input [CPT_SLOT_W-1:0] base;
    input [COUNT_W-1:0] step;
    reg [COUNT_W:0] sum;
    begin
      sum = {2'b00, base} + {1'b0, step};
      slot_after = (sum >= SLOTS) ? CPT_SLOT_W'(sum - SLOTS) : sum[CPT_SLOT_W-1:0];
    end
  endfunction

  // requests holding a slot, not yet pushed, and held by the request queue; the oldest slot
  reg [COUNT_W-1:0] open_q;
  reg [COUNT_W-1:0] unpushed_q;
  reg [RQ_W-1:0] rq_held_q;
  reg [CPT_SLOT_W-1:0] head_q;
  reg [CPT_SLOT_W-1:0] push_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {COUNT_W{1'b0}};
      unpushed_q <= {COUNT_W{1'b0}};
      rq_held_q <= {RQ_W{1'b0}};
      head_q <= {CPT_SLOT_W{1'b0}};
      push_ptr_q <= {CPT_SLOT_W{1'b0}};
    end else begin
      open_q <= open_q + accept - slot_free;
      unpushed_q <= unpushed_q + accept - rq_valid;
      rq_held_q <= rq_held_q + rq_valid - rq_credit;
      if (slot_free) begin
        head_q <= (head_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : head_q + 1'b1;
      end
      if (rq_valid) begin
        push_ptr_q <= (push_ptr_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : push_ptr_q + 1'b1;
      end
    end
  end

  // the request queue returns a credit only for a quad it holds, and cpt_ret frees the oldest
  // slot only once its quad has been pushed
  always @(*) begin
    if (rst_n) begin
      assume (!rq_credit || (rq_held_q != {RQ_W{1'b0}}));
      assume (!slot_free || (open_q > unpushed_q));
    end
  end

  // one tracked request, picked at any handshake, with the requests ahead of it
  reg track_in_q;
  reg track_done_q;
  reg track_pushed_q;
  reg [CPT_TAG_W-1:0] track_tag_q;
  reg [CPT_SLOT_W-1:0] track_slot_q;
  reg [COUNT_W-1:0] track_ahead_q;
  reg [COUNT_W-1:0] track_push_ahead_q;
  reg [AGE_W-1:0] track_age_q;

  wire track_take = accept && pick && !track_in_q && !track_done_q;
  wire track_free = slot_free && track_in_q && (track_ahead_q == {COUNT_W{1'b0}});
  wire track_push = rq_valid && track_in_q && !track_pushed_q && (track_push_ahead_q == {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_pushed_q <= 1'b0;
      track_tag_q <= {CPT_TAG_W{1'b0}};
      track_slot_q <= {CPT_SLOT_W{1'b0}};
      track_ahead_q <= {COUNT_W{1'b0}};
      track_push_ahead_q <= {COUNT_W{1'b0}};
      track_age_q <= {AGE_W{1'b0}};
    end else if (track_take) begin
      track_in_q <= 1'b1;
      track_pushed_q <= 1'b0;
      track_tag_q <= req_tag;
      track_slot_q <= slot_after(head_q, open_q);
      track_ahead_q <= open_q - slot_free;
      track_push_ahead_q <= unpushed_q - rq_valid;
      track_age_q <= {AGE_W{1'b0}};
    end else begin
      if (track_free) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (slot_free && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
      if (track_push) begin
        track_pushed_q <= 1'b1;
      end else if (rq_valid && track_in_q && !track_pushed_q) begin
        track_push_ahead_q <= track_push_ahead_q - 1'b1;
      end
      if (track_in_q && !track_pushed_q && (track_age_q != {AGE_W{1'b1}})) begin
        track_age_q <= track_age_q + 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // a request is taken only with a free slot and a request queue credit
      if (accept) begin
        assert (open_q < SLOTS);
        assert ({{(COUNT_W - RQ_W) {1'b0}}, rq_held_q} + unpushed_q < RQ_DEPTH);
      end

      // every accepted request enters the request queue once, in request order, on the slot
      // after the one before it, and within PUSH_LATENCY cycles
      assert (!rq_valid || (unpushed_q != {COUNT_W{1'b0}}));
      assert (!rq_valid || (rq_slot == push_ptr_q));
      if (track_push) begin
        assert (rq_slot == track_slot_q);
      end
      if (track_in_q && !track_pushed_q) begin
        assert (track_age_q < PUSH_LATENCY);
      end

      // the oldest slot is offered to cpt_ret, and a held slot reads the tag of its own request
      assert (slot_head == head_q);
      if (track_in_q && (tag_rd_slot == track_slot_q)) begin
        assert (tag_rd_data == track_tag_q);
      end

      cover (accept && ({{(COUNT_W - RQ_W) {1'b0}}, rq_held_q} + unpushed_q == RQ_DEPTH - 1'b1));
      cover (track_free && (track_slot_q != {CPT_SLOT_W{1'b0}}) && (open_q > 3));
    end
  end

`ifdef REQ_INDUCTION
  // induction invariants: the slot ring, the request queue credits and the two pipeline stages
  // against the model, and the tag stored for the tracked request
  wire [CPT_SLOT_W-1:0] ring_head = u_dut.slot_head_q;
  wire [CPT_SLOT_W-1:0] ring_tail = u_dut.slot_tail_q;
  wire [CPT_SLOT_W-1:0] ring_count = u_dut.slot_count_q;
  wire [4:0] credits = u_dut.rq_credits_q;
  wire stage1 = u_dut.valid_s1_q;
  wire stage2 = u_dut.valid_s2_q;
  wire [CPT_SLOT_W-1:0] stage1_slot = u_dut.slot_s1_q;
  wire [CPT_SLOT_W-1:0] stage2_slot = u_dut.slot_s2_q;
  wire [CPT_TAG_W-1:0] track_stored = u_dut.slot_tag_q[track_slot_q];

  always @(*) begin : invariants
    if (rst_n) begin
      assert (open_q <= SLOTS);
      assert (unpushed_q <= open_q);
      assert (head_q <= SLOT_LAST);
      assert (push_ptr_q <= SLOT_LAST);
      assert (ring_count == open_q[CPT_SLOT_W-1:0]);
      assert (ring_head == head_q);
      assert (ring_tail == slot_after(head_q, open_q));
      assert (push_ptr_q == slot_after(head_q, open_q - unpushed_q));
      assert ({{(COUNT_W - RQ_W) {1'b0}}, rq_held_q} + unpushed_q <= RQ_DEPTH);
      assert ({4'd0, credits} + {{(COUNT_W - RQ_W) {1'b0}}, rq_held_q} + unpushed_q == RQ_DEPTH);
      assert (!req_ready || ((open_q != SLOTS) && (credits != 5'd0)));
      assert (unpushed_q == stage1 + stage2);
      assert (!stage2 || (stage2_slot == push_ptr_q));
      assert (!stage1 || (stage1_slot == (stage2 ? slot_after(push_ptr_q, 1) : push_ptr_q)));
      if (track_in_q) begin
        assert (track_ahead_q < open_q);
        assert (track_slot_q == slot_after(head_q, track_ahead_q));
        assert (track_stored == track_tag_q);
        assert (track_pushed_q == (track_ahead_q < open_q - unpushed_q));
        assert (track_pushed_q || (track_push_ahead_q == track_ahead_q - (open_q - unpushed_q)));
        assert (track_pushed_q || (track_age_q == ((stage2 && (track_push_ahead_q == 0)) ? 3'd1 : 3'd0)));
      end
    end
  end
`endif

endmodule
