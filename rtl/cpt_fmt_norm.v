module cpt_fmt_norm (
    code,
    width,
    negative,
    half
);

  // the code c of an n-bit normalized channel is c / (2^n - 1), whose binary
  // expansion is c repeated, so c is repeated to 32 bits by its width and no divide
  // is needed. the tail past bit 0 is never zero unless c is, so the value never
  // sits on a rounding tie and the guard bit alone decides.

  localparam CODE_W = 16;
  localparam WIDTHS = 5;
  localparam WIDTH_2 = 0;
  localparam WIDTH_7 = 1;
  localparam WIDTH_8 = 2;
  localparam WIDTH_10 = 3;
  localparam WIDTH_16 = 4;
  localparam FRAC_W = 32;
  localparam SHIFT_W = 4;
  localparam MAX_SHIFT = 13;
  localparam EXP_W = 5;
  localparam MANT_W = 10;

  input [CODE_W-1:0] code;
  input [WIDTHS-1:0] width;
  input negative;
  output [15:0] half;

  // code repeated by width, the code sits in the top bits of its slot
  wire [FRAC_W-1:0] fraction = ({FRAC_W{width[WIDTH_2]}} & {16{code[15:14]}}) |
      ({FRAC_W{width[WIDTH_7]}} & {code[15:9], code[15:9], code[15:9], code[15:9], code[15:12]}) |
      ({FRAC_W{width[WIDTH_8]}} & {4{code[15:8]}}) |
      ({FRAC_W{width[WIDTH_10]}} & {code[15:6], code[15:6], code[15:6], code[15:14]}) |
      ({FRAC_W{width[WIDTH_16]}} & {2{code}});

  // leading zeros are counted on the slot beside the repeat, capped at the subnormal
  // boundary. the fraction starts with the code and the slot is clear below the code,
  // so both give the same count.
  reg [SHIFT_W-1:0] shift;
  integer i;

  always @(*) begin
    shift = MAX_SHIFT[SHIFT_W-1:0];
    for (i = MAX_SHIFT - 1; i >= 0; i = i - 1) begin
      if (code[CODE_W-1-i]) shift = i[SHIFT_W-1:0];
    end
  end

  // bits below the guard are dropped, see above
  // verilator lint_off UNUSEDSIGNAL
  wire [FRAC_W-1:0] aligned = fraction << shift;
  // verilator lint_on UNUSEDSIGNAL
  wire [EXP_W-1:0] exponent = aligned[FRAC_W-1] ? 5'd14 - {1'b0, shift} : 5'd0;
  wire [MANT_W-1:0] mantissa = aligned[FRAC_W-2-:MANT_W];
  wire guard = aligned[FRAC_W-2-MANT_W];
  wire [EXP_W+MANT_W-1:0] magnitude = {exponent, mantissa} + {{(EXP_W + MANT_W - 1) {1'b0}}, guard};

  assign half = {negative, magnitude};

endmodule
