module cpt_fifo_ram #(
    parameter DEPTH = 16,
    parameter WIDTH = 64
) (
    input clk,
    input rst_n,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    output out_valid,
    output [WIDTH-1:0] out_data,
    output full,
    output [$clog2(DEPTH+3)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 3);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  // ram body
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg rd_pending_q;
  wire [WIDTH-1:0] ram_rd_data;

  // two-entry flop head, as separate registers so that wide heads are never taken for a memory
  reg [WIDTH-1:0] head0_q;
  reg [WIDTH-1:0] head1_q;
  reg head_rd_q;
  reg head_wr_q;
  reg [1:0] head_count_q;

  wire do_pop = pop && (head_count_q != 2'd0);
  wire [1:0] head_after_pop = head_count_q - do_pop;
  wire direct = push && (ram_count_q == 0) && !rd_pending_q && (head_after_pop < 2'd2);
  wire ram_push = push && !direct;
  wire ram_read = (ram_count_q != 0) && ((head_after_pop + rd_pending_q) < 2'd2);
  wire head_fill = direct || rd_pending_q;
  wire [WIDTH-1:0] head_fill_data = rd_pending_q ? ram_rd_data : push_data;

  cpt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en(ram_push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data)
  );

  always @(posedge clk) begin
    if (head_fill && !head_wr_q) begin
      head0_q <= head_fill_data;
    end
    if (head_fill && head_wr_q) begin
      head1_q <= head_fill_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      rd_pending_q <= 1'b0;
      head_rd_q <= 1'b0;
      head_wr_q <= 1'b0;
      head_count_q <= 2'd0;
    end else begin
      if (ram_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + ram_push - ram_read;
      rd_pending_q <= ram_read;
      if (do_pop) begin
        head_rd_q <= ~head_rd_q;
      end
      if (head_fill) begin
        head_wr_q <= ~head_wr_q;
      end
      head_count_q <= head_count_q + head_fill - do_pop;
    end
  end

  assign out_valid = (head_count_q != 2'd0);
  assign out_data = head_rd_q ? head1_q : head0_q;
  assign count = ram_count_q + {{(CNT_W - 1) {1'b0}}, rd_pending_q} + {{(CNT_W - 2) {1'b0}}, head_count_q};
  assign full = (count >= DEPTH);

endmodule
