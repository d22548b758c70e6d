module cpt_desc_cache_formal_chk #(
    parameter int unsigned BEATS = 2
) (
    clk,
    rst_n,
    a_index,
    b_load,
    b_commit,
    b_hit,
    b_can,
    b_slot,
    h_issue,
    h_hit,
    h_slot,
    h_ready,
    rd_valid,
    rd_slot,
    rd_index,
    rd_take,
    beat_valid,
    beat_slot,
    beat_last
);

  `include "cpt_defs.vh"

  localparam int unsigned INDEX_W = CPT_TEXIDX_W;
  localparam int unsigned SLOTS = CPT_DESC_SLOTS;
  localparam int unsigned SLOT_W = CPT_DESC_SLOT_W;
  localparam int unsigned SEQ_W = SLOT_W + 2;

  input logic clk;
  input logic rst_n;
  input logic [INDEX_W-1:0] a_index;
  input logic b_load;
  input logic b_commit;
  input logic b_hit;
  input logic b_can;
  input logic [SLOT_W-1:0] b_slot;
  input logic h_issue;
  input logic h_hit;
  input logic [SLOT_W-1:0] h_slot;
  input logic h_ready;
  input logic rd_valid;
  input logic [SLOT_W-1:0] rd_slot;
  input logic [INDEX_W-1:0] rd_index;
  input logic rd_take;
  input logic beat_valid;
  input logic [SLOT_W-1:0] beat_slot;
  input logic beat_last;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire alloc = b_commit && !b_hit;

  // slots as allocated, read and answered
  logic [SLOTS-1:0] sh_alloc;
  logic [SLOTS-1:0] sh_taken;
  logic [SLOTS-1:0] sh_flight;
  logic [SLOTS-1:0] sh_done;
  logic [SLOTS-1:0] sh_second;
  logic [INDEX_W-1:0] sh_index[SLOTS];
  logic [SEQ_W-1:0] sh_seq[SLOTS];
  logic [INDEX_W-1:0] b_index;
  logic b_full;
  logic [SEQ_W-1:0] alloc_seq;
  logic [SEQ_W-1:0] take_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_alloc <= '0;
      sh_taken <= '0;
      sh_flight <= '0;
      sh_done <= '0;
      sh_second <= '0;
      alloc_seq <= '0;
      take_seq <= '0;
      b_full <= 1'b0;
    end else begin
      if (b_load) begin
        b_full <= 1'b1;
      end else if (b_commit) begin
        b_full <= 1'b0;
      end
      if (beat_valid) begin
        sh_second[beat_slot] <= !beat_last;
        if (beat_last) begin
          sh_flight[beat_slot] <= 1'b0;
          sh_done[beat_slot] <= 1'b1;
        end
      end
      if (h_issue && !h_hit) begin
        sh_alloc[h_slot] <= 1'b0;
      end
      if (rd_take) begin
        sh_taken[rd_slot] <= 1'b1;
        sh_flight[rd_slot] <= 1'b1;
        take_seq <= take_seq + 1'b1;
      end
      if (alloc) begin
        sh_alloc[b_slot] <= 1'b1;
        sh_taken[b_slot] <= 1'b0;
        sh_done[b_slot] <= 1'b0;
        alloc_seq <= alloc_seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_index <= a_index;
    end
    if (alloc) begin
      sh_index[b_slot] <= b_index;
      sh_seq[b_slot] <= alloc_seq;
    end
  end

  wire [SEQ_W-1:0] waiting = alloc_seq - take_seq;

  // what cpt_desc and memory must keep to
  a_commit_can :
  assert property (b_commit |-> b_full && b_can);
  a_take_offered :
  assert property (rd_take |-> rd_valid);
  a_issue_ready :
  assert property (h_issue |-> h_ready);
  a_issue_own_slot :
  assert property (h_issue && !h_hit |-> sh_alloc[h_slot]);
  a_beat_in_flight :
  assert property (beat_valid |-> sh_flight[beat_slot]);
  a_beat_count :
  assert property (beat_valid |-> beat_last == (BEATS == 1 || sh_second[beat_slot]));

  // a new read gets a slot with nothing left of its last use
  a_alloc_slot_free :
  assert property (alloc |-> !sh_alloc[b_slot] && !sh_flight[b_slot]);

  // each allocated slot is read once, in allocation order, for its own index, and never
  // while a read of it is in flight
  a_read_offered :
  assert property (rd_valid == (waiting != '0));
  a_read_once :
  assert property (rd_valid |-> sh_alloc[rd_slot] && !sh_taken[rd_slot] && !sh_flight[rd_slot]);
  a_read_order :
  assert property (rd_valid |-> sh_seq[rd_slot] == take_seq);
  a_read_index :
  assert property (rd_valid |-> rd_index == sh_index[rd_slot]);

  // the head sees a missed descriptor only after its read has finished
  a_head_after_read :
  assert property (h_issue && !h_hit |-> sh_done[h_slot]);

endmodule

bind cpt_desc_cache cpt_desc_cache_formal_chk #(
    .BEATS(BEATS)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .a_index(a_index),
    .b_load(b_load),
    .b_commit(b_commit),
    .b_hit(b_hit),
    .b_can(b_can),
    .b_slot(b_slot),
    .h_issue(h_issue),
    .h_hit(h_hit),
    .h_slot(h_slot),
    .h_ready(h_ready),
    .rd_valid(rd_valid),
    .rd_slot(rd_slot),
    .rd_index(rd_index),
    .rd_take(rd_take),
    .beat_valid(beat_valid),
    .beat_slot(beat_slot),
    .beat_last(beat_last)
);
