module cpt_fmt_texel (
    format,
    element,
    subtexel,
    texel
);

  // most shared definitions are unused here
  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FMT_W = 5;
  localparam FRAC_W = 32;
  localparam [CPT_FP16_W-1:0] HALF_ZERO = 16'h0000;
  localparam [CPT_FP16_W-1:0] HALF_ONE = 16'h3c00;
  localparam BLOCK_W = 64;
  localparam CODE_W = 8;
  localparam [CODE_W-1:0] CODE_ONE = 8'd255;

  input [FMT_W-1:0] format;
  input [CPT_ELEM_W-1:0] element;
  input [SB_SUB_W-1:0] subtexel;
  output reg [CPT_TEXEL_W-1:0] texel;

  function [FRAC_W-1:0] snorm_fraction;
    input [7:0] code;
    reg [6:0] magnitude;
    begin
      if (code == 8'h80) magnitude = 7'd127;
      else if (code[7]) magnitude = 7'd0 - code[6:0];
      else magnitude = code[6:0];
      snorm_fraction = {magnitude, magnitude, magnitude, magnitude, magnitude[6:3]};
    end
  endfunction

  // channel fields
  wire [7:0] byte_r = element[7:0];
  wire [7:0] byte_g = element[15:8];
  wire [7:0] byte_b = element[23:16];
  wire [7:0] byte_a = element[31:24];
  wire [9:0] ten_r = element[9:0];
  wire [9:0] ten_g = element[19:10];
  wire [9:0] ten_b = element[29:20];
  wire [1:0] two_a = element[31:30];
  wire [15:0] word_r = element[15:0];
  wire [15:0] word_g = element[31:16];

  // repeated codes per channel
  reg [FRAC_W-1:0] frac_r;
  reg [FRAC_W-1:0] frac_g;
  reg [FRAC_W-1:0] frac_b;
  reg [FRAC_W-1:0] frac_a;
  reg negative_r;
  reg negative_g;
  reg negative_b;
  reg negative_a;

  always @(*) begin
    frac_r = {FRAC_W{1'b0}};
    frac_g = {FRAC_W{1'b0}};
    frac_b = {FRAC_W{1'b0}};
    frac_a = {FRAC_W{1'b0}};
    negative_r = 1'b0;
    negative_g = 1'b0;
    negative_b = 1'b0;
    negative_a = 1'b0;
    case (format)
      CPT_FMT_RGBA8_UNORM, CPT_FMT_RGBA8_SRGB: begin
        frac_r = {4{byte_r}};
        frac_g = {4{byte_g}};
        frac_b = {4{byte_b}};
        frac_a = {4{byte_a}};
      end
      CPT_FMT_RGBA8_SNORM: begin
        frac_r = snorm_fraction(byte_r);
        frac_g = snorm_fraction(byte_g);
        frac_b = snorm_fraction(byte_b);
        frac_a = snorm_fraction(byte_a);
        negative_r = byte_r[7];
        negative_g = byte_g[7];
        negative_b = byte_b[7];
        negative_a = byte_a[7];
      end
      CPT_FMT_RGB10A2: begin
        frac_r = {ten_r, ten_r, ten_r, ten_r[9:8]};
        frac_g = {ten_g, ten_g, ten_g, ten_g[9:8]};
        frac_b = {ten_b, ten_b, ten_b, ten_b[9:8]};
        frac_a = {16{two_a}};
      end
      CPT_FMT_RG16: begin
        frac_r = {2{word_r}};
        frac_g = {2{word_g}};
      end
      default: ;
    endcase
  end

  // normalized channels
  wire [CPT_FP16_W-1:0] norm_r;
  wire [CPT_FP16_W-1:0] norm_g;
  wire [CPT_FP16_W-1:0] norm_b;
  wire [CPT_FP16_W-1:0] norm_a;

  cpt_fmt_norm u_norm_r (
      .fraction(frac_r),
      .negative(negative_r),
      .half(norm_r)
  );

  cpt_fmt_norm u_norm_g (
      .fraction(frac_g),
      .negative(negative_g),
      .half(norm_g)
  );

  cpt_fmt_norm u_norm_b (
      .fraction(frac_b),
      .negative(negative_b),
      .half(norm_b)
  );

  cpt_fmt_norm u_norm_a (
      .fraction(frac_a),
      .negative(negative_a),
      .half(norm_a)
  );

  // srgb colour channels
  wire [CPT_FP16_W-1:0] srgb_r;
  wire [CPT_FP16_W-1:0] srgb_g;
  wire [CPT_FP16_W-1:0] srgb_b;

  cpt_fmt_srgb_table u_srgb_r (
      .code(byte_r),
      .half(srgb_r)
  );

  cpt_fmt_srgb_table u_srgb_g (
      .code(byte_g),
      .half(srgb_g)
  );

  cpt_fmt_srgb_table u_srgb_b (
      .code(byte_b),
      .half(srgb_b)
  );

  // block formats
  wire [4*CODE_W-1:0] color_code;
  wire [CODE_W-1:0] channel_code0;
  wire [CODE_W-1:0] channel_code1;
  wire color_upper = format == CPT_FMT_BC3;

  cpt_fmt_bc_color u_color (
      .block(color_upper ? element[CPT_ELEM_W-1:BLOCK_W] : element[BLOCK_W-1:0]),
      .index(subtexel),
      .four_only(color_upper),
      .code(color_code)
  );

  cpt_fmt_bc_channel u_channel0 (
      .block(element[BLOCK_W-1:0]),
      .index(subtexel),
      .code (channel_code0)
  );

  cpt_fmt_bc_channel u_channel1 (
      .block(element[CPT_ELEM_W-1:BLOCK_W]),
      .index(subtexel),
      .code (channel_code1)
  );

  // r32f, subnormals read as zero
  wire [31:0] single = element[30:23] == 8'd0 ? {element[31], 31'd0} : element[31:0];

  // format select, the block formats leave their four 8-bit codes in the low
  // word and cpt_fmt converts them in the next stage to keep this one short
  always @(*) begin
    case (format)
      CPT_FMT_RGBA8_UNORM, CPT_FMT_RGBA8_SNORM, CPT_FMT_RGB10A2: begin
        texel = {norm_a, norm_b, norm_g, norm_r};
      end
      CPT_FMT_RGBA8_SRGB: texel = {norm_a, srgb_b, srgb_g, srgb_r};
      CPT_FMT_RG16: texel = {HALF_ONE, HALF_ZERO, norm_g, norm_r};
      CPT_FMT_RGBA16F: texel = element[CPT_TEXEL_W-1:0];
      CPT_FMT_R32F: texel = {32'd0, single};
      CPT_FMT_BC1: texel = {32'd0, color_code};
      CPT_FMT_BC3: texel = {32'd0, channel_code0, color_code[3*CODE_W-1:0]};
      CPT_FMT_BC4: texel = {32'd0, CODE_ONE, 16'd0, channel_code0};
      CPT_FMT_BC5: texel = {32'd0, CODE_ONE, 8'd0, channel_code1, channel_code0};
      default: texel = {CPT_TEXEL_W{1'b0}};
    endcase
  end

endmodule
