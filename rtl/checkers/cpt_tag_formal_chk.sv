module cpt_tag_formal_chk (
    clk,
    rst_n,
    ps_valid,
    ps_ready,
    pd_valid,
    pd_credit,
    all_held
);

  `include "cpt_defs.vh"

  localparam int unsigned PENDING_W = $clog2(CPT_PEND_DEPTH + 2);

  input logic clk;
  input logic rst_n;
  input logic ps_valid;
  input logic ps_ready;
  input logic pd_valid;
  input logic pd_credit;
  input logic all_held;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire accept = ps_valid && ps_ready;

  // passes taken and not yet on pd, and passes on pd whose credit has not come back
  logic [1:0] held;
  logic [PENDING_W-1:0] pending;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      pending <= '0;
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
      held <= held + 2'(accept) - 2'(pd_valid);
      pending <= pending + PENDING_W'(pd_valid) - PENDING_W'(pd_credit);
    end
  end

  wire lookup = (held - 2'(pd_valid)) != '0;
  wire credit_free = (pending + PENDING_W'(pd_valid)) < PENDING_W'(CPT_PEND_DEPTH);

  // the pending queue holds at most its 192 passes, and ps_ready follows buffer room from the
  // first edge after reset
  a_pending_bound :
  assert property (pending <= PENDING_W'(CPT_PEND_DEPTH));
  a_ready_room :
  assert property (ps_ready |-> (held - 2'(pd_valid)) != 2'd2);
  a_ready_when_room :
  assert property (settled && (held - 2'(pd_valid)) != 2'd2 |-> ps_ready);

  // progress: the lookup pass leaves in the first cycle in which every line it needs is held,
  // hit or allocated and a pending queue credit is free, and only then
  a_leave_when_held :
  assert property (lookup && all_held && credit_free |=> pd_valid);
  a_leave_only_when_held :
  assert property (pd_valid |-> $past(lookup && all_held && credit_free));

  c_leave_full_buffer :
  cover property (pd_valid && held == 2'd3);

endmodule

bind cpt_tag cpt_tag_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ps_valid(ps_valid),
    .ps_ready(ps_ready),
    .pd_valid(pd_valid),
    .pd_credit(pd_credit),
    .all_held(tag_all_held_s1)
);
