module cpt_fmt_norm (
    fraction,
    negative,
    half
);

  // the code c of an n-bit normalized channel is c / (2^n - 1), whose binary
  // expansion is c repeated, so the caller passes c repeated to 32 bits and no
  // divide is needed. the tail past bit 0 is never zero unless c is, so the
  // value never sits on a rounding tie and the guard bit alone decides.

  localparam FRAC_W = 32;
  localparam SHIFT_W = 4;
  localparam MAX_SHIFT = 13;
  localparam EXP_W = 5;
  localparam MANT_W = 10;

  input [FRAC_W-1:0] fraction;
  input negative;
  output [15:0] half;

  reg [SHIFT_W-1:0] shift;
  integer i;

  // leading zeros, capped at the subnormal boundary
  always @(*) begin
    shift = MAX_SHIFT[SHIFT_W-1:0];
    for (i = MAX_SHIFT - 1; i >= 0; i = i - 1) begin
      if (fraction[FRAC_W-1-i]) shift = i[SHIFT_W-1:0];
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
