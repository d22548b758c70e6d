module cpt_aniso_length (
    first_exp,
    first_mant,
    second_exp,
    second_mant,
    radius_exp,
    radius_mant
);

  localparam EXP_W = 8;
  localparam MANT_W = 12;
  localparam GAP_W = 4;
  localparam LEN_W = 20;
  localparam RADIUS_W = 9;
  localparam PAD_W = LEN_W - MANT_W;
  localparam [EXP_W-1:0] MAX_GAP = MANT_W;

  // L = 128 mA + 20 b when 8 b < 3 mA, else 109 mA + 70 b
  localparam SHORT_SHIFT = 7;
  localparam [LEN_W-1:0] SHORT_MINOR = 20;
  localparam [LEN_W-1:0] LONG_MAJOR = 109;
  localparam [LEN_W-1:0] LONG_MINOR = 70;
  localparam BRANCH_SHIFT = 3;
  localparam BRANCH_W = MANT_W + BRANCH_SHIFT;
  localparam [BRANCH_W-1:0] BRANCH_MAJOR = 3;

  // setup exponents are biased by 128 and 0 marks a zero part
  input [EXP_W-1:0] first_exp;
  input [MANT_W-1:0] first_mant;
  input [EXP_W-1:0] second_exp;
  input [MANT_W-1:0] second_mant;
  output [EXP_W-1:0] radius_exp;
  output [RADIUS_W-1:0] radius_mant;

  // order the parts
  wire first_larger = {first_exp, first_mant} >= {second_exp, second_mant};
  wire [EXP_W-1:0] major_exp = first_larger ? first_exp : second_exp;
  wire [MANT_W-1:0] major_mant = first_larger ? first_mant : second_mant;
  wire [EXP_W-1:0] minor_exp = first_larger ? second_exp : first_exp;
  wire [MANT_W-1:0] minor_mant = first_larger ? second_mant : first_mant;
  wire [EXP_W-1:0] exp_gap = major_exp - minor_exp;
  wire [MANT_W-1:0] minor_b = ((minor_exp == {EXP_W{1'b0}}) || (exp_gap >= MAX_GAP)) ?
      {MANT_W{1'b0}} : minor_mant >> exp_gap[GAP_W-1:0];

  // two-part linear length, 2^18 <= length < 2^20
  wire short_branch = {minor_b, {BRANCH_SHIFT{1'b0}}} <
      ({{BRANCH_SHIFT{1'b0}}, major_mant} * BRANCH_MAJOR);
  wire [LEN_W-1:0] length_short =
      {{(PAD_W - SHORT_SHIFT) {1'b0}}, major_mant, {SHORT_SHIFT{1'b0}}} +
      {{PAD_W{1'b0}}, minor_b} * SHORT_MINOR;
  wire [LEN_W-1:0] length_long = {{PAD_W{1'b0}}, major_mant} * LONG_MAJOR +
      {{PAD_W{1'b0}}, minor_b} * LONG_MINOR;
  wire [LEN_W-1:0] length = short_branch ? length_short : length_long;

  // radius with the leading one at bit 8
  wire is_zero = (major_exp == {EXP_W{1'b0}});
  wire length_high = length[LEN_W-1];

  assign radius_exp = is_zero ? {EXP_W{1'b0}} : major_exp + {{(EXP_W - 1) {1'b0}}, length_high};
  assign radius_mant = is_zero ? {RADIUS_W{1'b0}} :
      (length_high ? length[LEN_W-1-:RADIUS_W] : length[LEN_W-2-:RADIUS_W]);

endmodule
