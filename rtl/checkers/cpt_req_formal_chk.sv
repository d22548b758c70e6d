module cpt_req_formal_chk #(
    parameter int unsigned PUSH_LATENCY = 2
) (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_tag,
    rq_valid,
    rq_slot,
    rq_credit,
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head
);

  `include "cpt_defs.vh"

  localparam int unsigned COUNT_W = CPT_SLOT_W + 1;
  localparam logic [COUNT_W-1:0] SLOTS = COUNT_W'(CPT_SLOTS);
  localparam logic [CPT_SLOT_W-1:0] LAST = CPT_SLOT_W'(CPT_SLOTS - 1);
  localparam int unsigned STAMPS = 4;

  input logic clk;
  input logic rst_n;
  input logic req_valid;
  input logic req_ready;
  input logic [CPT_TAG_W-1:0] req_tag;
  input logic rq_valid;
  input logic [CPT_SLOT_W-1:0] rq_slot;
  input logic rq_credit;
  input logic [CPT_SLOT_W-1:0] tag_rd_slot;
  input logic [CPT_TAG_W-1:0] tag_rd_data;
  input logic slot_free;
  input logic [CPT_SLOT_W-1:0] slot_head;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire accept = req_valid && req_ready;

  function automatic logic [CPT_SLOT_W-1:0] slot_next(input logic [CPT_SLOT_W-1:0] slot);
    return (slot == LAST) ? '0 : slot + 1'b1;
  endfunction

  // slots held, requests not yet pushed and quads held by the request queue, the oldest slot,
  // the next slot to allocate and to push, and the tag accepted into each slot
  logic [COUNT_W-1:0] open_count;
  logic [COUNT_W-1:0] unpushed;
  logic [COUNT_W-1:0] rq_held;
  logic [CPT_SLOT_W-1:0] head;
  logic [CPT_SLOT_W-1:0] alloc_ptr;
  logic [CPT_SLOT_W-1:0] push_ptr;
  logic [CPT_TAG_W-1:0] slot_tag[CPT_SLOTS];

  // cycle of acceptance of each request not yet pushed, oldest first
  logic [31:0] cycle;
  logic [31:0] stamp[STAMPS];
  logic [1:0] stamp_wr;
  logic [1:0] stamp_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
      unpushed <= '0;
      rq_held <= '0;
      head <= '0;
      alloc_ptr <= '0;
      push_ptr <= '0;
      cycle <= '0;
      stamp_wr <= '0;
      stamp_rd <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      open_count <= open_count + COUNT_W'(accept) - COUNT_W'(slot_free);
      unpushed <= unpushed + COUNT_W'(accept) - COUNT_W'(rq_valid);
      rq_held <= rq_held + COUNT_W'(rq_valid) - COUNT_W'(rq_credit);
      if (slot_free) begin
        head <= slot_next(head);
      end
      if (accept) begin
        alloc_ptr <= slot_next(alloc_ptr);
        stamp_wr <= stamp_wr + 1'b1;
      end
      if (rq_valid) begin
        push_ptr <= slot_next(push_ptr);
        stamp_rd <= stamp_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && accept) begin
      slot_tag[alloc_ptr] <= req_tag;
      stamp[stamp_wr] <= cycle;
    end
  end

  // the slot read by cpt_ret is held
  logic [COUNT_W-1:0] read_offset;
  assign read_offset = (tag_rd_slot >= head) ? COUNT_W'(tag_rd_slot - head) : COUNT_W'(tag_rd_slot) + SLOTS - COUNT_W'(head);
  wire read_held = (tag_rd_slot <= LAST) && (read_offset < open_count);

  // a request is taken only with a free slot and a request queue credit
  a_accept_slot :
  assert property (accept |-> open_count < SLOTS);
  a_accept_queue_room :
  assert property (accept |-> rq_held + unpushed < COUNT_W'(CPT_RQ_DEPTH));

  // every accepted request is pushed once, in request order, on the slot after the one before
  // it, within PUSH_LATENCY cycles of its handshake
  a_push_accepted :
  assert property (rq_valid |-> unpushed != '0);
  a_push_order :
  assert property (rq_valid |-> rq_slot == push_ptr);
  a_push_latency :
  assert property (unpushed != '0 |-> cycle - stamp[stamp_rd] <= 32'(PUSH_LATENCY));

  // the oldest slot is offered to cpt_ret, and a held slot reads the tag of its own request
  a_head_oldest :
  assert property (slot_head == head);
  a_tag_held :
  assert property (read_held |-> tag_rd_data == slot_tag[tag_rd_slot]);

  c_slot_wrap :
  cover property (accept && alloc_ptr == LAST);

endmodule

bind cpt_req cpt_req_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_tag(req_tag),
    .rq_valid(rq_valid),
    .rq_slot(rq_data[QR_SLOT_LSB+:CPT_SLOT_W]),
    .rq_credit(rq_credit),
    .tag_rd_slot(tag_rd_slot),
    .tag_rd_data(tag_rd_data),
    .slot_free(slot_free),
    .slot_head(slot_head)
);
