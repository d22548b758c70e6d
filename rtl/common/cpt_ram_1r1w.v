module cpt_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter COLUMN_W = WIDTH
) (
    input clk,
    input rd_en,
    input [$clog2(DEPTH)-1:0] rd_addr,
    output [WIDTH-1:0] rd_data,
    input [WIDTH/COLUMN_W-1:0] wr_en,
    input [$clog2(DEPTH)-1:0] wr_addr,
    input [WIDTH-1:0] wr_data
);

  // macro choice
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ADDR_W = $clog2(DEPTH);
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire wr_any = |wr_en;

  // column enables become the macro bit mask; a single column leaves the mask open so that
  // the write enable does not fan out to every mask pin
  wire [PAD_W-1:0] wr_mask_pad;
  genvar m;
  generate
    for (m = 0; m < PAD_W; m = m + 1) begin : g_mask
      if ((m < WIDTH) && (COLUMN_W < WIDTH)) begin : g_column
        assign wr_mask_pad[m] = wr_en[m/COLUMN_W];
      end else begin : g_open
        assign wr_mask_pad[m] = 1'b1;
      end
    end
  endgenerate
  wire [MACRO_AW-1:0] rd_addr_low;
  wire [MACRO_AW-1:0] wr_addr_low;
  wire [ROW_W-1:0] rd_row;
  wire [ROW_W-1:0] wr_row;
  reg [ROW_W-1:0] rd_row_q;
  wire [ROWS*PAD_W-1:0] row_data;

  // shallow arrays leave the upper macro rows unused
  generate
    if (ADDR_W < MACRO_AW) begin : g_addr_pad
      assign rd_addr_low = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
      assign wr_addr_low = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
    end else begin : g_addr_cut
      assign rd_addr_low = rd_addr[MACRO_AW-1:0];
      assign wr_addr_low = wr_addr[MACRO_AW-1:0];
    end
  endgenerate

  generate
    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:MACRO_AW];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign rd_row = 1'b0;
      assign wr_row = 1'b0;
    end
  endgenerate

  // row select follows the read by one cycle
  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_rd_en = rd_en && (rd_row == r);
      wire row_wr_en = wr_any && (wr_row == r);
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_m32
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_rd_en),
              .wen_in(row_wr_en),
              .raddr_in(rd_addr_low),
              .waddr_in(wr_addr_low),
              .wdata_in(wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(row_data[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_m64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_rd_en),
              .wen_in(row_wr_en),
              .raddr_in(rd_addr_low),
              .waddr_in(wr_addr_low),
              .wdata_in(wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(row_data[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_m128
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_rd_en),
              .wen_in(row_wr_en),
              .raddr_in(rd_addr_low),
              .waddr_in(wr_addr_low),
              .wdata_in(wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(wr_mask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(row_data[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // the macro columns round the width up, so the top padding bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_data_pad = row_data[rd_row_q*PAD_W+:PAD_W];
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_data = rd_data_pad[WIDTH-1:0];

endmodule
