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
  wire [SELECT_W-1:0] select = selectors[{index, 1'b0}+{2'b00, index}+:SELECT_W];
  wire eight_value = end0 > end1;

  // endpoint weights: 8 - s and s - 1 over 7, or 6 - s and s - 1 over 5
  wire [SELECT_W-1:0] weight1 = select - 3'd1;
  wire [SELECT_W-1:0] weight0 = eight_value ? 3'd0 - select : 3'd6 - select;

  wire [SUM_W-1:0] sum = {{(SUM_W - CODE_W) {1'b0}}, end0} * {{(SUM_W - SELECT_W) {1'b0}}, weight0} +
      {{(SUM_W - CODE_W) {1'b0}}, end1} * {{(SUM_W - SELECT_W) {1'b0}}, weight1} +
      (eight_value ? 11'd3 : 11'd2);

  // constant reciprocals, exact for every sum the weights can give
  // verilator lint_off UNUSEDSIGNAL
  wire [PRODUCT_W-1:0] product = {{RECIP_W{1'b0}}, sum} *
      {{SUM_W{1'b0}}, eight_value ? SEVENTH : FIFTH};
  // verilator lint_on UNUSEDSIGNAL
  wire [CODE_W-1:0] mean = eight_value ? product[SEVENTH_SHIFT+:CODE_W] :
      product[FIFTH_SHIFT+:CODE_W];

  always @(*) begin
    case (select)
      3'd0: code = end0;
      3'd1: code = end1;
      3'd6: code = eight_value ? mean : 8'd0;
      3'd7: code = eight_value ? mean : 8'd255;
      default: code = mean;
    endcase
  end

endmodule
