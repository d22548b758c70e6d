module cpt_aniso_delay #(
    parameter WIDTH = 64,
    parameter DEPTH = 32,
    parameter LAG   = 8
) (
    input clk,
    input rst_n,
    input wr_en,
    input [WIDTH-1:0] wr_data,
    input rd_en,
    output [WIDTH-1:0] rd_data
);

  localparam PTR_W = $clog2(DEPTH);
  localparam [PTR_W-1:0] READ_START = DEPTH[PTR_W-1:0] - LAG[PTR_W-1:0];
  localparam [PTR_W-1:0] WRITE_START = {PTR_W{1'b1}};

  // write pointer and read row
  // the read row starts LAG rows behind the pointer and steps with it, so the read address comes
  // from a flop. A row reaches the macro one cycle after its quad, so LAG must be at least 2 to
  // keep the read off the row being written, and DEPTH a power of two no smaller than LAG
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_row_q <= READ_START;
    end else begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
      rd_row_q <= rd_row_q + 1'b1;
    end
  end

  // write register beside the macros
  reg wr_en_q;
  reg [PTR_W-1:0] wr_row_q;
  reg [WIDTH-1:0] wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q  <= 1'b0;
      wr_row_q <= WRITE_START;
    end else begin
      wr_en_q  <= wr_en;
      wr_row_q <= wr_ptr_q;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      wr_data_q <= wr_data;
    end
  end

  cpt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_row_q),
      .rd_data(rd_data),
      .wr_en(wr_en_q),
      .wr_addr(wr_row_q),
      .wr_data(wr_data_q)
  );

endmodule
