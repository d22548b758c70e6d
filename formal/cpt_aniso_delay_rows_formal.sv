module cpt_aniso_delay_rows_formal #(
    parameter WIDTH = 2,
    parameter DEPTH = 32,
    parameter LAG   = 8
) (
    input clk,
    input rst_n,
    input wr_en,
    input [WIDTH-1:0] wr_data,
    input rd_en,
    input pick
);

  localparam AGE_W = $clog2(LAG + 2);
  localparam [AGE_W-1:0] PICK_AGE = 1;
  localparam [AGE_W-1:0] READ_AGE = LAG;
  localparam [AGE_W-1:0] CHECK_AGE = LAG + 1;

  wire [WIDTH-1:0] rd_data;

  cpt_aniso_delay #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .LAG  (LAG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_data(wr_data),
      .rd_en(rd_en),
      .rd_data(rd_data)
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

  // one tracked quad, picked at any write, and whether its row is read LAG cycles later
  reg track_q;
  reg [AGE_W-1:0] track_age_q;
  reg [WIDTH-1:0] track_data_q;
  reg track_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      track_age_q <= {AGE_W{1'b0}};
      track_data_q <= {WIDTH{1'b0}};
      track_read_q <= 1'b0;
    end else if (!track_q || (track_age_q == CHECK_AGE)) begin
      track_q <= wr_en && pick;
      track_age_q <= PICK_AGE;
      track_data_q <= wr_data;
      track_read_q <= 1'b0;
    end else begin
      track_age_q  <= track_age_q + 1'b1;
      track_read_q <= rd_en && (track_age_q == READ_AGE);
    end
  end

  // every row read LAG cycles after its quad, from any traffic and any reset, returns that quad
  wire check = track_q && (track_age_q == CHECK_AGE) && track_read_q;

  always @(*) begin
    if (rst_n) begin
      assert (!check || (rd_data == track_data_q));
    end
  end

  // a tracked quad read back from a row written in the second pass of the pointer
  localparam RUN_W = $clog2(DEPTH + LAG + 2);
  localparam [RUN_W-1:0] WRAPPED = DEPTH + LAG + 1;
  reg [RUN_W-1:0] run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= {RUN_W{1'b0}};
    end else if (run_q != WRAPPED) begin
      run_q <= run_q + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (check && (run_q == WRAPPED));
    end
  end

endmodule
