module cpt_filt_term (
    clk,
    value,
    weight,
    product,
    scale,
    negative,
    nan,
    pinf,
    ninf
);

  // most shared definitions are unused here
  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  parameter EXP_W = 5;
  parameter MANT_W = 10;
  // 1 keeps subnormal inputs, 0 reads them as zero of their sign
  parameter KEEP_SUBNORMAL = 1;
  // weight bits in the low partial product, all of them for a single multiply
  parameter LOW_W = CPT_CWT_W;

  localparam VALUE_W = 1 + EXP_W + MANT_W;
  localparam SIG_W = MANT_W + 1;
  localparam PRODUCT_W = SIG_W + CPT_CWT_W;
  localparam HIGH_W = CPT_CWT_W - LOW_W;

  input clk;
  input [VALUE_W-1:0] value;
  input [CPT_CWT_W-1:0] weight;
  output [PRODUCT_W-1:0] product;
  output [EXP_W-1:0] scale;
  output negative;
  output nan;
  output pinf;
  output ninf;

  // decode, specials kept aside
  wire [EXP_W-1:0] exponent = value[VALUE_W-2-:EXP_W];
  wire special = &exponent;
  wire subnormal = exponent == {EXP_W{1'b0}};
  wire live = |weight;
  wire infinite = special & live & ~|value[MANT_W-1:0];
  wire dropped = special | (subnormal & (KEEP_SUBNORMAL == 0));
  wire [SIG_W-1:0] significand = dropped ? {SIG_W{1'b0}} : {~subnormal, value[MANT_W-1:0]};

  reg [EXP_W-1:0] scale_q;
  reg negative_q;
  reg nan_q;
  reg pinf_q;
  reg ninf_q;

  always @(posedge clk) begin
    scale_q <= subnormal ? {EXP_W{1'b0}} : exponent - {{(EXP_W - 1) {1'b0}}, 1'b1};
    negative_q <= value[VALUE_W-1];
    nan_q <= special & live & (|value[MANT_W-1:0]);
    pinf_q <= infinite & ~value[VALUE_W-1];
    ninf_q <= infinite & value[VALUE_W-1];
  end

  // significand times weight
  generate
    if (LOW_W < CPT_CWT_W) begin : g_split
      // the weight is split so that each multiply fits its stage, and the two
      // partial products are added after the register
      reg [ SIG_W+LOW_W-1:0] low_q;
      reg [SIG_W+HIGH_W-1:0] high_q;

      always @(posedge clk) begin
        low_q  <= {{LOW_W{1'b0}}, significand} * {{SIG_W{1'b0}}, weight[LOW_W-1:0]};
        high_q <= {{HIGH_W{1'b0}}, significand} * {{SIG_W{1'b0}}, weight[CPT_CWT_W-1:LOW_W]};
      end

      assign product = {{HIGH_W{1'b0}}, low_q} + {high_q, {LOW_W{1'b0}}};
    end else begin : g_whole
      reg [PRODUCT_W-1:0] product_q;

      always @(posedge clk) begin
        product_q <= {{CPT_CWT_W{1'b0}}, significand} * {{SIG_W{1'b0}}, weight};
      end

      assign product = product_q;
    end
  endgenerate

  assign scale = scale_q;
  assign negative = negative_q;
  assign nan = nan_q;
  assign pinf = pinf_q;
  assign ninf = ninf_q;

endmodule
