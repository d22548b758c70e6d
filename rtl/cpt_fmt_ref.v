module cpt_fmt_ref (
    ref_value,
    ref_negative,
    ref_nan,
    ref_single,
    ref_half,
    ref_inexact
);

  // the reference is reduced once per lane to a magnitude key for each width
  // of compared value, the fp16 key truncated with a flag for the dropped bits

  localparam FP32_W = 32;
  localparam KEY32_W = 31;
  localparam KEY16_W = 15;
  localparam SIG_W = 24;
  localparam [KEY16_W-1:0] HALF_MAX = 15'h7bff;
  localparam [KEY16_W-1:0] HALF_INF = 15'h7c00;

  input [FP32_W-1:0] ref_value;
  output ref_negative;
  output ref_nan;
  output [KEY32_W-1:0] ref_single;
  output reg [KEY16_W-1:0] ref_half;
  output reg ref_inexact;

  wire [7:0] exponent = ref_value[30:23];
  wire [22:0] mantissa = ref_value[22:0];
  wire special = exponent == 8'hff;
  wire zero = exponent == 8'h00;

  assign ref_negative = ref_value[31];
  assign ref_nan = special & (mantissa != 23'd0);
  assign ref_single = zero ? {KEY32_W{1'b0}} : ref_value[KEY32_W-1:0];

  // fp16 subnormal range, significand shifted right by 126 - exponent
  wire [7:0] shift_raw = 8'd126 - exponent;
  wire [4:0] shift = shift_raw > 8'd24 ? 5'd24 : shift_raw[4:0];
  // verilator lint_off UNUSEDSIGNAL
  wire [2*SIG_W-1:0] shifted = {1'b1, mantissa, {SIG_W{1'b0}}} >> shift;
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] half_exponent = exponent[4:0] - 5'd16;

  always @(*) begin
    if (special) begin
      ref_half = HALF_INF;
      ref_inexact = 1'b0;
    end else if (zero) begin
      ref_half = {KEY16_W{1'b0}};
      ref_inexact = 1'b0;
    end else if (exponent > 8'd142) begin
      ref_half = HALF_MAX;
      ref_inexact = 1'b1;
    end else if (exponent > 8'd112) begin
      ref_half = {half_exponent, mantissa[22:13]};
      ref_inexact = mantissa[12:0] != 13'd0;
    end else begin
      ref_half = {5'd0, shifted[SIG_W+:10]};
      ref_inexact = shifted[SIG_W-1:0] != {SIG_W{1'b0}};
    end
  end

endmodule
