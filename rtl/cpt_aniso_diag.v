module cpt_aniso_diag (
    first_sign,
    first_exp,
    first_wide,
    second_sign,
    second_exp,
    second_wide,
    subtract,
    sum_exp,
    sum_mant
);

  localparam EXP_W = 8;
  localparam WIDE_W = 24;
  localparam MANT_W = 12;
  localparam SUM_W = WIDE_W + 1;
  localparam GAP_W = 5;
  localparam SHIFT_W = 5;
  localparam NORM_W = 32;
  localparam [EXP_W-1:0] EXP_SAT = 191;
  localparam [EXP_W-1:0] EXP_LOW = 2;
  localparam [EXP_W-1:0] EXP_ONE = 1;
  localparam [EXP_W-1:0] MAX_GAP = WIDE_W;
  localparam [MANT_W-1:0] MANT_SAT = {MANT_W{1'b1}};

  // setup exponents are biased by 128 and 0 marks a zero part
  input first_sign;
  input [EXP_W-1:0] first_exp;
  input [WIDE_W-1:0] first_wide;
  input second_sign;
  input [EXP_W-1:0] second_exp;
  input [WIDE_W-1:0] second_wide;
  input subtract;
  output reg [EXP_W-1:0] sum_exp;
  output reg [MANT_W-1:0] sum_mant;

  wire first_zero = (first_exp == {EXP_W{1'b0}});
  wire second_zero = (second_exp == {EXP_W{1'b0}});

  // order by magnitude, the first operand wins a tie
  wire first_larger = {first_exp, first_wide} >= {second_exp, second_wide};
  wire [EXP_W-1:0] big_exp = first_larger ? first_exp : second_exp;
  wire [WIDE_W-1:0] big_wide = first_larger ? first_wide : second_wide;
  wire [EXP_W-1:0] small_exp = first_larger ? second_exp : first_exp;
  wire [WIDE_W-1:0] small_wide = first_larger ? second_wide : first_wide;
  wire [EXP_W-1:0] exp_gap = big_exp - small_exp;
  wire [WIDE_W-1:0] small_b = (exp_gap >= MAX_GAP) ? {WIDE_W{1'b0}} :
      small_wide >> exp_gap[GAP_W-1:0];
  wire opposite = first_sign ^ second_sign ^ subtract;
  wire [SUM_W-1:0] sum = opposite ? {1'b0, big_wide} - {1'b0, small_b} :
      {1'b0, big_wide} + {1'b0, small_b};

  // leading one to the top in steps of 16, 8, 4, 2 and 1
  wire [NORM_W-1:0] norm_0 = {sum[WIDE_W-1:0], {(NORM_W - WIDE_W) {1'b0}}};
  wire [SHIFT_W-1:0] shift;

  assign shift[4] = (norm_0[NORM_W-1-:16] == 16'd0);
  wire [NORM_W-1:0] norm_1 = shift[4] ? {norm_0[NORM_W-17:0], 16'd0} : norm_0;
  assign shift[3] = (norm_1[NORM_W-1-:8] == 8'd0);
  wire [NORM_W-1:0] norm_2 = shift[3] ? {norm_1[NORM_W-9:0], 8'd0} : norm_1;
  assign shift[2] = (norm_2[NORM_W-1-:4] == 4'd0);
  wire [NORM_W-1:0] norm_3 = shift[2] ? {norm_2[NORM_W-5:0], 4'd0} : norm_2;
  assign shift[1] = (norm_3[NORM_W-1-:2] == 2'd0);
  wire [NORM_W-1:0] norm_4 = shift[1] ? {norm_3[NORM_W-3:0], 2'd0} : norm_3;
  assign shift[0] = !norm_4[NORM_W-1];
  // verilator lint_off UNUSEDSIGNAL
  wire [NORM_W-1:0] norm_5 = shift[0] ? {norm_4[NORM_W-2:0], 1'b0} : norm_4;
  // verilator lint_on UNUSEDSIGNAL

  wire [EXP_W:0] low_exp = {1'b0, big_exp} - {{(EXP_W + 1 - SHIFT_W) {1'b0}}, shift};

  always @(*) begin
    if (first_zero && second_zero) begin
      sum_exp  = {EXP_W{1'b0}};
      sum_mant = {MANT_W{1'b0}};
    end else if (second_zero) begin
      sum_exp  = first_exp;
      sum_mant = first_wide[WIDE_W-1-:MANT_W];
    end else if (first_zero) begin
      sum_exp  = second_exp;
      sum_mant = second_wide[WIDE_W-1-:MANT_W];
    end else if (sum == {SUM_W{1'b0}}) begin
      sum_exp  = {EXP_W{1'b0}};
      sum_mant = {MANT_W{1'b0}};
    end else if (sum[SUM_W-1]) begin
      if (big_exp >= EXP_SAT) begin
        sum_exp  = EXP_SAT;
        sum_mant = MANT_SAT;
      end else begin
        sum_exp  = big_exp + EXP_ONE;
        sum_mant = sum[SUM_W-1-:MANT_W];
      end
    end else if (low_exp[EXP_W] || (low_exp[EXP_W-1:0] < EXP_LOW)) begin
      sum_exp  = {EXP_W{1'b0}};
      sum_mant = {MANT_W{1'b0}};
    end else begin
      sum_exp  = low_exp[EXP_W-1:0];
      sum_mant = norm_5[NORM_W-1-:MANT_W];
    end
  end

endmodule
