module cpt_fmt_texel (
    clk,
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
  localparam CHANNELS = 4;
  localparam SLOT_W = CPT_FP16_W;
  localparam BLOCK_W = 64;
  localparam CODE_W = 8;
  localparam MAGNITUDE_W = 7;
  localparam [CODE_W-1:0] CODE_ONE = 8'd255;

  // source of each channel's normalizer in stage 1
  localparam SOURCE_W = 3;
  localparam [SOURCE_W-1:0] SOURCE_PASS = 3'd0;
  localparam [SOURCE_W-1:0] SOURCE_CODE = 3'd1;
  localparam [SOURCE_W-1:0] SOURCE_SNORM = 3'd2;
  localparam [SOURCE_W-1:0] SOURCE_TEN = 3'd3;
  localparam [SOURCE_W-1:0] SOURCE_TWO = 3'd4;
  localparam [SOURCE_W-1:0] SOURCE_WORD = 3'd5;

  input clk;
  input [FMT_W-1:0] format;
  input [CPT_ELEM_W-1:0] element;
  input [SB_SUB_W-1:0] subtexel;
  output [CPT_TEXEL_W-1:0] texel;

  // snorm code as its magnitude in the low bits and its sign in the top bit of a slot
  function [SLOT_W-1:0] snorm_slot;
    input [CODE_W-1:0] code;
    reg [MAGNITUDE_W-1:0] magnitude;
    begin
      if (code == 8'h80) magnitude = 7'd127;
      else if (code[7]) magnitude = 7'd0 - code[6:0];
      else magnitude = code[6:0];
      snorm_slot = {code[7], {(SLOT_W - MAGNITUDE_W - 1) {1'b0}}, magnitude};
    end
  endfunction

  function [SLOT_W-1:0] code_slot;
    input [CODE_W-1:0] code;
    begin
      code_slot = {{(SLOT_W - CODE_W) {1'b0}}, code};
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
  wire [CHANNELS*CODE_W-1:0] color_code;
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

  // stage 0: codes in one 16-bit slot per channel, or the finished value where
  // nothing is left to normalize (rgba16f, r32f and the srgb colour channels)
  reg [CPT_TEXEL_W-1:0] slots_s0;

  always @(*) begin
    case (format)
      CPT_FMT_RGBA8_UNORM: begin
        slots_s0 = {code_slot(byte_a), code_slot(byte_b), code_slot(byte_g), code_slot(byte_r)};
      end
      CPT_FMT_RGBA8_SRGB: slots_s0 = {code_slot(byte_a), srgb_b, srgb_g, srgb_r};
      CPT_FMT_RGBA8_SNORM: begin
        slots_s0 = {snorm_slot(byte_a), snorm_slot(byte_b), snorm_slot(byte_g), snorm_slot(byte_r)};
      end
      CPT_FMT_RGB10A2: begin
        slots_s0 = {14'd0, two_a, 6'd0, ten_b, 6'd0, ten_g, 6'd0, ten_r};
      end
      CPT_FMT_RG16: slots_s0 = {code_slot(CODE_ONE), 16'd0, word_g, word_r};
      CPT_FMT_RGBA16F: slots_s0 = element[CPT_TEXEL_W-1:0];
      CPT_FMT_R32F: slots_s0 = {32'd0, single};
      CPT_FMT_BC1: begin
        slots_s0 = {
          code_slot(color_code[3*CODE_W+:CODE_W]),
          code_slot(color_code[2*CODE_W+:CODE_W]),
          code_slot(color_code[CODE_W+:CODE_W]),
          code_slot(color_code[0+:CODE_W])
        };
      end
      CPT_FMT_BC3: begin
        slots_s0 = {
          code_slot(channel_code0),
          code_slot(color_code[2*CODE_W+:CODE_W]),
          code_slot(color_code[CODE_W+:CODE_W]),
          code_slot(color_code[0+:CODE_W])
        };
      end
      CPT_FMT_BC4: slots_s0 = {code_slot(CODE_ONE), 32'd0, code_slot(channel_code0)};
      CPT_FMT_BC5: begin
        slots_s0 = {code_slot(CODE_ONE), 16'd0, code_slot(channel_code1), code_slot(channel_code0)};
      end
      default: slots_s0 = {CPT_TEXEL_W{1'b0}};
    endcase
  end

  reg [FMT_W-1:0] format_s1_q;
  reg [CPT_TEXEL_W-1:0] slots_s1_q;

  always @(posedge clk) begin
    format_s1_q <= format;
    slots_s1_q  <= slots_s0;
  end

  // stage 1: normalizer sources by format
  reg [SOURCE_W-1:0] source_rg_s1;
  reg [SOURCE_W-1:0] source_b_s1;
  reg [SOURCE_W-1:0] source_a_s1;

  always @(*) begin
    case (format_s1_q)
      CPT_FMT_RGBA8_UNORM, CPT_FMT_BC1, CPT_FMT_BC3, CPT_FMT_BC4, CPT_FMT_BC5: begin
        source_rg_s1 = SOURCE_CODE;
        source_b_s1  = SOURCE_CODE;
        source_a_s1  = SOURCE_CODE;
      end
      CPT_FMT_RGBA8_SRGB: begin
        source_rg_s1 = SOURCE_PASS;
        source_b_s1  = SOURCE_PASS;
        source_a_s1  = SOURCE_CODE;
      end
      CPT_FMT_RGBA8_SNORM: begin
        source_rg_s1 = SOURCE_SNORM;
        source_b_s1  = SOURCE_SNORM;
        source_a_s1  = SOURCE_SNORM;
      end
      CPT_FMT_RGB10A2: begin
        source_rg_s1 = SOURCE_TEN;
        source_b_s1  = SOURCE_TEN;
        source_a_s1  = SOURCE_TWO;
      end
      CPT_FMT_RG16: begin
        source_rg_s1 = SOURCE_WORD;
        source_b_s1  = SOURCE_CODE;
        source_a_s1  = SOURCE_CODE;
      end
      default: begin
        source_rg_s1 = SOURCE_PASS;
        source_b_s1  = SOURCE_PASS;
        source_a_s1  = SOURCE_PASS;
      end
    endcase
  end

  // stage 1: one normalizer per channel, the code repeated to 32 bits
  genvar channel;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      wire [SLOT_W-1:0] slot = slots_s1_q[channel*SLOT_W+:SLOT_W];
      wire [SOURCE_W-1:0] source = (channel == 3) ? source_a_s1 :
          (channel == 2) ? source_b_s1 : source_rg_s1;
      reg [FRAC_W-1:0] fraction;
      wire [CPT_FP16_W-1:0] half;

      always @(*) begin
        case (source)
          SOURCE_SNORM: begin
            fraction = {
              slot[MAGNITUDE_W-1:0],
              slot[MAGNITUDE_W-1:0],
              slot[MAGNITUDE_W-1:0],
              slot[MAGNITUDE_W-1:0],
              slot[MAGNITUDE_W-1-:4]
            };
          end
          SOURCE_TEN: fraction = {slot[9:0], slot[9:0], slot[9:0], slot[9:8]};
          SOURCE_TWO: fraction = {16{slot[1:0]}};
          SOURCE_WORD: fraction = {2{slot}};
          default: fraction = {4{slot[CODE_W-1:0]}};
        endcase
      end

      cpt_fmt_norm u_norm (
          .fraction(fraction),
          .negative((source == SOURCE_SNORM) && slot[SLOT_W-1]),
          .half(half)
      );

      assign texel[channel*SLOT_W+:SLOT_W] = (source == SOURCE_PASS) ? slot : half;
    end
  endgenerate

endmodule
