module cpt_fmt_bc_channel (
    block,
    index,
    code
);

  localparam BLOCK_W = 64;
  localparam INDEX_W = 4;
  localparam BLOCK_TEXELS = 16;
  localparam CODE_W = 8;
  localparam SELECT_W = 3;
  localparam PRODUCT_W = 22;
  localparam [PRODUCT_W-1:0] SEVENTH = 22'd2341;
  localparam [PRODUCT_W-1:0] FIFTH = 22'd1639;
  localparam [PRODUCT_W-1:0] SEVENTH_ROUND = 3 * SEVENTH;
  localparam [PRODUCT_W-1:0] FIFTH_ROUND = 2 * FIFTH;
  localparam SEVENTH_SHIFT = 14;
  localparam FIFTH_SHIFT = 13;

  input [BLOCK_W-1:0] block;
  input [INDEX_W-1:0] index;
  output reg [CODE_W-1:0] code;

  wire [CODE_W-1:0] end0 = block[7:0];
  wire [CODE_W-1:0] end1 = block[15:8];

  // selector of the texel
  wire [SELECT_W-1:0] selector[0:BLOCK_TEXELS-1];

  genvar texel;

  generate
    for (texel = 0; texel < BLOCK_TEXELS; texel = texel + 1) begin : g_selector
      assign selector[texel] = block[16+texel*SELECT_W+:SELECT_W];
    end
  endgenerate

  wire [SELECT_W-1:0] select = selector[index];
  wire eight_value = end0 > end1;

  // each interpolant is taken as the nearer endpoint moved by a rounded share of the
  // endpoint distance, which gives the same codes as the weighted sum over 7 or 5, so
  // the divides see only the distance and run beside the selector lookup. the distance
  // is taken both ways, each exact in its own mode, to keep the compare off this path.
  wire [CODE_W-1:0] fall = end0 - end1;
  wire [CODE_W-1:0] rise = end1 - end0;
  wire [PRODUCT_W-1:0] wide_fall = {{(PRODUCT_W - CODE_W) {1'b0}}, fall};
  wire [PRODUCT_W-1:0] wide_rise = {{(PRODUCT_W - CODE_W) {1'b0}}, rise};

  // verilator lint_off UNUSEDSIGNAL
  wire [PRODUCT_W-1:0] seventh1 = wide_fall * SEVENTH + SEVENTH_ROUND;
  wire [PRODUCT_W-1:0] seventh2 = wide_fall * (2 * SEVENTH) + SEVENTH_ROUND;
  wire [PRODUCT_W-1:0] seventh3 = wide_fall * (3 * SEVENTH) + SEVENTH_ROUND;
  wire [PRODUCT_W-1:0] fifth1 = wide_rise * FIFTH + FIFTH_ROUND;
  wire [PRODUCT_W-1:0] fifth2 = wide_rise * (2 * FIFTH) + FIFTH_ROUND;
  // verilator lint_on UNUSEDSIGNAL

  // endpoint, step and direction per selector
  reg [CODE_W-1:0] base;
  reg [CODE_W-1:0] step;
  reg toward_lower;

  always @(*) begin
    base = end0;
    step = {CODE_W{1'b0}};
    toward_lower = 1'b0;
    if (eight_value) begin
      case (select)
        3'd2: begin
          step = seventh1[SEVENTH_SHIFT+:CODE_W];
          toward_lower = 1'b1;
        end
        3'd3: begin
          step = seventh2[SEVENTH_SHIFT+:CODE_W];
          toward_lower = 1'b1;
        end
        3'd4: begin
          step = seventh3[SEVENTH_SHIFT+:CODE_W];
          toward_lower = 1'b1;
        end
        3'd5: begin
          base = end1;
          step = seventh3[SEVENTH_SHIFT+:CODE_W];
        end
        3'd6: begin
          base = end1;
          step = seventh2[SEVENTH_SHIFT+:CODE_W];
        end
        3'd7: begin
          base = end1;
          step = seventh1[SEVENTH_SHIFT+:CODE_W];
        end
        default: ;
      endcase
    end else begin
      case (select)
        3'd2: step = fifth1[FIFTH_SHIFT+:CODE_W];
        3'd3: step = fifth2[FIFTH_SHIFT+:CODE_W];
        3'd4: begin
          base = end1;
          step = fifth2[FIFTH_SHIFT+:CODE_W];
          toward_lower = 1'b1;
        end
        3'd5: begin
          base = end1;
          step = fifth1[FIFTH_SHIFT+:CODE_W];
          toward_lower = 1'b1;
        end
        default: ;
      endcase
    end
  end

  wire [CODE_W-1:0] mean = toward_lower ? base - step : base + step;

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
