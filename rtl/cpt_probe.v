module cpt_probe (
    clk,
    rst_n,
    // quad queue write
    qa_valid,
    qa_data,
    qq_credit,
    // to cpt_addr
    pc_valid,
    pc_data,
    pq_credit
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // quad queue write
  input qa_valid;
  input [QA_W-1:0] qa_data;
  output qq_credit;
  // to cpt_addr
  output pc_valid;
  output [PC_W-1:0] pc_data;
  input pq_credit;

  localparam FP32_W = 32;
  localparam LANE_VEC_W = CPT_LANES * FP32_W;
  localparam INDEX_W = 4;
  localparam COUNT_W = QA_NPROBE_W;
  localparam OFFSET_W = 4;
  localparam COLUMN_W = 4;
  localparam CREDIT_W = $clog2(CPT_PQ_DEPTH + 1);
  localparam QCOUNT_W = $clog2(CPT_QQ_DEPTH + 3);
  localparam [CREDIT_W-1:0] PQ_CREDITS = CPT_PQ_DEPTH;
  localparam [COUNT_W-1:0] ONE_PROBE = 1;
  localparam HEAD_W = PC_U_LSB;
  localparam TAIL_LSB = PC_LAYER_LSB;
  localparam TAIL_W = PC_W - PC_LAYER_LSB;

  // quad queue
  wire queue_push;
  wire queue_pop;
  wire queue_valid;
  wire [QA_W-1:0] queue_data;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QCOUNT_W-1:0] queue_count;

  cpt_fifo_ram #(
      .DEPTH(CPT_QQ_DEPTH),
      .WIDTH(QA_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(qa_data),
      .pop(queue_pop),
      .out_valid(queue_valid),
      .out_data(queue_data),
      .full(queue_full),
      .count(queue_count)
  );

  // source quad, the arriving one when the queue is empty
  reg [INDEX_W-1:0] seq_index_q;
  wire bypass = !queue_valid && (queue_count == {QCOUNT_W{1'b0}}) && qa_valid;
  wire source_valid = queue_valid || bypass;
  wire [QA_W-1:0] source = queue_valid ? queue_data : qa_data;
  wire [INDEX_W-1:0] probe_index = queue_valid ? seq_index_q : {INDEX_W{1'b0}};
  wire source_error = source[QA_ERR_BIT];

  // probe cycles of the quad
  reg [COUNT_W-1:0] nmax;
  integer lane_index;

  always @(*) begin
    nmax = ONE_PROBE;
    for (lane_index = 0; lane_index < CPT_LANES; lane_index = lane_index + 1) begin
      if (!source_error && (source[QA_NPROBE_LSB+lane_index*COUNT_W+:COUNT_W] > nmax)) begin
        nmax = source[QA_NPROBE_LSB+lane_index*COUNT_W+:COUNT_W];
      end
    end
  end

  wire probe_first = (probe_index == {INDEX_W{1'b0}});
  wire probe_last = ({1'b0, probe_index} == (nmax - ONE_PROBE));

  // the queue read and the bypass write get their own last-cycle terms, from the queue
  // head alone and from the arriving quad alone, so that the arriving quad's fields do
  // not reach the queue's read and write enables through the source select
  // the head's index never passes its last cycle, so the last cycle is the one after
  // which no lane has a probe left
  wire [COUNT_W-1:0] head_next = {1'b0, seq_index_q} + ONE_PROBE;
  reg head_last;
  reg arrival_single;
  integer head_lane;

  always @(*) begin
    head_last = 1'b1;
    arrival_single = 1'b1;
    for (head_lane = 0; head_lane < CPT_LANES; head_lane = head_lane + 1) begin
      if (queue_data[QA_NPROBE_LSB+head_lane*COUNT_W+:COUNT_W] > head_next) begin
        head_last = queue_data[QA_ERR_BIT];
      end
      if (qa_data[QA_NPROBE_LSB+head_lane*COUNT_W+:COUNT_W] > ONE_PROBE) begin
        arrival_single = qa_data[QA_ERR_BIT];
      end
    end
  end

  // sequencing and credits
  reg [CREDIT_W-1:0] credits_q;
  reg qq_credit_q;
  // the pass-queue credit is taken at issue, a cycle ahead of pc_valid
  wire issue = source_valid && (credits_q != {CREDIT_W{1'b0}});
  // a one-cycle quad issued straight from the input is never written, but still returns
  // its quad-queue credit
  wire bypass_done = issue && bypass && arrival_single;

  assign queue_pop  = issue && queue_valid && head_last;
  assign queue_push = qa_valid && !bypass_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_index_q <= {INDEX_W{1'b0}};
      credits_q   <= PQ_CREDITS;
      qq_credit_q <= 1'b0;
    end else begin
      if (issue) begin
        seq_index_q <= probe_last ? {INDEX_W{1'b0}} : probe_index + 1'b1;
      end
      credits_q <= credits_q - {{(CREDIT_W - 1) {1'b0}}, issue} +
          {{(CREDIT_W - 1) {1'b0}}, pq_credit};
      qq_credit_q <= queue_pop || bypass_done;
    end
  end

  assign qq_credit = qq_credit_q;

  // per-lane probe offsets, masks and weights
  wire [CPT_LANES-1:0] lane_active;
  wire [PC_PW_W-1:0] lane_weight[0:CPT_LANES-1];
  wire [CPT_LANES-1:0] lane_sign;
  wire [OFFSET_W-1:0] lane_mag[0:CPT_LANES-1];
  wire [FP32_W-1:0] pos_u[0:CPT_LANES-1];
  wire [FP32_W-1:0] pos_v[0:CPT_LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      wire [COUNT_W-1:0] count = source[QA_NPROBE_LSB+lane*COUNT_W+:COUNT_W];
      // n = 2i - (N - 1), from -(N - 1) up to N - 1 in steps of two
      wire [COUNT_W-1:0] twice_index = {probe_index, 1'b0};
      wire [COUNT_W-1:0] count_less_one = count - ONE_PROBE;
      wire offset_negative = twice_index < count_less_one;
      wire [COUNT_W-1:0] offset_abs = offset_negative ? count_less_one - twice_index :
          twice_index - count_less_one;
      wire [COLUMN_W-1:0] column = offset_abs[COLUMN_W:1] + {3'b0, offset_abs[0]};
      wire [PC_PW_W-1:0] table_weight;

      assign lane_active[lane] = !source_error && ({1'b0, probe_index} < count);
      assign lane_sign[lane] = lane_active[lane] && offset_negative;
      assign lane_mag[lane] = lane_active[lane] ? offset_abs[OFFSET_W-1:0] : {OFFSET_W{1'b0}};
      assign lane_weight[lane] = lane_active[lane] ? table_weight : {PC_PW_W{1'b0}};

      cpt_probe_weight u_weight (
          .row(source[QA_WROW_LSB+lane*QA_WROW_W+:QA_WROW_W]),
          .column(column),
          .weight(table_weight)
      );

      cpt_probe_pos u_pos_u (
          .clk(clk),
          .load(issue),
          .centre(source[QA_U_LSB+lane*FP32_W+:FP32_W]),
          .step(source[QA_STEPU_LSB+lane*FP32_W+:FP32_W]),
          .offset_sign(lane_sign[lane]),
          .offset_mag(lane_mag[lane]),
          .position(pos_u[lane])
      );

      cpt_probe_pos u_pos_v (
          .clk(clk),
          .load(issue),
          .centre(source[QA_V_LSB+lane*FP32_W+:FP32_W]),
          .step(source[QA_STEPV_LSB+lane*FP32_W+:FP32_W]),
          .offset_sign(lane_sign[lane]),
          .offset_mag(lane_mag[lane]),
          .position(pos_v[lane])
      );
    end
  endgenerate

  // probe cycle fields other than the positions
  wire [HEAD_W-1:0] issue_head;
  wire [TAIL_W-1:0] issue_tail;

  assign issue_head[PC_SLOT_LSB+:CPT_SLOT_W] = source[QA_SLOT_LSB+:CPT_SLOT_W];
  assign issue_head[PC_ERR_BIT] = source_error;
  assign issue_head[PC_FIRST_BIT] = probe_first;
  assign issue_head[PC_LAST_BIT] = probe_last;
  assign issue_head[PC_LMASK_LSB+:CPT_LANES] = lane_active;
  assign issue_tail[PC_LAYER_LSB-TAIL_LSB+:CPT_LANES*PC_LAYER_W] =
      source[QA_LAYER_LSB+:CPT_LANES*QA_LAYER_W];
  assign issue_tail[PC_FACE_LSB-TAIL_LSB+:CPT_LANES*PC_FACE_W] =
      source[QA_FACE_LSB+:CPT_LANES*QA_FACE_W];
  assign issue_tail[PC_LEVEL_LSB-TAIL_LSB+:CPT_LANES*PC_LEVEL_W] =
      source[QA_LEVEL_LSB+:CPT_LANES*QA_LEVEL_W];
  assign issue_tail[PC_LFRAC_LSB-TAIL_LSB+:CPT_LANES*PC_LFRAC_W] =
      source[QA_LFRAC_LSB+:CPT_LANES*QA_LFRAC_W];
  assign issue_tail[PC_REF_LSB-TAIL_LSB+:LANE_VEC_W] = source[QA_REF_LSB+:LANE_VEC_W];
  assign issue_tail[PC_TCTX_LSB-TAIL_LSB+:TC_W] = source[QA_TCTX_LSB+:TC_W];
  assign issue_tail[PC_SCTX_LSB-TAIL_LSB+:SC_W] = source[QA_SCTX_LSB+:SC_W];

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_weight
      assign issue_tail[PC_PW_LSB-TAIL_LSB+lane*PC_PW_W+:PC_PW_W] = lane_weight[lane];
    end
  endgenerate

  // issue stage, positions are added in the next cycle
  reg issue_valid_q;
  reg [HEAD_W-1:0] issue_head_q;
  reg [TAIL_W-1:0] issue_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issue_head_q <= issue_head;
      issue_tail_q <= issue_tail;
    end
  end

  // output register
  wire [PC_W-1:0] pc_next;
  reg pc_valid_q;
  reg [PC_W-1:0] pc_data_q;

  assign pc_next[HEAD_W-1:0] = issue_head_q;
  assign pc_next[TAIL_LSB+:TAIL_W] = issue_tail_q;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_pos
      assign pc_next[PC_U_LSB+lane*FP32_W+:FP32_W] = pos_u[lane];
      assign pc_next[PC_V_LSB+lane*FP32_W+:FP32_W] = pos_v[lane];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_valid_q <= 1'b0;
    end else begin
      pc_valid_q <= issue_valid_q;
    end
  end

  always @(posedge clk) begin
    if (issue_valid_q) begin
      pc_data_q <= pc_next;
    end
  end

  assign pc_valid = pc_valid_q;
  assign pc_data  = pc_data_q;

endmodule
