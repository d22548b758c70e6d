module cpt_fmt_texel (
    clk,
    format_select,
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
  localparam FORMATS = CPT_FMT_LAST + 1;
  localparam CHANNELS = 4;
  localparam SLOT_W = CPT_FP16_W;
  localparam BLOCK_W = 64;
  localparam CODE_W = 8;
  localparam MAGNITUDE_W = 7;
  localparam [CODE_W-1:0] CODE_ONE = 8'd255;
  localparam [SLOT_W-1:0] HALF_ONE = 16'h3c00;
  localparam WIDTHS = 5;
  localparam WIDTH_2 = 0;
  localparam WIDTH_7 = 1;
  localparam WIDTH_8 = 2;
  localparam WIDTH_10 = 3;
  localparam WIDTH_16 = 4;

  input clk;
  input [FORMATS-1:0] format_select;
  input [CPT_ELEM_W-1:0] element;
  input [SB_SUB_W-1:0] subtexel;
  output [CPT_TEXEL_W-1:0] texel;

  // codes sit in the top bits of a 16-bit slot, the rest clear
  function [SLOT_W-1:0] byte_slot;
    input [CODE_W-1:0] value;
    begin
      byte_slot = {value, {(SLOT_W - CODE_W) {1'b0}}};
    end
  endfunction

  function [SLOT_W-1:0] snorm_slot;
    input [CODE_W-1:0] value;
    reg [MAGNITUDE_W-1:0] magnitude;
    begin
      if (value == 8'h80) magnitude = 7'd127;
      else if (value[7]) magnitude = 7'd0 - value[6:0];
      else magnitude = value[6:0];
      snorm_slot = {magnitude, {(SLOT_W - MAGNITUDE_W) {1'b0}}};
    end
  endfunction

  function format_bit;
    input [FORMATS-1:0] select;
    input [FMT_W-1:0] format;
    begin
      format_bit = |(select & ({{(FORMATS - 1) {1'b0}}, 1'b1} << format));
    end
  endfunction

  // format selects
  wire unorm_format = format_bit(format_select, CPT_FMT_RGBA8_UNORM);
  wire snorm_format = format_bit(format_select, CPT_FMT_RGBA8_SNORM);
  wire srgb_format = format_bit(format_select, CPT_FMT_RGBA8_SRGB);
  wire ten_format = format_bit(format_select, CPT_FMT_RGB10A2);
  wire word_format = format_bit(format_select, CPT_FMT_RG16);
  wire half_format = format_bit(format_select, CPT_FMT_RGBA16F);
  wire single_format = format_bit(format_select, CPT_FMT_R32F);
  wire bc1_format = format_bit(format_select, CPT_FMT_BC1);
  wire bc3_format = format_bit(format_select, CPT_FMT_BC3);
  wire bc4_format = format_bit(format_select, CPT_FMT_BC4);
  wire bc5_format = format_bit(format_select, CPT_FMT_BC5);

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

  // r32f, subnormals read as zero
  wire [31:0] single = element[30:23] == 8'd0 ? {element[31], 31'd0} : element[31:0];

  // texel formats, slots of codes or of finished values
  wire [CHANNELS*SLOT_W-1:0] unorm_code = {
    byte_slot(byte_a), byte_slot(byte_b), byte_slot(byte_g), byte_slot(byte_r)
  };
  wire [CHANNELS*SLOT_W-1:0] snorm_code = {
    snorm_slot(byte_a), snorm_slot(byte_b), snorm_slot(byte_g), snorm_slot(byte_r)
  };
  wire [CHANNELS*SLOT_W-1:0] srgb_code = {byte_slot(byte_a), srgb_b, srgb_g, srgb_r};
  wire [CHANNELS*SLOT_W-1:0] ten_code = {two_a, 14'd0, ten_b, 6'd0, ten_g, 6'd0, ten_r, 6'd0};
  wire [CHANNELS*SLOT_W-1:0] word_code = {HALF_ONE, 16'd0, word_g, word_r};

  wire [CHANNELS*SLOT_W-1:0] texel_code =
      ({CHANNELS * SLOT_W{unorm_format}} & unorm_code) |
      ({CHANNELS * SLOT_W{snorm_format}} & snorm_code) |
      ({CHANNELS * SLOT_W{srgb_format}} & srgb_code) |
      ({CHANNELS * SLOT_W{ten_format}} & ten_code) |
      ({CHANNELS * SLOT_W{word_format}} & word_code) |
      ({CHANNELS * SLOT_W{half_format}} & element[CHANNELS*SLOT_W-1:0]) |
      ({CHANNELS * SLOT_W{single_format}} & {32'd0, single});
  wire [CHANNELS-1:0] texel_negative = {CHANNELS{snorm_format}} &
      {byte_a[7], byte_b[7], byte_g[7], byte_r[7]};

  // block formats
  wire [CHANNELS*CODE_W-1:0] color_code;
  wire [CODE_W-1:0] channel_code0;
  wire [CODE_W-1:0] channel_code1;
  wire color_upper = bc3_format;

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

  // the block codes come last and pass only two selects, because the BC interpolation
  // paths are the longest of the stage
  wire block_format = bc1_format | bc3_format | bc4_format | bc5_format;
  wire channel_format = bc4_format | bc5_format;
  wire [CODE_W-1:0] block_red = channel_format ? channel_code0 : color_code[0+:CODE_W];
  wire [CODE_W-1:0] block_green = bc5_format ? channel_code1 :
      bc4_format ? {CODE_W{1'b0}} : color_code[CODE_W+:CODE_W];
  wire [CODE_W-1:0] block_blue = channel_format ? {CODE_W{1'b0}} : color_code[2*CODE_W+:CODE_W];
  wire [CODE_W-1:0] block_alpha = bc1_format ? color_code[3*CODE_W+:CODE_W] :
      bc3_format ? channel_code0 : CODE_ONE;

  wire [CHANNELS*SLOT_W-1:0] block_code = {
    block_alpha, 8'd0, block_blue, 8'd0, block_green, 8'd0, block_red, 8'd0
  };
  wire [CHANNELS*SLOT_W-1:0] code_s0 = block_format ? block_code : texel_code;

  // code width of the colour and alpha channels, none where the slot holds the value
  reg [WIDTHS-1:0] color_width_s0;
  reg [WIDTHS-1:0] alpha_width_s0;

  always @(*) begin
    color_width_s0 = {WIDTHS{1'b0}};
    alpha_width_s0 = {WIDTHS{1'b0}};
    color_width_s0[WIDTH_7] = snorm_format;
    color_width_s0[WIDTH_8] = unorm_format | block_format;
    color_width_s0[WIDTH_10] = ten_format;
    color_width_s0[WIDTH_16] = word_format;
    alpha_width_s0[WIDTH_2] = ten_format;
    alpha_width_s0[WIDTH_7] = snorm_format;
    alpha_width_s0[WIDTH_8] = unorm_format | srgb_format | block_format;
  end

  // stage 1
  reg [CHANNELS*SLOT_W-1:0] s1_code_q;
  reg [CHANNELS-1:0] s1_negative_q;
  reg [WIDTHS-1:0] s1_color_width_q;
  reg [WIDTHS-1:0] s1_alpha_width_q;

  always @(posedge clk) begin
    s1_code_q <= code_s0;
    s1_negative_q <= texel_negative;
    s1_color_width_q <= color_width_s0;
    s1_alpha_width_q <= alpha_width_s0;
  end

  // one normalizer per channel, shared by every format
  genvar channel;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [SLOT_W-1:0] code = s1_code_q[channel*SLOT_W+:SLOT_W];
      wire [WIDTHS-1:0] width = channel == CHANNELS - 1 ? s1_alpha_width_q : s1_color_width_q;
      wire [SLOT_W-1:0] half;

      cpt_fmt_norm u_norm (
          .code(code),
          .width(width),
          .negative(s1_negative_q[channel]),
          .half(half)
      );

      assign texel[channel*SLOT_W+:SLOT_W] = width == {WIDTHS{1'b0}} ? code : half;
    end
  endgenerate

endmodule
