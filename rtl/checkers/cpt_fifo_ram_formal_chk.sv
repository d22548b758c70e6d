module cpt_fifo_ram_formal_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 64
) (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    out_valid,
    out_data,
    full,
    count
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 3);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] DEPTH_COUNT = CNT_W'(DEPTH);

  input logic clk;
  input logic rst_n;
  input logic push;
  input logic [WIDTH-1:0] push_data;
  input logic pop;
  input logic out_valid;
  input logic [WIDTH-1:0] out_data;
  input logic full;
  input logic [CNT_W-1:0] count;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // reference queue
  logic [WIDTH-1:0] model_queue[DEPTH];
  logic [PTR_W-1:0] model_wr;
  logic [PTR_W-1:0] model_rd;
  logic [CNT_W-1:0] model_count;

  wire popped = pop && out_valid;
  wire model_push = push && (model_count != DEPTH_COUNT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr <= '0;
      model_rd <= '0;
      model_count <= '0;
    end else begin
      if (model_push) begin
        model_wr <= (model_wr == PTR_LAST) ? '0 : model_wr + 1'b1;
      end
      if (popped) begin
        model_rd <= (model_rd == PTR_LAST) ? '0 : model_rd + 1'b1;
      end
      model_count <= model_count + CNT_W'(model_push) - CNT_W'(popped);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && model_push) begin
      model_queue[model_wr] <= push_data;
    end
  end

  // users push only with room
  a_push_room :
  assert property (push |-> model_count != DEPTH_COUNT);

  // nothing lost or duplicated
  a_count :
  assert property (count == model_count);
  a_full :
  assert property (full == (model_count == DEPTH_COUNT));
  a_valid :
  assert property (out_valid == (model_count != '0));

  // the head is the oldest entry, with its own data
  a_order :
  assert property (out_valid |-> out_data == model_queue[model_rd]);

  c_full :
  cover property (model_count == DEPTH_COUNT);
  c_pop_full :
  cover property (popped && model_count == DEPTH_COUNT);

endmodule

bind cpt_fifo_ram cpt_fifo_ram_formal_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .pop(pop),
    .out_valid(out_valid),
    .out_data(out_data),
    .full(full),
    .count(count)
);
