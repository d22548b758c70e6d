module cpt_aniso_diag (
    first_sign,
    first_exp,
    first_mant,
    second_sign,
    second_exp,
    second_mant,
    subtract,
    sum_exp,
    sum_mant
);

  localparam SETUP_W = 8;
  localparam SUM_W = 9;
  localparam [SETUP_W-1:0] EXP_SAT = 8'd191;
  localparam [SETUP_W-1:0] EXP_LOW = 8'd2;
  localparam [SETUP_W-1:0] MAX_GAP = 8'd8;

  // setup exponents are biased by 128 and 0 marks a zero part
  input first_sign;
  input [SETUP_W-1:0] first_exp;
  input [SETUP_W-1:0] first_mant;
  input second_sign;
  input [SETUP_W-1:0] second_exp;
  input [SETUP_W-1:0] second_mant;
  input subtract;
  output reg [SETUP_W-1:0] sum_exp;
  output reg [SETUP_W-1:0] sum_mant;

  wire first_zero = (first_exp == 8'd0);
  wire second_zero = (second_exp == 8'd0);

  // order by magnitude, the first operand wins a tie
  wire first_larger = {first_exp, first_mant} >= {second_exp, second_mant};
  wire [SETUP_W-1:0] big_exp = first_larger ? first_exp : second_exp;
  wire [SETUP_W-1:0] big_mant = first_larger ? first_mant : second_mant;
  wire [SETUP_W-1:0] small_exp = first_larger ? second_exp : first_exp;
  wire [SETUP_W-1:0] small_mant = first_larger ? second_mant : first_mant;
  wire [SETUP_W-1:0] exp_gap = big_exp - small_exp;
  wire [SETUP_W-1:0] small_b = (exp_gap >= MAX_GAP) ? 8'd0 : small_mant >> exp_gap[2:0];
  wire opposite = first_sign ^ second_sign ^ subtract;
  wire [SUM_W-1:0] sum = opposite ? {1'b0, big_mant} - {1'b0, small_b} :
      {1'b0, big_mant} + {1'b0, small_b};

  // renormalise below 256
  reg [2:0] shift;
  integer bit_index;

  always @(*) begin
    shift = 3'd7;
    for (bit_index = 0; bit_index < SETUP_W; bit_index = bit_index + 1) begin
      if (sum[bit_index]) begin
        shift = 3'd7 - bit_index[2:0];
      end
    end
  end

  wire [SETUP_W:0] low_exp = {1'b0, big_exp} - {6'b0, shift};

  always @(*) begin
    if (first_zero && second_zero) begin
      sum_exp  = 8'd0;
      sum_mant = 8'd0;
    end else if (second_zero) begin
      sum_exp  = first_exp;
      sum_mant = first_mant;
    end else if (first_zero) begin
      sum_exp  = second_exp;
      sum_mant = second_mant;
    end else if (sum == 9'd0) begin
      sum_exp  = 8'd0;
      sum_mant = 8'd0;
    end else if (sum[SUM_W-1]) begin
      if (big_exp >= EXP_SAT) begin
        sum_exp  = EXP_SAT;
        sum_mant = 8'hff;
      end else begin
        sum_exp  = big_exp + 8'd1;
        sum_mant = sum[SUM_W-1:1];
      end
    end else if (low_exp[SETUP_W] || (low_exp[SETUP_W-1:0] < EXP_LOW)) begin
      sum_exp  = 8'd0;
      sum_mant = 8'd0;
    end else begin
      sum_exp  = low_exp[SETUP_W-1:0];
      sum_mant = sum[SETUP_W-1:0] << shift;
    end
  end

endmodule
