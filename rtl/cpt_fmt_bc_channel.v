module cpt_fmt_bc_channel (
    block,
    index,
    code
);

  localparam BLOCK_W = 64;
  localparam INDEX_W = 4;
  localparam CODE_W = 8;
  localparam SELECT_W = 3;
  localparam SUM_W = 11;
  localparam RECIP_W = 12;
  localparam PRODUCT_W = SUM_W + RECIP_W;
  localparam [RECIP_W-1:0] SEVENTH = 12'd2341;
  localparam [RECIP_W-1:0] FIFTH = 12'd1639;
  localparam SEVENTH_SHIFT = 14;
  localparam FIFTH_SHIFT = 13;

  input [BLOCK_W-1:0] block;
  input [INDEX_W-1:0] index;
  output reg [CODE_W-1:0] code;

  wire [CODE_W-1:0] end0 = block[7:0];
  wire [CODE_W-1:0] end1 = block[15:8];
  wire [47:0] selectors = block[63:16];
  wire eight_value = end0 > end1;

  // 3-bit selector of the texel, one case per index so no index * 3 adder sits in front
  reg [SELECT_W-1:0] select;

  always @(*) begin
    case (index)
      4'd0: select = selectors[2:0];
      4'd1: select = selectors[5:3];
      4'd2: select = selectors[8:6];
      4'd3: select = selectors[11:9];
      4'd4: select = selectors[14:12];
      4'd5: select = selectors[17:15];
      4'd6: select = selectors[20:18];
      4'd7: select = selectors[23:21];
      4'd8: select = selectors[26:24];
      4'd9: select = selectors[29:27];
      4'd10: select = selectors[32:30];
      4'd11: select = selectors[35:33];
      4'd12: select = selectors[38:36];
      4'd13: select = selectors[41:39];
      4'd14: select = selectors[44:42];
      default: select = selectors[47:45];
    endcase
  end

  // endpoint weights: 8 - s and s - 1 over 7, or 6 - s and s - 1 over 5. both modes are
  // formed side by side with constant reciprocals, and the endpoint compare only picks one
  // at the end, to keep it off the multiply path
  wire [SELECT_W-1:0] weight1 = select - 3'd1;
  wire [SELECT_W-1:0] weight0_eight = 3'd0 - select;
  wire [SELECT_W-1:0] weight0_six = 3'd6 - select;

  wire [SUM_W-1:0] far_term = {{(SUM_W - CODE_W) {1'b0}}, end1} * {{(SUM_W - SELECT_W) {1'b0}}, weight1};
  wire [SUM_W-1:0] sum_eight = {{(SUM_W - CODE_W) {1'b0}}, end0} *
      {{(SUM_W - SELECT_W) {1'b0}}, weight0_eight} + far_term + 11'd3;
  wire [SUM_W-1:0] sum_six = {{(SUM_W - CODE_W) {1'b0}}, end0} *
      {{(SUM_W - SELECT_W) {1'b0}}, weight0_six} + far_term + 11'd2;

  // constant reciprocals, exact for every sum the weights can give
  // verilator lint_off UNUSEDSIGNAL
  wire [PRODUCT_W-1:0] product_eight = {{RECIP_W{1'b0}}, sum_eight} * {{SUM_W{1'b0}}, SEVENTH};
  wire [PRODUCT_W-1:0] product_six = {{RECIP_W{1'b0}}, sum_six} * {{SUM_W{1'b0}}, FIFTH};
  // verilator lint_on UNUSEDSIGNAL
  wire [CODE_W-1:0] mean_eight = product_eight[SEVENTH_SHIFT+:CODE_W];
  wire [CODE_W-1:0] mean_six = product_six[FIFTH_SHIFT+:CODE_W];

  always @(*) begin
    case (select)
      3'd0: code = end0;
      3'd1: code = end1;
      3'd6: code = eight_value ? mean_eight : 8'd0;
      3'd7: code = eight_value ? mean_eight : 8'd255;
      default: code = eight_value ? mean_eight : mean_six;
    endcase
  end

endmodule
