module cpt_fp32_sub (
    input clk,
    input en,
    input [31:0] a,
    input [31:0] b,
    output [31:0] diff
);

  localparam EXP_W = 8;
  localparam MAN_W = 23;
  localparam SIG_W = MAN_W + 1;
  localparam EXT_W = SIG_W + 3;
  localparam SUM_W = EXT_W + 1;
  localparam LZ_W = 5;
  localparam ENORM_W = EXP_W + 2;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [EXP_W-1:0] SHIFT_MAX = EXT_W;
  localparam [31:0] CANONICAL_NAN = 32'h7fc0_0000;

  // operand unpack, a + (-b)
  wire sign_x = a[31];
  wire sign_y = ~b[31];
  wire [EXP_W-1:0] exp_x = a[30:23];
  wire [EXP_W-1:0] exp_y = b[30:23];
  wire [MAN_W-1:0] man_x = a[22:0];
  wire [MAN_W-1:0] man_y = b[22:0];

  wire zero_x = (exp_x == {EXP_W{1'b0}});
  wire zero_y = (exp_y == {EXP_W{1'b0}});
  wire max_x = (exp_x == EXP_MAX);
  wire max_y = (exp_y == EXP_MAX);
  wire nan_x = max_x && (man_x != {MAN_W{1'b0}});
  wire nan_y = max_y && (man_y != {MAN_W{1'b0}});
  wire inf_x = max_x && (man_x == {MAN_W{1'b0}});
  wire inf_y = max_y && (man_y == {MAN_W{1'b0}});

  // subnormal inputs read as zero
  wire [MAN_W-1:0] frac_x = zero_x ? {MAN_W{1'b0}} : man_x;
  wire [MAN_W-1:0] frac_y = zero_y ? {MAN_W{1'b0}} : man_y;

  // each operand is shifted by how far the other exponent is above its own, so no swap
  // mux sits in front of the shifters
  wire [EXP_W:0] diff_xy = {1'b0, exp_x} - {1'b0, exp_y};
  wire [EXP_W:0] diff_yx = {1'b0, exp_y} - {1'b0, exp_x};
  wire exp_y_larger = diff_xy[EXP_W];
  wire exp_x_larger = diff_yx[EXP_W];
  wire [EXP_W-1:0] exp_big = exp_y_larger ? exp_y : exp_x;
  wire [LZ_W-1:0] shift_x = exp_y_larger ? ((diff_yx[EXP_W-1:0] > SHIFT_MAX) ?
      SHIFT_MAX[LZ_W-1:0] : diff_yx[LZ_W-1:0]) : {LZ_W{1'b0}};
  wire [LZ_W-1:0] shift_y = exp_x_larger ? ((diff_xy[EXP_W-1:0] > SHIFT_MAX) ?
      SHIFT_MAX[LZ_W-1:0] : diff_xy[LZ_W-1:0]) : {LZ_W{1'b0}};
  wire [SIG_W-1:0] sig_x = {~zero_x, frac_x};
  wire [SIG_W-1:0] sig_y = {~zero_y, frac_y};

  // align with guard, round and sticky
  wire [2*EXT_W-1:0] wide_x = {sig_x, 3'b000, {EXT_W{1'b0}}} >> shift_x;
  wire [2*EXT_W-1:0] wide_y = {sig_y, 3'b000, {EXT_W{1'b0}}} >> shift_y;
  wire sticky_x = (wide_x[EXT_W-1:0] != {EXT_W{1'b0}});
  wire sticky_y = (wide_y[EXT_W-1:0] != {EXT_W{1'b0}});
  wire [EXT_W-1:0] aligned_x = {wide_x[2*EXT_W-1:EXT_W+1], wide_x[EXT_W] | sticky_x};
  wire [EXT_W-1:0] aligned_y = {wide_y[2*EXT_W-1:EXT_W+1], wide_y[EXT_W] | sticky_y};

  // both differences are formed and the non-negative one is kept
  wire effective_sub = sign_x ^ sign_y;
  wire [SUM_W-1:0] sum_add = {1'b0, aligned_x} + {1'b0, aligned_y};
  wire [SUM_W-1:0] sum_xy = {1'b0, aligned_x} - {1'b0, aligned_y};
  wire [SUM_W-1:0] sum_yx = {1'b0, aligned_y} - {1'b0, aligned_x};
  wire y_above = sum_xy[SUM_W-1];
  wire [SUM_W-1:0] sum = !effective_sub ? sum_add : (y_above ? sum_yx : sum_xy);
  wire sign_sum = (effective_sub && y_above) ? sign_y : sign_x;

  // leading zeros below the carry
  reg [LZ_W-1:0] lead_zeros;
  integer i;
  always @(*) begin
    lead_zeros = EXT_W[LZ_W-1:0];
    for (i = 0; i < EXT_W; i = i + 1) begin
      if (sum[i]) begin
        lead_zeros = EXT_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
      end
    end
  end

  // specials
  wire result_nan = nan_x || nan_y || (inf_x && inf_y && effective_sub);
  wire result_inf = inf_x || inf_y;
  wire inf_sign = inf_x ? sign_x : sign_y;

  // an exact zero is -0 only for (-0) + (-0)
  wire zero_sign = sign_x & sign_y;

  reg [SUM_W-1:0] sum_s1_q;
  reg [LZ_W-1:0] lead_zeros_s1_q;
  reg [EXP_W-1:0] exp_s1_q;
  reg sign_s1_q;
  reg zero_sign_s1_q;
  reg nan_s1_q;
  reg inf_s1_q;
  reg inf_sign_s1_q;

  always @(posedge clk) begin
    if (en) begin
      sum_s1_q <= sum;
      lead_zeros_s1_q <= lead_zeros;
      exp_s1_q <= exp_big;
      sign_s1_q <= sign_sum;
      zero_sign_s1_q <= zero_sign;
      nan_s1_q <= result_nan;
      inf_s1_q <= result_inf;
      inf_sign_s1_q <= inf_sign;
    end
  end

  // normalize
  wire carry = sum_s1_q[SUM_W-1];
  wire sum_zero = (sum_s1_q == {SUM_W{1'b0}});
  wire [EXT_W-1:0] shifted_left = sum_s1_q[EXT_W-1:0] << lead_zeros_s1_q;
  wire [SIG_W-1:0] sig_norm = carry ? sum_s1_q[SUM_W-1:4] : shifted_left[EXT_W-1:3];
  wire guard = carry ? sum_s1_q[3] : shifted_left[2];
  wire sticky = carry ? (sum_s1_q[2:0] != 3'b000) : (shifted_left[1:0] != 2'b00);
  wire [LZ_W-1:0] exp_drop = carry ? {LZ_W{1'b0}} : lead_zeros_s1_q;
  wire signed [ENORM_W-1:0] exp_norm = $signed(
      {2'b00, exp_s1_q}
  ) + $signed(
      {{(ENORM_W - 1) {1'b0}}, carry}
  ) - $signed(
      {{(ENORM_W - LZ_W) {1'b0}}, exp_drop}
  );

  // round to nearest even
  wire round_up = guard && (sticky || sig_norm[0]);
  wire [SIG_W:0] sig_round = {1'b0, sig_norm} + {{SIG_W{1'b0}}, round_up};
  wire round_carry = sig_round[SIG_W];
  wire [MAN_W-1:0] man_final = round_carry ? sig_round[SIG_W-1:1] : sig_round[MAN_W-1:0];
  wire signed [ENORM_W-1:0] exp_final = exp_norm + $signed({{(ENORM_W - 1) {1'b0}}, round_carry});

  // results below the normal range are exact, so flushing needs no rounding
  wire underflow = (exp_norm <= $signed(10'sd0));
  wire overflow = (exp_final >= $signed({2'b00, EXP_MAX}));

  reg [31:0] diff_s2;
  always @(*) begin
    if (nan_s1_q) begin
      diff_s2 = CANONICAL_NAN;
    end else if (inf_s1_q) begin
      diff_s2 = {inf_sign_s1_q, EXP_MAX, {MAN_W{1'b0}}};
    end else if (sum_zero) begin
      diff_s2 = {zero_sign_s1_q, 31'd0};
    end else if (underflow) begin
      diff_s2 = {sign_s1_q, 31'd0};
    end else if (overflow) begin
      diff_s2 = {sign_s1_q, EXP_MAX, {MAN_W{1'b0}}};
    end else begin
      diff_s2 = {sign_s1_q, exp_final[EXP_W-1:0], man_final};
    end
  end

  assign diff = diff_s2;

endmodule
