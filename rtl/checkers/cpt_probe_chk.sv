module cpt_probe_chk (
    clk,
    rst_n,
    qa_valid,
    qa_data,
    qq_credit,
    pc_valid,
    pc_data,
    pq_credit,
    queue_push,
    queue_pop,
    queue_valid,
    queue_full,
    queue_count,
    credits,
    issue,
    bypass,
    probe_last,
    bypass_done
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int QCOUNT_W = $clog2(CPT_QQ_DEPTH + 3);
  localparam int CREDIT_W = $clog2(CPT_PQ_DEPTH + 1);
  localparam int MODEL_DEPTH = 32;
  localparam int MODEL_PTR_W = 5;
  localparam int COUNT_W = QA_NPROBE_W;

  input logic clk;
  input logic rst_n;
  input logic qa_valid;
  input logic [QA_W-1:0] qa_data;
  input logic qq_credit;
  input logic pc_valid;
  input logic [PC_W-1:0] pc_data;
  input logic pq_credit;
  input logic queue_push;
  input logic queue_pop;
  input logic queue_valid;
  input logic queue_full;
  input logic [QCOUNT_W-1:0] queue_count;
  input logic [CREDIT_W-1:0] credits;
  input logic issue;
  input logic bypass;
  input logic probe_last;
  input logic bypass_done;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire pc_first = pc_data[PC_FIRST_BIT];
  wire pc_last = pc_data[PC_LAST_BIT];
  wire pc_error = pc_data[PC_ERR_BIT];
  wire [CPT_LANES-1:0] pc_mask = pc_data[PC_LMASK_LSB+:CPT_LANES];
  wire [CPT_SLOT_W-1:0] pc_slot = pc_data[PC_SLOT_LSB+:CPT_SLOT_W];

  // quads written and not yet finished, in order
  logic [CPT_SLOT_W-1:0] model_slot[MODEL_DEPTH];
  logic model_error[MODEL_DEPTH];
  logic [COUNT_W*CPT_LANES-1:0] model_counts[MODEL_DEPTH];
  logic [MODEL_PTR_W-1:0] model_wr;
  logic [MODEL_PTR_W-1:0] model_rd;
  logic [MODEL_PTR_W:0] model_held;
  logic [4:0] probe_seen;
  logic in_quad;
  logic [CPT_LANES-1:0] last_mask;

  // probe weights of each lane over the quad so far
  logic [9:0] weight_sum[CPT_LANES];
  logic [9:0] weight_total[CPT_LANES];
  logic [CPT_LANES-1:0] weight_one;
  logic [CPT_LANES-1:0] weight_active;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      weight_total[lane] = (pc_first ? 10'd0 : weight_sum[lane]) +
          10'(pc_data[PC_PW_LSB+lane*PC_PW_W+:PC_PW_W]);
      weight_one[lane] = (weight_total[lane] == 10'd256);
      weight_active[lane] = !pc_mask[lane] || (pc_data[PC_PW_LSB+lane*PC_PW_W+:PC_PW_W] != 0);
    end
  end

  always_ff @(posedge clk) begin
    if (pc_valid) begin
      for (int lane = 0; lane < CPT_LANES; lane++) begin
        weight_sum[lane] <= weight_total[lane];
      end
    end
  end

  // credit shadows
  logic [5:0] quads_held;
  logic [CREDIT_W:0] pq_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr <= '0;
      model_rd <= '0;
      model_held <= '0;
      probe_seen <= '0;
      in_quad <= 1'b0;
      last_mask <= '0;
      quads_held <= '0;
      pq_model <= (CREDIT_W + 1)'(CPT_PQ_DEPTH);
    end else begin
      if (qa_valid) begin
        model_slot[model_wr] <= qa_data[QA_SLOT_LSB+:CPT_SLOT_W];
        model_error[model_wr] <= qa_data[QA_ERR_BIT];
        model_counts[model_wr] <= qa_data[QA_NPROBE_LSB+:COUNT_W*CPT_LANES];
        model_wr <= model_wr + 1'b1;
      end
      if (pc_valid && pc_last) begin
        model_rd <= model_rd + 1'b1;
      end
      model_held <= model_held + (MODEL_PTR_W + 1)'(qa_valid) -
          (MODEL_PTR_W + 1)'(pc_valid && pc_last);
      if (pc_valid) begin
        probe_seen <= pc_last ? 5'd0 : probe_seen + 1'b1;
        in_quad <= !pc_last;
        last_mask <= pc_mask;
      end
      quads_held <= quads_held + 6'(qa_valid) - 6'(qq_credit);
      pq_model   <= pq_model - (CREDIT_W + 1)'(pc_valid) + (CREDIT_W + 1)'(pq_credit);
    end
  end

  // expected frame of the quad at the model head
  wire [COUNT_W*CPT_LANES-1:0] head_counts = model_counts[model_rd];
  wire head_error = model_error[model_rd];
  logic [COUNT_W-1:0] head_nmax;
  logic [CPT_LANES-1:0] head_mask;

  always_comb begin
    head_nmax = 1;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      if (!head_error && head_counts[lane*COUNT_W+:COUNT_W] > head_nmax) begin
        head_nmax = head_counts[lane*COUNT_W+:COUNT_W];
      end
      head_mask[lane] = !head_error && (COUNT_W'(probe_seen) < head_counts[lane*COUNT_W+:COUNT_W]);
    end
  end

  // quad queue
  a_push_not_full :
  assert property (queue_push |-> !queue_full);
  a_pop_not_empty :
  assert property (queue_pop |-> queue_valid);
  a_queue_credit_bound :
  assert property (quads_held <= 6'(CPT_QQ_DEPTH));
  a_queue_credit_owed :
  assert property (qq_credit |-> quads_held != 0);
  a_queue_count :
  assert property (32'(queue_count) <= 32'(CPT_QQ_DEPTH));

  // pass queue credits
  a_pc_credit :
  assert property (pc_valid |-> pq_model != 0);
  a_pq_credit_bound :
  assert property (pq_model <= (CREDIT_W + 1)'(CPT_PQ_DEPTH) && credits <= CREDIT_W'(CPT_PQ_DEPTH));
  a_issue_credit :
  assert property (issue |-> credits != 0);

  // quad framing and probe counts
  a_quad_pending :
  assert property (pc_valid |-> model_held != 0);
  a_first_frames :
  assert property (pc_valid |-> pc_first == !in_quad);
  a_probe_count :
  assert property (pc_valid |-> pc_last == (probe_seen == 5'(head_nmax) - 5'd1));
  a_quad_identity :
  assert property (pc_valid |-> pc_slot == model_slot[model_rd] && pc_error == head_error);
  a_lane_mask :
  assert property (pc_valid |-> pc_mask == head_mask);
  a_mask_shrinks :
  assert property (pc_valid && !pc_first |-> (pc_mask & ~last_mask) == '0);
  a_error_single :
  assert property (pc_valid && pc_error |-> pc_first && pc_last && pc_mask == '0);

  // probe weights of a lane sum to one over its probes
  a_weight_sum :
  assert property (pc_valid && pc_last && !pc_error |-> &weight_one);
  a_weight_active :
  assert property (pc_valid |-> &weight_active);
  a_weight_masked :
  assert property (pc_valid |-> (pc_data[PC_PW_LSB+:CPT_LANES*PC_PW_W] & {
      {PC_PW_W{!pc_mask[3]}}, {PC_PW_W{!pc_mask[2]}}, {PC_PW_W{!pc_mask[1]}}, {PC_PW_W{!pc_mask[0]}}
  }) == 0);

  // latency through an empty queue and no bubble between probe cycles
  a_empty_latency :
  assert property (qa_valid && queue_count == 0 && credits != 0 |->
      ##2 pc_valid && pc_first && pc_slot == $past(
      qa_data[QA_SLOT_LSB+:CPT_SLOT_W], 2
  ));
  a_no_bubble :
  assert property ((queue_valid || (qa_valid && queue_count == 0)) && credits != 0 |->
      ##2 pc_valid);

  c_long_quad :
  cover property (pc_valid && pc_last && !pc_first && probe_seen == 5'd15);
  c_credit_stall :
  cover property (queue_valid && credits == 0);
  c_queue_full :
  cover property (queue_count == QCOUNT_W'(CPT_QQ_DEPTH));
  c_error :
  cover property (pc_valid && pc_error);

  // the queue read and the bypass write use their own last-cycle terms
  a_pop_at_last :
  assert property (queue_pop == (issue && queue_valid && probe_last));
  a_bypass_at_last :
  assert property (bypass_done == (issue && bypass && probe_last));

endmodule

bind cpt_probe cpt_probe_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .qa_valid(qa_valid),
    .qa_data(qa_data),
    .qq_credit(qq_credit),
    .pc_valid(pc_valid),
    .pc_data(pc_data),
    .pq_credit(pq_credit),
    .queue_push(queue_push),
    .queue_pop(queue_pop),
    .queue_valid(queue_valid),
    .queue_full(queue_full),
    .queue_count(queue_count),
    .credits(credits_q),
    .issue(issue),
    .bypass(bypass),
    .probe_last(probe_last),
    .bypass_done(bypass_done)
);
