// the descriptor rams are black boxes: their read data is free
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

module cpt_desc_cache_formal #(
    parameter BEATS = 2
) (
    clk,
    rst_n,
    a_index,
    b_load,
    b_commit,
    inv,
    h_issue,
    h_hit,
    h_entry,
    h_slot,
    rd_take,
    beat_valid,
    beat_slot,
    beat_last,
    beat_err
);

  // small size: four read slots, four entries, 2-bit indices and beats
  localparam INDEX_W = 2;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam BEAT_W = 2;
  localparam SEQ_W = SLOT_W + 2;

  input clk;
  input rst_n;
  input [INDEX_W-1:0] a_index;
  input b_load;
  input b_commit;
  input inv;
  input h_issue;
  input h_hit;
  input [ENTRY_W-1:0] h_entry;
  input [SLOT_W-1:0] h_slot;
  input rd_take;
  input beat_valid;
  input [SLOT_W-1:0] beat_slot;
  input beat_last;
  input beat_err;

  wire b_hit;
  wire b_can;
  wire [ENTRY_W-1:0] b_entry;
  wire [SLOT_W-1:0] b_slot;
  wire h_ready;
  wire rd_valid;
  wire [SLOT_W-1:0] rd_slot;
  wire [INDEX_W-1:0] rd_index;

  cpt_desc_cache #(
      .DESC_W (BEATS * BEAT_W),
      .BEATS  (BEATS),
      .INDEX_W(INDEX_W),
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .BEAT_W (BEAT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .a_index(a_index),
      .b_load(b_load),
      .b_commit(b_commit),
      .b_hit(b_hit),
      .b_can(b_can),
      .b_entry(b_entry),
      .b_slot(b_slot),
      .inv(inv),
      .h_issue(h_issue),
      .h_hit(h_hit),
      .h_entry(h_entry),
      .h_slot(h_slot),
      .h_ready(h_ready),
      .desc(),
      .read_err(),
      .rd_valid(rd_valid),
      .rd_slot(rd_slot),
      .rd_index(rd_index),
      .rd_take(rd_take),
      .beat_valid(beat_valid),
      .beat_slot(beat_slot),
      .beat_data({BEAT_W{1'b0}}),
      .beat_last(beat_last),
      .beat_err(beat_err),
      .err_read()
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

  wire alloc = b_commit && !b_hit;

  // every slot shadowed: allocated, its read taken, in flight, finished, index, order
  reg [SLOTS-1:0] sh_alloc_q;
  reg [SLOTS-1:0] sh_taken_q;
  reg [SLOTS-1:0] sh_flight_q;
  reg [SLOTS-1:0] sh_done_q;
  reg [SLOTS-1:0] sh_second_q;
  reg [SLOTS*INDEX_W-1:0] sh_index_q;
  reg [SLOTS*SEQ_W-1:0] sh_seq_q;
  reg [INDEX_W-1:0] b_index_q;
  reg b_full_q;
  reg [SEQ_W-1:0] alloc_seq_q;
  reg [SEQ_W-1:0] take_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_alloc_q <= {SLOTS{1'b0}};
      sh_taken_q <= {SLOTS{1'b0}};
      sh_flight_q <= {SLOTS{1'b0}};
      sh_done_q <= {SLOTS{1'b0}};
      sh_second_q <= {SLOTS{1'b0}};
      alloc_seq_q <= {SEQ_W{1'b0}};
      take_seq_q <= {SEQ_W{1'b0}};
      b_full_q <= 1'b0;
    end else begin
      if (b_load) begin
        b_full_q <= 1'b1;
      end else if (b_commit) begin
        b_full_q <= 1'b0;
      end
      if (beat_valid) begin
        sh_second_q[beat_slot] <= !beat_last;
        if (beat_last) begin
          sh_flight_q[beat_slot] <= 1'b0;
          sh_done_q[beat_slot] <= 1'b1;
        end
      end
      if (h_issue && !h_hit) begin
        sh_alloc_q[h_slot] <= 1'b0;
      end
      if (rd_take) begin
        sh_taken_q[rd_slot] <= 1'b1;
        sh_flight_q[rd_slot] <= 1'b1;
        take_seq_q <= take_seq_q + 1'b1;
      end
      if (alloc) begin
        sh_alloc_q[b_slot] <= 1'b1;
        sh_taken_q[b_slot] <= 1'b0;
        sh_done_q[b_slot] <= 1'b0;
        alloc_seq_q <= alloc_seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_index_q <= a_index;
    end
    if (alloc) begin
      sh_index_q[b_slot*INDEX_W+:INDEX_W] <= b_index_q;
      sh_seq_q[b_slot*SEQ_W+:SEQ_W] <= alloc_seq_q;
    end
  end

  // cpt_desc commits only a loaded quad and only when the look-ahead can, takes only an offered read, and issues
  // a head only when it is ready, a missed one on the slot allocated to it. memory answers
  // a taken read with BEATS beats
  always @(*) begin
    if (rst_n) begin
      assume (!b_commit || (b_full_q && b_can));
      assume (!rd_take || rd_valid);
      assume (!h_issue || h_ready);
      assume (!(h_issue && !h_hit) || sh_alloc_q[h_slot]);
      if (beat_valid) begin
        assume (sh_flight_q[beat_slot]);
        assume (beat_last == ((BEATS == 1) || sh_second_q[beat_slot]));
      end
    end
  end

  wire [SEQ_W-1:0] waiting = alloc_seq_q - take_seq_q;

  always @(*) begin : properties
    if (rst_n) begin
      // a new read gets a slot with nothing left of its last use
      if (alloc) begin
        assert (!sh_alloc_q[b_slot] && !sh_flight_q[b_slot]);
      end

      // each allocated slot is read once, in allocation order, for its own index, and
      // never while a read of it is in flight
      assert (rd_valid == (waiting != {SEQ_W{1'b0}}));
      if (rd_valid) begin
        assert (sh_alloc_q[rd_slot] && !sh_taken_q[rd_slot] && !sh_flight_q[rd_slot]);
        assert (sh_seq_q[rd_slot*SEQ_W+:SEQ_W] == take_seq_q);
        assert (rd_index == sh_index_q[rd_slot*INDEX_W+:INDEX_W]);
      end

      // the head sees a missed descriptor only after its read has finished
      if (h_issue && !h_hit) begin
        assert (sh_done_q[h_slot]);
      end

      cover (sh_flight_q == {SLOTS{1'b1}});
      cover (rd_take && (waiting == SLOTS));
      cover (alloc && sh_taken_q[b_slot]);
      cover (b_commit && b_hit);
      cover (h_issue && !h_hit);
    end
  end

`ifdef DESC_INDUCTION
  // induction invariants: the read queue holds exactly the allocated slots not yet read,
  // in allocation order, and the slot flags follow the shadow
  wire [SLOT_W-1:0] queue_head = u_dut.queue_head_q;
  wire [SLOT_W-1:0] queue_tail = u_dut.queue_tail_q;
  wire [SLOT_W:0] queue_count = u_dut.queue_count_q;
  wire [SLOTS-1:0] slot_busy = u_dut.slot_busy_q;
  wire [SLOTS-1:0] slot_done = u_dut.slot_done_q;
  wire [SLOTS*SLOT_W-1:0] queue_flat;
  wire [SLOTS*INDEX_W-1:0] index_flat;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_flat
      assign queue_flat[g*SLOT_W+:SLOT_W] = u_dut.queue_q[g];
      assign index_flat[g*INDEX_W+:INDEX_W] = u_dut.slot_index_q[g];
    end
  endgenerate

  always @(*) begin : invariants
    integer i;
    integer p;
    reg [SLOT_W-1:0] offset;
    reg [SEQ_W-1:0] ahead;
    if (rst_n) begin
      assert ({{(SEQ_W - SLOT_W - 1) {1'b0}}, queue_count} == waiting);
      assert (queue_count <= SLOTS);
      assert (queue_tail == queue_head + queue_count[SLOT_W-1:0]);
      assert (slot_busy == sh_alloc_q);
      assert (slot_done == sh_done_q);
      assert (!b_full_q || (u_dut.b_index_q == b_index_q));
      for (i = 0; i < SLOTS; i = i + 1) begin
        ahead = sh_seq_q[i*SEQ_W+:SEQ_W] - take_seq_q;
        if (sh_alloc_q[i] && !sh_taken_q[i]) begin
          assert (ahead < waiting);
          assert (index_flat[i*INDEX_W+:INDEX_W] == sh_index_q[i*INDEX_W+:INDEX_W]);
        end
        for (p = 0; p < SLOTS; p = p + 1) begin
          offset = p[SLOT_W-1:0] - queue_head;
          if (sh_alloc_q[i] && !sh_taken_q[i] && (ahead == {{(SEQ_W - SLOT_W) {1'b0}}, offset})) begin
            assert (queue_flat[p*SLOT_W+:SLOT_W] == i[SLOT_W-1:0]);
          end
          if ((offset < queue_count) && (queue_flat[p*SLOT_W+:SLOT_W] == i[SLOT_W-1:0])) begin
            assert (sh_alloc_q[i] && !sh_taken_q[i]);
            assert (ahead == {{(SEQ_W - SLOT_W) {1'b0}}, offset});
          end
        end
        assert (!sh_flight_q[i] || (sh_alloc_q[i] && sh_taken_q[i] && !sh_done_q[i]));
        assert (!sh_done_q[i] || (sh_taken_q[i] && !sh_flight_q[i]));
        assert (!sh_second_q[i] || (sh_flight_q[i] && (BEATS == 2)));
      end
    end
  end
`endif

endmodule
