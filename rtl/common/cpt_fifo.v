module cpt_fifo #(
    parameter DEPTH = 8,
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    output out_valid,
    output [WIDTH-1:0] out_data,
    output full,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire do_pop = pop && (count_q != 0);

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + push - do_pop;
    end
  end

  assign out_valid = (count_q != 0);
  assign out_data = mem[rd_ptr_q];
  assign full = (count_q == DEPTH);
  assign count = count_q;

endmodule
