module cpt_addr_formal_chk (
    clk,
    rst_n,
    pc_valid,
    ps_valid,
    ps_ready
);

  `include "cpt_defs.vh"

  localparam int unsigned LATENCY = 5;
  localparam int unsigned DEPTH = CPT_PQ_DEPTH + LATENCY;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned HELD_W = $clog2(DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic pc_valid;
  input logic ps_valid;
  input logic ps_ready;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire pop = ps_valid && ps_ready;

  // arrival cycle of every probe cycle in the unit, oldest first
  logic [31:0] now;
  logic [31:0] stamp[DEPTH];
  logic [PTR_W-1:0] wr;
  logic [PTR_W-1:0] rd;
  logic [HELD_W-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now  <= '0;
      wr   <= '0;
      rd   <= '0;
      held <= '0;
    end else begin
      now <= now + 1'b1;
      if (pc_valid) begin
        stamp[wr] <= now;
        wr <= (wr == PTR_W'(DEPTH - 1)) ? '0 : wr + 1'b1;
      end
      if (pop) begin
        rd <= (rd == PTR_W'(DEPTH - 1)) ? '0 : rd + 1'b1;
      end
      held <= held + HELD_W'(pc_valid) - HELD_W'(pop);
    end
  end

  wire [31:0] oldest_age = now - stamp[rd];

  // progress: the oldest pass is offered from five cycles after its probe cycle until it is
  // taken, and never earlier
  a_offer_within :
  assert property (held != '0 && oldest_age >= LATENCY |-> ps_valid);
  a_offer_not_early :
  assert property (ps_valid |-> held != '0 && oldest_age >= LATENCY);

  c_offer_late :
  cover property (ps_valid && held != '0 && oldest_age > LATENCY);

endmodule

bind cpt_addr cpt_addr_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pc_valid(pc_valid),
    .ps_valid(ps_valid),
    .ps_ready(ps_ready)
);
