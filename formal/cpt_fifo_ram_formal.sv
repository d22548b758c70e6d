module cpt_fifo_ram_formal #(
    parameter DEPTH = 4,
    parameter WIDTH = 3
) (
    input clk,
    input rst_n,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    input pick
);

  localparam CNT_W = $clog2(DEPTH + 3);
  localparam [CNT_W-1:0] DEPTH_COUNT = DEPTH;

  wire out_valid;
  wire [WIDTH-1:0] out_data;
  wire full;
  wire [CNT_W-1:0] count;

  cpt_fifo_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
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

  // start in reset
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // shadow count and one tracked entry, picked at any push
  reg [CNT_W-1:0] model_count_q;
  reg track_in_q;
  reg track_done_q;
  reg [WIDTH-1:0] track_data_q;
  reg [CNT_W-1:0] track_ahead_q;

  wire popped = pop && out_valid;
  wire track_take = push && pick && !track_in_q && !track_done_q;
  wire track_out = popped && track_in_q && (track_ahead_q == {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= {CNT_W{1'b0}};
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_data_q <= {WIDTH{1'b0}};
      track_ahead_q <= {CNT_W{1'b0}};
    end else begin
      model_count_q <= model_count_q + push - popped;
      if (track_take) begin
        track_in_q <= 1'b1;
        track_data_q <= push_data;
        track_ahead_q <= model_count_q - popped;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (popped && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  // pushes only with room, as every user holds a credit per entry
  always @(*) begin
    if (rst_n) begin
      assume (!push || (model_count_q != DEPTH_COUNT));
    end
  end

  always @(*) begin
    if (rst_n) begin
      // nothing lost or duplicated
      assert (count == model_count_q);
      assert (full == (model_count_q == DEPTH_COUNT));
      assert (out_valid == (model_count_q != {CNT_W{1'b0}}));

      // entries leave in push order with their own data
      assert (!track_out || (out_data == track_data_q));
      assert (!track_in_q || (track_ahead_q < model_count_q));

      // reachability of the cases above
      cover (full);
      cover (track_out && (model_count_q == DEPTH_COUNT));
      cover (track_done_q && (model_count_q == {CNT_W{1'b0}}) && started_q);
    end
  end

endmodule
