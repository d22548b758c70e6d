module cpt_ram_sp #(
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input clk,
    input en,
    input wr,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wr_data,
    output [WIDTH-1:0] rd_data
);

  localparam MACRO_WIDTH = 256;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = COLS * MACRO_WIDTH;

  wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire [PAD_W-1:0] rd_data_pad;

  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(en),
          .we_in(wr),
          .addr_in(addr),
          .wd_in(wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out(rd_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  endgenerate

  assign rd_data = rd_data_pad[WIDTH-1:0];

endmodule
