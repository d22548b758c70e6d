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
  localparam HEAD_W = 2;
  localparam [HEAD_W-1:0] HEAD_EMPTY = 2'd0;
  localparam [HEAD_W-1:0] HEAD_ONE = 2'd1;
  localparam [HEAD_W-1:0] HEAD_FULL = 2'd2;

  // ram body
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg rd_pending_q;
  wire [WIDTH-1:0] ram_rd_data;

  // two-entry flop head that shifts toward entry a; a push may enter it in the same cycle as a
  // ram word, so the head never runs dry while the ram holds entries
  reg [WIDTH-1:0] head_a_q;
  reg [WIDTH-1:0] head_b_q;
  reg [HEAD_W-1:0] head_count_q;

  wire do_pop = pop && (head_count_q != HEAD_EMPTY);
  wire [HEAD_W-1:0] head_kept = head_count_q - {{(HEAD_W - 1) {1'b0}}, do_pop};
  wire [HEAD_W-1:0] head_claimed = head_kept + {{(HEAD_W - 1) {1'b0}}, rd_pending_q};
  wire ram_empty = (ram_count_q == {CNT_W{1'b0}});
  wire head_room = (head_claimed < HEAD_FULL);
  wire direct = push && ram_empty && head_room;
  wire ram_push = push && !direct;
  wire ram_read = !ram_empty && head_room;
  wire incoming = rd_pending_q || direct;
  wire [WIDTH-1:0] first_in = rd_pending_q ? ram_rd_data : push_data;
  wire a_from_b = do_pop && (head_count_q == HEAD_FULL);
  wire a_load = a_from_b || ((head_kept == HEAD_EMPTY) && incoming);
  wire b_from_ram = (head_kept == HEAD_ONE) && rd_pending_q;
  wire b_load = ((head_kept == HEAD_ONE) && incoming) ||
      ((head_kept == HEAD_EMPTY) && rd_pending_q && direct);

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
    if (a_load) begin
      head_a_q <= a_from_b ? head_b_q : first_in;
    end
    if (b_load) begin
      head_b_q <= b_from_ram ? ram_rd_data : push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      rd_pending_q <= 1'b0;
      head_count_q <= HEAD_EMPTY;
    end else begin
      if (ram_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      ram_count_q  <= ram_count_q + ram_push - ram_read;
      rd_pending_q <= ram_read;
      head_count_q <= head_claimed + {{(HEAD_W - 1) {1'b0}}, direct};
    end
  end

  assign out_valid = (head_count_q != HEAD_EMPTY);
  assign out_data = head_a_q;
  assign count = ram_count_q + {{(CNT_W - 1) {1'b0}}, rd_pending_q} + {{(CNT_W - HEAD_W) {1'b0}}, head_count_q};
  assign full = (count >= DEPTH);

endmodule
