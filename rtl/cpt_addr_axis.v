module cpt_addr_axis (
    clk,
    coord_s1,
    wrap_s1,
    fixed_s1,
    cube_s1,
    other_s1,
    swap_s1,
    keep_top_s1,
    keep_low_s1,
    negate_s1,
    centre_s1,
    point_s2,
    point_s3,
    repeat_s3,
    border_s3,
    size_s2,
    low_s3,
    high_s3,
    low_out_s3,
    high_out_s3,
    low_rev_s3,
    high_rev_s3,
    low_below_s3,
    low_above_s3,
    high_above_s3,
    size_m1_s3,
    frac_s3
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
  input cube_s1;
  input [M_W-1:0] other_s1;
  input swap_s1;
  input keep_top_s1;
  input keep_low_s1;
  input negate_s1;
  input centre_s1;
  input point_s2;
  input point_s3;
  input repeat_s3;
  input border_s3;
  input [LEVELS*SIZE_W-1:0] size_s2;
  output [LEVELS*COORD_W-1:0] low_s3;
  output [LEVELS*COORD_W-1:0] high_s3;
  output [LEVELS-1:0] low_out_s3;
  output [LEVELS-1:0] high_out_s3;
  output [LEVELS*COORD_W-1:0] low_rev_s3;
  output [LEVELS*COORD_W-1:0] high_rev_s3;
  output [LEVELS-1:0] low_below_s3;
  output [LEVELS-1:0] low_above_s3;
  output [LEVELS-1:0] high_above_s3;
  output [LEVELS*COORD_W-1:0] size_m1_s3;
  output [LEVELS*FRAC_W-1:0] frac_s3;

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

  // folded cube coordinate in [0, 2^32]; a negated operand is complemented here and
  // the missing 2^32 - x terms are added back through the product's correction row
  localparam [FOLD_W-1:0] CENTRE = {2'b01, {(FIX_W - 1) {1'b0}}};
  wire [M_W-1:0] source_s1 = swap_s1 ? other_s1 : border_s1;
  wire [FOLD_W-1:0] kept_s1 = centre_s1 ? CENTRE : {
    keep_top_s1 && source_s1[M_W-1], keep_low_s1 ? source_s1[FIX_W-1:0] : {FIX_W{1'b0}}
  };
  wire negate_used_s1 = cube_s1 && negate_s1;
  wire [FOLD_W-1:0] folded_s1 = kept_s1 ^ {FOLD_W{negate_used_s1}};
  wire [M_W-1:0] flat_s1 = (wrap_s1 == CPT_WRAP_BORDER) ? border_s1 : wrapped_s1;

  reg [M_W-1:0] operand_s2;
  reg negate_s2;
  always @(posedge clk) begin
    operand_s2 <= cube_s1 ? {1'b0, folded_s1} : flat_s1;
    negate_s2  <= negate_used_s1;
  end

  // texel position per level
  localparam [PROD_W-1:0] HALF_TEXEL = {{(PROD_W - FIX_W) {1'b0}}, 1'b1, {(FIX_W - 1) {1'b0}}};

  wire [PROD_W-1:0] operand_wide_s2 = {{(PROD_W - M_W) {1'b0}}, operand_s2};
  localparam [PROD_W-1:0] CORRECTION_CARRY = {{(PROD_W - FIX_W - 1) {1'b0}}, 1'b1, {FIX_W{1'b0}}};
  reg [LEVELS*SIZE_W-1:0] size_s3;
  reg [INDEX_W-1:0] index_s3[0:LEVELS-1];
  reg [FRAC_W-1:0] fraction_s3[0:LEVELS-1];

  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_level
      wire [SIZE_W-1:0] size = size_s2[j*SIZE_W+:SIZE_W];

      // (2^32 - x) * size = ~x * size + size - 2^32 * size, modulo 2^PROD_W, where
      // -2^32 * size is ~size * 2^32 + 2^32, so the row needs no adder of its own
      wire [SIZE_W:0] size_inverted = ~{1'b0, size};
      wire [PROD_W-1:0] correction = negate_s2 ?
          {size_inverted, {(FIX_W - SIZE_W) {1'b0}}, size} : {PROD_W{1'b0}};
      wire [PROD_W-1:0] rounding = (point_s2 ? {PROD_W{1'b0}} : HALF_TEXEL) |
          (negate_s2 ? CORRECTION_CARRY : {PROD_W{1'b0}});
      // bits below the fraction are dropped
      // verilator lint_off UNUSEDSIGNAL
      wire [PROD_W-1:0] position_s2 = operand_wide_s2 * {{(PROD_W - SIZE_W) {1'b0}}, size} +
          correction + rounding;
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        size_s3[j*SIZE_W+:SIZE_W] <= size;
        index_s3[j] <= position_s2[PROD_W-1:FIX_W];
        fraction_s3[j] <= point_s2 ? {FRAC_W{1'b0}} : position_s2[FIX_W-1-:FRAC_W];
      end

      // integer wrap of -1 and size
      wire [INDEX_W-1:0] index = index_s3[j];
      wire [INDEX_W-1:0] size_wide = {1'b0, size_s3[j*SIZE_W+:SIZE_W]};
      wire [INDEX_W-1:0] size_m1 = size_wide - 1'b1;
      wire [INDEX_W-1:0] index_m1 = index - 1'b1;
      wire at_zero = (index == {INDEX_W{1'b0}});
      wire at_size = (index == size_wide);
      // a wrapped index is below the size, so the top bits are always clear
      // verilator lint_off UNUSEDSIGNAL
      wire [INDEX_W-1:0] high = at_size ? (repeat_s3 ? {INDEX_W{1'b0}} : size_m1) : index;
      wire [INDEX_W-1:0] low = at_zero ? (repeat_s3 ? size_m1 : {INDEX_W{1'b0}}) : index_m1;

      // border indices are offset by the size, x1 = index - size and x0 = x1 - 1
      wire [INDEX_W-1:0] size_twice = {size_s3[j*SIZE_W+:SIZE_W], 1'b0};
      wire [INDEX_W-1:0] border_high = index - size_wide;
      wire [INDEX_W-1:0] border_low = border_high - 1'b1;
      // verilator lint_on UNUSEDSIGNAL
      wire high_inside = (index >= size_wide) && (index < size_twice);
      wire low_inside = (index > size_wide) && (index <= size_twice);
      wire high_out = border_s3 && !high_inside;
      wire low_out = border_s3 && !low_inside;

      // an outside texel takes index 0 so that its address stays inside the level
      wire [COORD_W-1:0] high_coord = border_s3 ? (high_out ? {COORD_W{1'b0}} : border_high[COORD_W-1:0]) :
          high[COORD_W-1:0];
      wire [COORD_W-1:0] low_coord = border_s3 ? (low_out ? {COORD_W{1'b0}} : border_low[COORD_W-1:0]) :
          low[COORD_W-1:0];

      // point sampling reads only x0, and x1 repeats it so every texel stays inside the level
      wire [COORD_W-1:0] first_coord = point_s3 ? high_coord : low_coord;
      assign high_s3[j*COORD_W+:COORD_W] = high_coord;
      assign low_s3[j*COORD_W+:COORD_W] = first_coord;
      assign high_out_s3[j] = high_out;
      assign low_out_s3[j] = point_s3 ? high_out : low_out;
      assign frac_s3[j*FRAC_W+:FRAC_W] = fraction_s3[j];

      // cube faces: texels one past either edge, and the mirrored index w' = size - 1 - w
      // that the edge table asks for along a reversed edge
      assign low_below_s3[j] = !point_s3 && at_zero;
      assign low_above_s3[j] = point_s3 && at_size;
      assign high_above_s3[j] = at_size;
      assign low_rev_s3[j*COORD_W+:COORD_W] = size_m1[COORD_W-1:0] - first_coord;
      assign high_rev_s3[j*COORD_W+:COORD_W] = size_m1[COORD_W-1:0] - high_coord;
      assign size_m1_s3[j*COORD_W+:COORD_W] = size_m1[COORD_W-1:0];
    end
  endgenerate

endmodule
