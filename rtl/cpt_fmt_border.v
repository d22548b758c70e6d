module cpt_fmt_border (
    format,
    color,
    texel
);

  // most shared definitions are unused here
  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FMT_W = 5;
  localparam CHANNELS = 4;
  localparam FP32_W = 32;
  localparam [CPT_FP16_W-1:0] HALF_ZERO = 16'h0000;
  localparam [CPT_FP16_W-1:0] HALF_ONE = 16'h3c00;
  localparam [CPT_FP16_W-1:0] HALF_MINUS_ONE = 16'hbc00;
  localparam [CPT_FP16_W-2:0] HALF_INF = 15'h7c00;

  input [FMT_W-1:0] format;
  input [CHANNELS*FP32_W-1:0] color;
  output reg [CPT_TEXEL_W-1:0] texel;

  // rounded and clamped channels
  wire [CHANNELS*CPT_FP16_W-1:0] rounded;
  wire [CHANNELS*CPT_FP16_W-1:0] unorm;
  wire [CHANNELS*CPT_FP16_W-1:0] snorm;

  genvar channel;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [CPT_FP16_W-1:0] half;

      cpt_fmt_half u_half (
          .single(color[channel*FP32_W+:FP32_W]),
          .half  (half)
      );

      wire negative = half[CPT_FP16_W-1];
      wire [CPT_FP16_W-2:0] magnitude = half[CPT_FP16_W-2:0];
      wire nan = magnitude > HALF_INF;
      wire above_one = magnitude > HALF_ONE[CPT_FP16_W-2:0];

      assign rounded[channel*CPT_FP16_W+:CPT_FP16_W] = half;
      assign unorm[channel*CPT_FP16_W+:CPT_FP16_W] = (nan | negative) ? HALF_ZERO :
          above_one ? HALF_ONE : half;
      assign snorm[channel*CPT_FP16_W+:CPT_FP16_W] = nan ? HALF_ZERO :
          !above_one ? half : negative ? HALF_MINUS_ONE : HALF_ONE;
    end
  endgenerate

  wire [31:0] single = color[30:23] == 8'd0 ? {color[31], 31'd0} : color[31:0];

  always @(*) begin
    case (format)
      CPT_FMT_RGBA8_SNORM: texel = snorm;
      CPT_FMT_RGBA16F: texel = rounded;
      CPT_FMT_R32F: texel = {32'd0, single};
      CPT_FMT_RG16, CPT_FMT_BC5: texel = {HALF_ONE, HALF_ZERO, unorm[2*CPT_FP16_W-1:0]};
      CPT_FMT_BC4: texel = {HALF_ONE, HALF_ZERO, HALF_ZERO, unorm[CPT_FP16_W-1:0]};
      default: texel = unorm;
    endcase
  end

endmodule
