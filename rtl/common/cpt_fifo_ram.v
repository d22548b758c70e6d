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
  wire a_from_b = do_pop && (head_count_q == HEAD_FULL);
  wire a_load = a_from_b || ((head_kept == HEAD_EMPTY) && incoming);
  wire b_from_ram = (head_kept == HEAD_ONE) && rd_pending_q;
  wire [CNT_W-1:0] ram_count_next = ram_count_q + ram_push - ram_read;
  wire b_load = ((head_kept == HEAD_ONE) && incoming) ||
      ((head_kept == HEAD_EMPTY) && rd_pending_q && direct);

  // write register and read forward. the macros are written a cycle after the push, from flops
  // beside them, and a read of the row being written in that cycle takes the forward register,
  // which captures the entry in the read cycle, so a later push cannot replace it
  reg wr_en_q;
  reg [PTR_W-1:0] wr_addr_q;
  reg [WIDTH-1:0] wr_data_q;
  reg fwd_sel_q;
  reg [WIDTH-1:0] fwd_data_q;
  reg rd_en_q;
  wire fwd_hit = wr_en_q && (wr_addr_q == rd_ptr_q);
  wire [WIDTH-1:0] ram_out = fwd_sel_q ? fwd_data_q : ram_rd_data;
  wire [WIDTH-1:0] first_in = rd_pending_q ? ram_out : push_data;

  // the macros read the oldest row whenever the ram holds one, so the read enable and address
  // come from flops and not from pop; the word is taken only when the head has room
  cpt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en_q),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en(wr_en_q),
      .wr_addr(wr_addr_q),
      .wr_data(wr_data_q)
  );

  always @(posedge clk) begin
    if (ram_push) begin
      wr_addr_q <= wr_ptr_q;
      wr_data_q <= push_data;
    end
    if (fwd_hit) begin
      fwd_data_q <= wr_data_q;
    end
  end

  always @(posedge clk) begin
    if (a_load) begin
      head_a_q <= a_from_b ? head_b_q : first_in;
    end
    if (b_load) begin
      head_b_q <= b_from_ram ? ram_out : push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      ram_count_q <= {CNT_W{1'b0}};
      rd_pending_q <= 1'b0;
      head_count_q <= HEAD_EMPTY;
      wr_en_q <= 1'b0;
      fwd_sel_q <= 1'b0;
      rd_en_q <= 1'b0;
    end else begin
      if (ram_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      ram_count_q  <= ram_count_next;
      rd_pending_q <= ram_read;
      wr_en_q <= ram_push;
      fwd_sel_q <= fwd_hit;
      rd_en_q <= (ram_count_next != {CNT_W{1'b0}});
      head_count_q <= head_claimed + {{(HEAD_W - 1) {1'b0}}, direct};
    end
  end

  assign out_valid = (head_count_q != HEAD_EMPTY);
  assign out_data = head_a_q;
  assign count = ram_count_q + {{(CNT_W - 1) {1'b0}}, rd_pending_q} + {{(CNT_W - HEAD_W) {1'b0}}, head_count_q};
  assign full = (count >= DEPTH);

endmodule
