module cpt_ret_chk #(
    parameter int unsigned RS_W  = 265,
    parameter int unsigned DEPTH = 16
) (
    clk,
    rst_n,
    rs_valid,
    rs_data,
    ret_credit,
    resp_valid,
    resp_ready,
    resp_data,
    resp_tag,
    resp_error,
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head,
    ret_load,
    ret_pop,
    ret_bypass,
    retq_valid,
    ret_load_slot,
    retq_full,
    retq_count
);

  `include "cpt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rs_valid;
  input logic [RS_W-1:0] rs_data;
  input logic ret_credit;
  input logic resp_valid;
  input logic resp_ready;
  input logic [CPT_RESP_DATA_W-1:0] resp_data;
  input logic [CPT_TAG_W-1:0] resp_tag;
  input logic resp_error;
  input logic [CPT_SLOT_W-1:0] tag_rd_slot;
  input logic [CPT_TAG_W-1:0] tag_rd_data;
  input logic slot_free;
  input logic [CPT_SLOT_W-1:0] slot_head;
  input logic ret_load;
  input logic ret_pop;
  input logic ret_bypass;
  input logic retq_valid;
  input logic [CPT_SLOT_W-1:0] ret_load_slot;
  input logic retq_full;
  input logic [$clog2(DEPTH+3)-1:0] retq_count;

  localparam logic [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOT_W'(CPT_SLOTS - 1);
  localparam int unsigned HELD_W = $clog2(DEPTH + 2);
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(DEPTH);

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire handshake = resp_valid && resp_ready;
  wire [CPT_RESP_DATA_W+CPT_TAG_W:0] resp_payload = {resp_data, resp_tag, resp_error};
  wire [CPT_SLOT_W-1:0] slot_head_next = (slot_head == SLOT_LAST) ? '0 : slot_head + 1'b1;

  // reference queue of finished quads
  logic [RS_W-1:0] model_queue[DEPTH+1];
  logic [HELD_W-1:0] model_wr;
  logic [HELD_W-1:0] model_rd;
  logic [HELD_W-1:0] model_held;
  logic [CPT_SLOT_W-1:0] resp_slot;
  logic [RS_W-1:0] model_out;
  logic [CPT_SLOT_W-1:0] rs_slot_q;

  always_ff @(posedge clk) begin
    rs_slot_q <= rs_data[7:0];
  end

  assign model_out = model_queue[model_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr   <= '0;
      model_rd   <= '0;
      model_held <= '0;
      resp_slot  <= '0;
    end else begin
      if (rs_valid) begin
        model_queue[model_wr] <= rs_data;
        model_wr <= (model_wr == HELD_MAX) ? '0 : model_wr + 1'b1;
      end
      if (handshake) begin
        model_rd <= (model_rd == HELD_MAX) ? '0 : model_rd + 1'b1;
      end
      model_held <= model_held + HELD_W'(rs_valid) - HELD_W'(handshake);
      if (ret_load) begin
        resp_slot <= ret_load_slot;
      end
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !resp_valid && !slot_free && !ret_credit);

  // credits bound the queue
  a_no_overflow :
  assert property (rs_valid |-> !retq_full && model_held < HELD_MAX);
  a_held_count :
  assert property (32'(retq_count) + 32'(resp_valid) == 32'(model_held));
  a_not_empty :
  assert property (handshake |-> model_held != 0);
  a_pop_not_empty :
  assert property (ret_pop |-> retq_valid);
  a_bypass_only_empty :
  assert property (ret_bypass |-> retq_count == 0 && !retq_valid);

  // response port
  a_resp_stable :
  assert property (resp_valid && !resp_ready |=> resp_valid && $stable(resp_payload));
  a_resp_payload :
  assert property (handshake |-> resp_error == model_out[8]
      && resp_data == (model_out[8] ? 256'd0 : model_out[9+:256]) && resp_slot == model_out[7:0]);
  a_error_zero :
  assert property (resp_valid && resp_error |-> resp_data == 256'd0);
  a_release :
  assert property (slot_free == handshake && ret_credit == handshake);

  // oldest slot first
  a_load_oldest :
  assert property (ret_load |-> ret_load_slot == (slot_free ? slot_head_next : slot_head));
  a_resp_oldest :
  assert property (resp_valid |-> resp_slot == slot_head);
  a_tag_lookup :
  assert property (ret_load |-> tag_rd_slot == ret_load_slot ##1 resp_tag == $past(tag_rd_data));

  // latency through an empty queue
  a_bypass_latency :
  assert property (rs_valid && retq_count == 0 && (!resp_valid || resp_ready) |=> resp_valid
      && resp_slot == rs_slot_q);

  c_backpressure :
  cover property (resp_valid && !resp_ready ##1 handshake);
  c_full :
  cover property (model_held == HELD_MAX);
  c_streaming :
  cover property (handshake [* 4]);
  c_error :
  cover property (handshake && resp_error);

endmodule

bind cpt_ret cpt_ret_chk #(
    .RS_W (RS_W),
    .DEPTH(CPT_RETQ_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rs_valid(rs_valid),
    .rs_data(rs_data),
    .ret_credit(ret_credit),
    .resp_valid(resp_valid),
    .resp_ready(resp_ready),
    .resp_data(resp_data),
    .resp_tag(resp_tag),
    .resp_error(resp_error),
    .tag_rd_slot(tag_rd_slot),
    .tag_rd_data(tag_rd_data),
    .slot_free(slot_free),
    .slot_head(slot_head),
    .ret_load(ret_load),
    .ret_pop(ret_pop),
    .ret_bypass(ret_bypass),
    .retq_valid(retq_valid),
    .ret_load_slot(ret_load_slot),
    .retq_full(retq_full),
    .retq_count(retq_count)
);
