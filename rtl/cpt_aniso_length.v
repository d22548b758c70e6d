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
  localparam [EXP_W-1:0] MAX_GAP = 8'd12;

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
  wire [MANT_W-1:0] minor_b = ((minor_exp == 8'd0) || (exp_gap >= MAX_GAP)) ? 12'd0 :
      minor_mant >> exp_gap[GAP_W-1:0];

  // two-part linear length, 2^18 <= length < 2^20
  wire short_branch = {minor_b, 3'b0} < ({3'b0, major_mant} * 15'd3);
  wire [LEN_W-1:0] length_short = {1'b0, major_mant, 7'b0} + {8'b0, minor_b} * 20'd20;
  wire [LEN_W-1:0] length_long = {8'b0, major_mant} * 20'd109 + {8'b0, minor_b} * 20'd70;
  wire [LEN_W-1:0] length = short_branch ? length_short : length_long;

  // radius with the leading one at bit 8
  wire is_zero = (major_exp == 8'd0);
  wire length_high = length[LEN_W-1];

  assign radius_exp  = is_zero ? 8'd0 : major_exp + {7'b0, length_high};
  assign radius_mant = is_zero ? 9'd0 : (length_high ? length[19:11] : length[18:10]);

endmodule
