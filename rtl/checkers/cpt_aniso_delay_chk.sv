module cpt_aniso_delay_chk #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LAG   = 8
) (
    clk,
    rst_n,
    wr_en,
    wr_data,
    rd_en,
    rd_data,
    wr_ptr_q,
    rd_row_q,
    wr_en_q,
    wr_row_q
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  input logic clk;
  input logic rst_n;
  input logic wr_en;
  input logic [WIDTH-1:0] wr_data;
  input logic rd_en;
  input logic [WIDTH-1:0] rd_data;
  input logic [PTR_W-1:0] wr_ptr_q;
  input logic [PTR_W-1:0] rd_row_q;
  input logic wr_en_q;
  input logic [PTR_W-1:0] wr_row_q;

  // a row is written a cycle after its quad arrives and must not be read or rewritten before
  // its record leaves
  if (LAG < 2 || LAG > DEPTH || DEPTH != (1 << PTR_W)) begin : g_bad_lag
    $error(
        "cpt_aniso_delay: LAG %0d and DEPTH %0d need 2 <= LAG <= DEPTH, DEPTH a power of two",
        LAG,
        DEPTH
    );
  end

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // row counters
  a_read_row :
  assert property (rd_row_q == wr_ptr_q - PTR_W'(LAG));
  a_write_row :
  assert property (wr_row_q == wr_ptr_q - 1'b1);

  // the macro never reads the row that the write register writes in the same cycle
  a_read_clear_of_write :
  assert property (rd_en && wr_en_q |-> rd_row_q != wr_row_q)
  else $error("cpt_aniso_delay: row %0d read while the write register writes it", rd_row_q);

  // cycles since reset, so $past never reaches back across a reset
  localparam int unsigned SETTLE = LAG + 1;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam logic [SETTLE_W-1:0] SETTLED = SETTLE_W'(SETTLE);
  logic [SETTLE_W-1:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != SETTLED) begin
      settled <= settled + 1'b1;
    end
  end

  // the enable follows the input every cycle and is not held over a gap
  a_write_enable :
  assert property (settled != '0 |-> wr_en_q == $past(wr_en));

  // a row read LAG cycles after its quad returns that quad a cycle later
  a_read_data :
  assert property (settled == SETTLED && $past(
      rd_en
  ) && $past(
      wr_en, SETTLE
  ) |-> rd_data == $past(
      wr_data, SETTLE
  ))
  else
    $error("cpt_aniso_delay: read back differs from the quad written %0d cycles earlier", SETTLE);

  // a record read while a later quad is written
  c_read_beside_write :
  cover property (rd_en && wr_en_q);

endmodule

bind cpt_aniso_delay cpt_aniso_delay_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LAG  (LAG)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_data(wr_data),
    .rd_en(rd_en),
    .rd_data(rd_data),
    .wr_ptr_q(wr_ptr_q),
    .rd_row_q(rd_row_q),
    .wr_en_q(wr_en_q),
    .wr_row_q(wr_row_q)
);
