module cpt_fmt_bc_color (
    block,
    index,
    four_only,
    code
);

  localparam BLOCK_W = 64;
  localparam INDEX_W = 4;
  localparam CODE_W = 8;
  localparam CHANNELS = 4;
  localparam SELECT_W = 2;
  localparam SUM_W = 10;
  localparam THIRD_W = SUM_W + 11;
  localparam [10:0] THIRD = 11'd683;
  localparam [CODE_W-1:0] CODE_ONE = 8'd255;

  input [BLOCK_W-1:0] block;
  input [INDEX_W-1:0] index;
  input four_only;
  output [CHANNELS*CODE_W-1:0] code;

  // endpoints, 5:6:5 expanded by bit replication
  wire [15:0] color0 = block[15:0];
  wire [15:0] color1 = block[31:16];
  wire [3*CODE_W-1:0] end0 = {
    color0[4:0], color0[4:2], color0[10:5], color0[10:9], color0[15:11], color0[15:13]
  };
  wire [3*CODE_W-1:0] end1 = {
    color1[4:0], color1[4:2], color1[10:5], color1[10:9], color1[15:11], color1[15:13]
  };

  wire four_color = four_only | (color0 > color1);
  wire [31:0] selectors = block[63:32];
  wire [SELECT_W-1:0] select = selectors[{index, 1'b0}+:SELECT_W];

  genvar channel;

  generate
    for (channel = 0; channel < 3; channel = channel + 1) begin : g_channel
      wire [CODE_W-1:0] e0 = end0[channel*CODE_W+:CODE_W];
      wire [CODE_W-1:0] e1 = end1[channel*CODE_W+:CODE_W];

      // two thirds of the nearer endpoint plus one third of the other, rounded
      wire [CODE_W-1:0] near_end = select[0] ? e1 : e0;
      wire [CODE_W-1:0] far_end = select[0] ? e0 : e1;
      wire [SUM_W-1:0] third_sum = {1'b0, near_end, 1'b0} + {2'b00, far_end} + 10'd1;
      // the fraction bits of the reciprocal product are dropped
      // verilator lint_off UNUSEDSIGNAL
      wire [THIRD_W-1:0] third_product = {11'd0, third_sum} * {{SUM_W{1'b0}}, THIRD};
      // verilator lint_on UNUSEDSIGNAL
      wire [CODE_W-1:0] third = third_product[11+:CODE_W];

      // mean of the endpoints, half rounded up
      // verilator lint_off UNUSEDSIGNAL
      wire [CODE_W:0] half_sum = {1'b0, e0} + {1'b0, e1} + 9'd1;
      // verilator lint_on UNUSEDSIGNAL
      wire [CODE_W-1:0] half = half_sum[CODE_W:1];

      reg [CODE_W-1:0] value;

      always @(*) begin
        case (select)
          2'd0: value = e0;
          2'd1: value = e1;
          2'd2: value = four_color ? third : half;
          default: value = four_color ? third : {CODE_W{1'b0}};
        endcase
      end

      assign code[channel*CODE_W+:CODE_W] = value;
    end
  endgenerate

  // alpha is zero only for the transparent entry of the three-colour mode
  assign code[3*CODE_W+:CODE_W] = (!four_color && select == 2'd3) ? {CODE_W{1'b0}} : CODE_ONE;

endmodule
