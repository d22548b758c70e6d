module cpt_top_formal_chk #(
    parameter int unsigned RESPONSE_BOUND = 16384
) (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_tag,
    resp_valid,
    resp_ready,
    resp_tag
);

  `include "cpt_defs.vh"

  localparam int unsigned OPEN_W = CPT_SLOT_W + 1;
  localparam logic [OPEN_W-1:0] SLOTS = OPEN_W'(CPT_SLOTS);
  localparam logic [CPT_SLOT_W-1:0] LAST = CPT_SLOT_W'(CPT_SLOTS - 1);

  input logic clk;
  input logic rst_n;
  input logic req_valid;
  input logic req_ready;
  input logic [CPT_TAG_W-1:0] req_tag;
  input logic resp_valid;
  input logic resp_ready;
  input logic [CPT_TAG_W-1:0] resp_tag;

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
  wire handshake = resp_valid && resp_ready;

  // accepted requests not yet answered, oldest first, each stamped with the count of cycles
  // with resp_ready high up to its acceptance
  logic [CPT_TAG_W-1:0] open_tag[CPT_SLOTS];
  logic [31:0] open_stamp[CPT_SLOTS];
  logic [CPT_SLOT_W-1:0] open_wr;
  logic [CPT_SLOT_W-1:0] open_rd;
  logic [OPEN_W-1:0] open_count;
  logic [31:0] ready_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_wr <= '0;
      open_rd <= '0;
      open_count <= '0;
      ready_count <= '0;
    end else begin
      ready_count <= ready_count + 32'(resp_ready);
      if (accept) begin
        open_wr <= (open_wr == LAST) ? '0 : open_wr + 1'b1;
      end
      if (handshake) begin
        open_rd <= (open_rd == LAST) ? '0 : open_rd + 1'b1;
      end
      open_count <= open_count + OPEN_W'(accept) - OPEN_W'(handshake);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && accept) begin
      open_tag[open_wr]   <= req_tag;
      open_stamp[open_wr] <= ready_count;
    end
  end

  // a request is accepted only while a quad slot is free
  a_accept_slot_free :
  assert property (accept |-> open_count < SLOTS);

  // every response answers an accepted request, the oldest one, with its own tag
  a_response_open :
  assert property (resp_valid |-> open_count != '0);
  a_response_order :
  assert property (handshake |-> resp_tag == open_tag[open_rd]);

  // the oldest request is answered within RESPONSE_BOUND cycles with resp_ready high, counted
  // from its acceptance. the bound only guards against a hang, because the testbench memory has
  // no latency bound that a proof could use
  a_response_progress :
  assert property (open_count != '0 |-> ready_count - open_stamp[open_rd] < 32'(RESPONSE_BOUND));

  c_slots_full :
  cover property (open_count == SLOTS);
  c_response_while_full :
  cover property (handshake && open_count == SLOTS);

endmodule

bind cpt_top cpt_top_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_tag(req_tag),
    .resp_valid(resp_valid),
    .resp_ready(resp_ready),
    .resp_tag(resp_tag)
);
