module cpt_ret_formal_chk #(
    parameter int unsigned DEPTH = 16
) (
    clk,
    rst_n,
    rs_valid,
    rs_entry,
    ret_credit,
    resp_valid,
    resp_ready,
    resp_error,
    slot_free,
    slot_head,
    ret_load,
    ret_load_slot
);

  `include "cpt_defs.vh"

  localparam int unsigned HELD_W = $clog2(DEPTH + 2);
  localparam int unsigned ENTRY_W = CPT_SLOT_W + 1;
  localparam logic [HELD_W-1:0] HELD_LAST = HELD_W'(DEPTH);
  localparam logic [HELD_W-1:0] CREDITS = HELD_W'(DEPTH);

  input logic clk;
  input logic rst_n;
  input logic rs_valid;
  input logic [CPT_SLOT_W:0] rs_entry;
  input logic ret_credit;
  input logic resp_valid;
  input logic resp_ready;
  input logic resp_error;
  input logic slot_free;
  input logic [CPT_SLOT_W-1:0] slot_head;
  input logic ret_load;
  input logic [CPT_SLOT_W-1:0] ret_load_slot;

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
  wire [CPT_SLOT_W-1:0] rs_slot = rs_entry[CPT_SLOT_W-1:0];

  // finished quads in finish order, and the slots they hold
  logic [ENTRY_W-1:0] model_queue[DEPTH+1];
  logic [HELD_W-1:0] model_wr;
  logic [HELD_W-1:0] model_rd;
  logic [HELD_W-1:0] held;
  logic [CPT_SLOTS-1:0] slot_held;
  logic [CPT_SLOT_W-1:0] resp_slot;
  // cycles with resp_ready high, stamped on each quad after the cycle it finishes
  logic [15:0] ready_count;
  logic [15:0] model_stamp[DEPTH+1];
  // quads still held ahead of each quad after the cycle it finishes
  logic [HELD_W-1:0] model_ahead[DEPTH+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr  <= '0;
      model_rd  <= '0;
      held      <= '0;
      slot_held <= '0;
      resp_slot <= '0;
      ready_count <= '0;
    end else begin
      ready_count <= ready_count + 16'(resp_ready);
      if (rs_valid) begin
        model_wr <= (model_wr == HELD_LAST) ? '0 : model_wr + 1'b1;
      end
      if (handshake) begin
        model_rd <= (model_rd == HELD_LAST) ? '0 : model_rd + 1'b1;
        slot_held[resp_slot] <= 1'b0;
      end
      if (rs_valid) begin
        slot_held[rs_slot] <= 1'b1;
      end
      held <= held + HELD_W'(rs_valid) - HELD_W'(handshake);
      if (ret_load) begin
        resp_slot <= ret_load_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && rs_valid) begin
      model_queue[model_wr] <= rs_entry;
      model_stamp[model_wr] <= ready_count + 16'(resp_ready);
      model_ahead[model_wr] <= held - HELD_W'(handshake);
    end
  end

  // the back end finishes a quad only with a return credit
  a_finish_with_credit :
  assert property (rs_valid |-> held < CREDITS);

  // oldest allocated slot first
  a_oldest_first :
  assert property (handshake |-> resp_slot == slot_head);

  // a finished quad is offered until taken, and nothing else is
  a_offered_while_held :
  assert property (resp_valid == (held != '0));

  // quads leave in finish order, each slot once per finish, with its own error flag
  a_finish_order :
  assert property (handshake |-> {resp_error, resp_slot} == model_queue[model_rd]);
  a_slot_finished_once :
  assert property (rs_valid |-> !slot_held[rs_slot]);
  a_slot_responds_once :
  assert property (handshake |-> slot_held[resp_slot]);

  // progress: the oldest quad leaves by its 16th cycle with resp_ready high
  a_leave_within_ready :
  assert property (held != '0 |-> 16'(ready_count - model_stamp[model_rd]) < 16'(DEPTH));

  // latency: the oldest quad leaves in exactly the (k + 1)-th cycle with resp_ready high after
  // its finish cycle, k being the quads ahead of it then, and behind an empty return path a
  // quad is offered in the cycle after it finishes
  a_leave_exact_ready :
  assert property (held != '0 && resp_ready |-> handshake &&
                   16'(ready_count + 16'd1 - model_stamp[model_rd]) ==
                   16'(model_ahead[model_rd]) + 16'd1);
  a_empty_next_cycle :
  assert property (rs_valid && held == HELD_W'(handshake) |=>
                   resp_valid && {resp_error, resp_slot} == $past(rs_entry));

  // one release and one credit per response
  a_release_once :
  assert property (slot_free == handshake && ret_credit == handshake);

  c_held_full :
  cover property (held == CREDITS);
  c_error_response :
  cover property (handshake && resp_error);

endmodule

bind cpt_ret cpt_ret_formal_chk #(
    .DEPTH(CPT_RETQ_DEPTH)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rs_valid(rs_valid),
    .rs_entry({rs_data[RS_ERR_BIT], rs_data[RS_SLOT_LSB+:CPT_SLOT_W]}),
    .ret_credit(ret_credit),
    .resp_valid(resp_valid),
    .resp_ready(resp_ready),
    .resp_error(resp_error),
    .slot_free(slot_free),
    .slot_head(slot_head),
    .ret_load(ret_load),
    .ret_load_slot(ret_load_slot)
);
