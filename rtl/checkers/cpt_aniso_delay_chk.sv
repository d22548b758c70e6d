module cpt_aniso_delay_chk #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LAG   = 8
) (
    clk,
    rst_n,
    wr_en,
    wr_ptr_q,
    rd_row_q,
    wr_en_q,
    wr_row_q
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  input logic clk;
  input logic rst_n;
  input logic wr_en;
  input logic [PTR_W-1:0] wr_ptr_q;
  input logic [PTR_W-1:0] rd_row_q;
  input logic wr_en_q;
  input logic [PTR_W-1:0] wr_row_q;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // the read row is the row written LAG cycles earlier
  a_read_row :
  assert property (rd_row_q == wr_ptr_q - PTR_W'(LAG));

  // the write register holds the row of the quad of the cycle before
  a_write_row :
  assert property (wr_en_q |-> wr_row_q == wr_ptr_q - 1'b1);

  // one cycle since reset, so $past never reaches back across a reset
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // the enable follows every cycle of the input and is not held over a gap
  a_write_enable :
  assert property (settled |-> wr_en_q == $past(wr_en));

  // a quad followed by a gap, so the enable drops with the input
  c_write_after_gap :
  cover property (wr_en_q && !wr_en);

endmodule

bind cpt_aniso_delay cpt_aniso_delay_chk #(
    .DEPTH(DEPTH),
    .LAG  (LAG)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_ptr_q(wr_ptr_q),
    .rd_row_q(rd_row_q),
    .wr_en_q(wr_en_q),
    .wr_row_q(wr_row_q)
);
