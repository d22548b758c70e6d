module cpt_addr_axis (
    clk,
    coord_s1,
    wrap_s1,
    fixed_s1,
    depth_s1,
    above_s1,
    cube_s1,
    fold_s3,
    fold_operand_s3,
    fold_negate_s3,
    point_s3,
    point_s4,
    repeat_s4,
    border_s4,
    size_s2,
    low_s4,
    high_s4,
    low_out_s4,
    high_out_s4,
    low_rev_s4,
    high_rev_s4,
    low_below_s4,
    low_above_s4,
    high_above_s4,
    size_m1_s4,
    level_size_s4,
    frac_s4
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FP_W = 32;
  localparam EXP_W = 8;
  localparam MANT_W = 24;
  localparam WRAP_W = 2;
  localparam LEVELS = 2;
  localparam SIZE_W = 15;
  localparam INDEX_W = SIZE_W + 1;
  localparam COORD_W = 14;
  localparam FRAC_W = CPT_FRAC_W;
  localparam FIX_W = 32;
  localparam MAG_W = FIX_W + 1;
  localparam M_W = FIX_W + 2;
  localparam FOLD_W = FIX_W + 1;
  localparam DEPTH_W = FIX_W + 1;
  localparam SHIFT_W = MAG_W + MANT_W;
  localparam PROD_W = M_W + SIZE_W - 1;

  // exponents that bound the exact conversion
  localparam [EXP_W-1:0] EXP_FRAC_ONLY = 8'd94;
  localparam [EXP_W-1:0] EXP_ONE = 8'd127;
  localparam [EXP_W-1:0] EXP_TWO = 8'd128;
  localparam [EXP_W-1:0] EXP_INT_ONLY = 8'd150;

  input clk;
  input [FP_W-1:0] coord_s1;
  input [WRAP_W-1:0] wrap_s1;
  output [M_W-1:0] fixed_s1;
  output [DEPTH_W-1:0] depth_s1;
  output above_s1;
  input cube_s1;
  input fold_s3;
  input [FOLD_W-1:0] fold_operand_s3;
  input fold_negate_s3;
  input point_s3;
  input point_s4;
  input repeat_s4;
  input border_s4;
  input [LEVELS*SIZE_W-1:0] size_s2;
  output [LEVELS*COORD_W-1:0] low_s4;
  output [LEVELS*COORD_W-1:0] high_s4;
  output [LEVELS-1:0] low_out_s4;
  output [LEVELS-1:0] high_out_s4;
  output [LEVELS*COORD_W-1:0] low_rev_s4;
  output [LEVELS*COORD_W-1:0] high_rev_s4;
  output [LEVELS-1:0] low_below_s4;
  output [LEVELS-1:0] low_above_s4;
  output [LEVELS-1:0] high_above_s4;
  output [LEVELS*COORD_W-1:0] size_m1_s4;
  output [LEVELS*SIZE_W-1:0] level_size_s4;
  output [LEVELS*FRAC_W-1:0] frac_s4;

  // fp32 fields
  wire sign_s1 = coord_s1[FP_W-1];
  wire [EXP_W-1:0] exponent_s1 = coord_s1[FP_W-2-:EXP_W];
  wire [MANT_W-2:0] fraction_s1 = coord_s1[MANT_W-2:0];
  wire [MANT_W-1:0] mantissa_s1 = {1'b1, fraction_s1};
  wire nonzero_s1 = (exponent_s1 != {EXP_W{1'b0}});
  wire nan_s1 = (&exponent_s1) && (fraction_s1 != {(MANT_W - 1) {1'b0}});
  wire below_one_s1 = (exponent_s1 < EXP_FRAC_ONLY);
  wire in_range_s1 = nonzero_s1 && !below_one_s1 && (exponent_s1 <= EXP_INT_ONLY);
  wire at_least_one_s1 = (exponent_s1 >= EXP_ONE);
  wire at_least_two_s1 = (exponent_s1 >= EXP_TWO);

  // |coord| * 2^32, integer bits 32:0 and a sticky bit for the rest
  wire [5:0] shift_s1 = exponent_s1[5:0] - EXP_FRAC_ONLY[5:0];
  wire [SHIFT_W-1:0] shifted_s1 = {{(SHIFT_W - MANT_W) {1'b0}}, mantissa_s1} << shift_s1;
  wire [MAG_W-1:0] magnitude_s1 = in_range_s1 ? shifted_s1[SHIFT_W-1:MANT_W] : {MAG_W{1'b0}};
  wire shifted_out_s1 = (shifted_s1[MANT_W-1:0] != {MANT_W{1'b0}});
  wire sticky_s1 = below_one_s1 ? nonzero_s1 : (in_range_s1 && shifted_out_s1);
  wire [FIX_W-1:0] low_bits_s1 = magnitude_s1[FIX_W-1:0];
  wire odd_bit_s1 = magnitude_s1[FIX_W];
  wire low_zero_s1 = (low_bits_s1 == {FIX_W{1'b0}});
  wire low_ones_s1 = (&low_bits_s1);

  // wrap as one conditional negation of the magnitude
  reg invert_s1;
  reg carry_s1;
  reg full_s1;
  reg force_zero_s1;
  reg mirror_odd_s1;
  always @(*) begin
    invert_s1 = 1'b0;
    carry_s1 = 1'b0;
    full_s1 = 1'b0;
    force_zero_s1 = nan_s1;
    mirror_odd_s1 = 1'b0;
    case (wrap_s1)
      CPT_WRAP_REPEAT, CPT_WRAP_BORDER: begin
        invert_s1 = sign_s1;
        carry_s1  = sign_s1 && !sticky_s1;
      end
      CPT_WRAP_MIRROR: begin
        if (!sign_s1) begin
          mirror_odd_s1 = odd_bit_s1;
          invert_s1 = mirror_odd_s1;
          carry_s1 = mirror_odd_s1;
          full_s1 = mirror_odd_s1 && low_zero_s1;
        end else begin
          // coord = -(magnitude + sticky), odd is bit 32 of that negation
          mirror_odd_s1 = sticky_s1 ? !odd_bit_s1 : (!odd_bit_s1 ^ low_zero_s1);
          invert_s1 = !mirror_odd_s1;
          carry_s1 = mirror_odd_s1 ? sticky_s1 : !sticky_s1;
          full_s1 = mirror_odd_s1 && (sticky_s1 ? low_ones_s1 : low_zero_s1);
        end
      end
      default: begin
        force_zero_s1 = nan_s1 || (sign_s1 && nonzero_s1);
        full_s1 = !sign_s1 && at_least_one_s1;
      end
    endcase
  end

  localparam [M_W-1:0] ONE = {2'b01, {FIX_W{1'b0}}};
  localparam [M_W-1:0] BORDER_TOP = {2'b10, {FIX_W{1'b1}}};
  wire [FIX_W-1:0] selected_s1 = invert_s1 ? ~low_bits_s1 : low_bits_s1;
  wire [FIX_W-1:0] negated_s1 = selected_s1 + {{(FIX_W - 1) {1'b0}}, carry_s1};
  wire [  M_W-1:0] wrapped_s1 = force_zero_s1 ? {M_W{1'b0}} : full_s1 ? ONE : {2'b00, negated_s1};

  // clamp to border keeps the sign, as U + 2^32 in [0, 3 * 2^32)
  reg  [  M_W-1:0] border_s1;
  always @(*) begin
    if (nan_s1) begin
      border_s1 = ONE;
    end else if (!sign_s1) begin
      border_s1 = at_least_two_s1 ? BORDER_TOP : {odd_bit_s1, !odd_bit_s1, low_bits_s1};
    end else if (at_least_two_s1 || odd_bit_s1) begin
      border_s1 = {M_W{1'b0}};
    end else begin
      border_s1 = {1'b0, low_zero_s1 && !sticky_s1, negated_s1};
    end
  end

  assign fixed_s1 = border_s1;

  // depth past the face of a cube coordinate: -U below it, U - 2^32 above it
  localparam [DEPTH_W-1:0] DEPTH_FULL = {1'b1, {FIX_W{1'b0}}};
  localparam [DEPTH_W-1:0] DEPTH_TOP = {1'b0, {FIX_W{1'b1}}};
  wire below_s1 = sign_s1 && nonzero_s1 && !nan_s1;
  assign above_s1 = !sign_s1 && !nan_s1 &&
      (at_least_two_s1 || ((exponent_s1 == EXP_ONE) && (fraction_s1 != {(MANT_W - 1) {1'b0}})));
  wire [DEPTH_W-1:0] ceiling_s1 = magnitude_s1 + {{(DEPTH_W - 1) {1'b0}}, sticky_s1};
  assign depth_s1 = below_s1 ? (at_least_one_s1 ? DEPTH_FULL : ceiling_s1) :
      above_s1 ? (at_least_two_s1 ? DEPTH_TOP : {1'b0, low_bits_s1}) : {DEPTH_W{1'b0}};

  // a cube coordinate inside its face is U itself, in [0, 2^32]
  wire [M_W-1:0] flat_s1 = cube_s1 ? {1'b0, border_s1[M_W-1], border_s1[FIX_W-1:0]} :
      (wrap_s1 == CPT_WRAP_BORDER) ? border_s1 : wrapped_s1;

  reg [M_W-1:0] flat_s2;
  reg [M_W-1:0] flat_s3;
  always @(posedge clk) begin
    flat_s2 <= flat_s1;
    flat_s3 <= flat_s2;
  end

  // texel position per level; a folded cube operand may come complemented, and the
  // missing 2^32 - x terms are added back through the product's correction row
  localparam [PROD_W-1:0] HALF_TEXEL = {{(PROD_W - FIX_W) {1'b0}}, 1'b1, {(FIX_W - 1) {1'b0}}};
  localparam [PROD_W-1:0] CORRECTION_CARRY = {{(PROD_W - FIX_W - 1) {1'b0}}, 1'b1, {FIX_W{1'b0}}};

  wire [M_W-1:0] operand_s3 = fold_s3 ? {1'b0, fold_operand_s3} : flat_s3;
  wire negate_s3 = fold_s3 && fold_negate_s3;
  wire [PROD_W-1:0] operand_wide_s3 = {{(PROD_W - M_W) {1'b0}}, operand_s3};

  reg [LEVELS*SIZE_W-1:0] size_s3;
  reg [LEVELS*SIZE_W-1:0] size_s4;
  reg [INDEX_W-1:0] index_s4[0:LEVELS-1];
  reg [FRAC_W-1:0] fraction_s4[0:LEVELS-1];

  always @(posedge clk) begin
    size_s3 <= size_s2;
    size_s4 <= size_s3;
  end

  assign level_size_s4 = size_s4;

  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_level
      wire [SIZE_W-1:0] size = size_s3[j*SIZE_W+:SIZE_W];

      // (2^32 - x) * size = ~x * size + size - 2^32 * size, modulo 2^PROD_W, where
      // -2^32 * size is ~size * 2^32 + 2^32, so the row needs no adder of its own
      wire [SIZE_W:0] size_inverted = ~{1'b0, size};
      wire [PROD_W-1:0] correction = negate_s3 ?
          {size_inverted, {(FIX_W - SIZE_W) {1'b0}}, size} : {PROD_W{1'b0}};
      wire [PROD_W-1:0] rounding = (point_s3 ? {PROD_W{1'b0}} : HALF_TEXEL) |
          (negate_s3 ? CORRECTION_CARRY : {PROD_W{1'b0}});
      // bits below the fraction are dropped
      // verilator lint_off UNUSEDSIGNAL
      wire [PROD_W-1:0] position_s3 = operand_wide_s3 * {{(PROD_W - SIZE_W) {1'b0}}, size} +
          correction + rounding;
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        index_s4[j] <= position_s3[PROD_W-1:FIX_W];
        fraction_s4[j] <= point_s3 ? {FRAC_W{1'b0}} : position_s3[FIX_W-1-:FRAC_W];
      end

      // integer wrap of -1 and size
      wire [INDEX_W-1:0] index = index_s4[j];
      wire [INDEX_W-1:0] size_wide = {1'b0, size_s4[j*SIZE_W+:SIZE_W]};
      wire [INDEX_W-1:0] size_m1 = size_wide - 1'b1;
      wire [INDEX_W-1:0] index_m1 = index - 1'b1;
      wire at_zero = (index == {INDEX_W{1'b0}});
      wire at_size = (index == size_wide);
      // a wrapped index is below the size, so the top bits are always clear
      // verilator lint_off UNUSEDSIGNAL
      wire [INDEX_W-1:0] high = at_size ? (repeat_s4 ? {INDEX_W{1'b0}} : size_m1) : index;
      wire [INDEX_W-1:0] low = at_zero ? (repeat_s4 ? size_m1 : {INDEX_W{1'b0}}) : index_m1;

      // border indices are offset by the size, x1 = index - size and x0 = x1 - 1
      wire [INDEX_W-1:0] size_twice = {size_s4[j*SIZE_W+:SIZE_W], 1'b0};
      wire [INDEX_W-1:0] border_high = index - size_wide;
      wire [INDEX_W-1:0] border_low = border_high - 1'b1;
      // verilator lint_on UNUSEDSIGNAL
      wire high_inside = (index >= size_wide) && (index < size_twice);
      wire low_inside = (index > size_wide) && (index <= size_twice);
      wire high_out = border_s4 && !high_inside;
      wire low_out = border_s4 && !low_inside;

      // an outside texel takes index 0 so that its address stays inside the level
      wire [COORD_W-1:0] high_coord = border_s4 ? (high_out ? {COORD_W{1'b0}} : border_high[COORD_W-1:0]) :
          high[COORD_W-1:0];
      wire [COORD_W-1:0] low_coord = border_s4 ? (low_out ? {COORD_W{1'b0}} : border_low[COORD_W-1:0]) :
          low[COORD_W-1:0];

      // point sampling reads only x0, and x1 repeats it so every texel stays inside the level
      wire [COORD_W-1:0] first_coord = point_s4 ? high_coord : low_coord;
      assign high_s4[j*COORD_W+:COORD_W] = high_coord;
      assign low_s4[j*COORD_W+:COORD_W] = first_coord;
      assign high_out_s4[j] = high_out;
      assign low_out_s4[j] = point_s4 ? high_out : low_out;
      assign frac_s4[j*FRAC_W+:FRAC_W] = fraction_s4[j];

      // cube faces: texels one past either edge, and the mirrored index w' = size - 1 - w
      // that the edge table asks for along a reversed edge
      assign low_below_s4[j] = !point_s4 && at_zero;
      assign low_above_s4[j] = point_s4 && at_size;
      assign high_above_s4[j] = at_size;
      assign low_rev_s4[j*COORD_W+:COORD_W] = size_m1[COORD_W-1:0] - first_coord;
      assign high_rev_s4[j*COORD_W+:COORD_W] = size_m1[COORD_W-1:0] - high_coord;
      assign size_m1_s4[j*COORD_W+:COORD_W] = size_m1[COORD_W-1:0];
    end
  endgenerate

endmodule
