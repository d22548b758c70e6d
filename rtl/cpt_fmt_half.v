module cpt_fmt_half (
    single,
    half
);

  input [31:0] single;
  output [15:0] half;

  localparam [14:0] HALF_INF = 15'h7c00;
  localparam [15:0] HALF_NAN = 16'h7e00;

  wire sign = single[31];
  wire [7:0] exponent = single[30:23];
  wire [22:0] mantissa = single[22:0];

  wire special = exponent == 8'hff;
  wire zero = exponent == 8'h00;
  wire overflow = exponent > 8'd142;
  wire normal = exponent > 8'd112;

  // normal results, round at mantissa bit 13
  wire [4:0] normal_exponent = exponent[4:0] - 5'd16;
  wire normal_round = mantissa[12] & ((|mantissa[11:0]) | mantissa[13]);
  wire [14:0] normal_magnitude = {normal_exponent, mantissa[22:13]} + {14'd0, normal_round};

  // subnormal results, significand shifted right by 126 - exponent
  wire [7:0] shift_raw = 8'd126 - exponent;
  wire [4:0] shift = shift_raw > 8'd25 ? 5'd25 : shift_raw[4:0];
  // verilator lint_off UNUSEDSIGNAL
  wire [47:0] shifted = {1'b1, mantissa, 24'd0} >> shift;
  // verilator lint_on UNUSEDSIGNAL
  wire sub_round = shifted[23] & ((|shifted[22:0]) | shifted[24]);
  wire [14:0] sub_magnitude = {5'd0, shifted[33:24]} + {14'd0, sub_round};

  assign half = special ? (mantissa != 23'd0 ? HALF_NAN : {sign, HALF_INF}) :
      zero ? {sign, 15'd0} :
      overflow ? {sign, HALF_INF} :
      normal ? {sign, normal_magnitude} : {sign, sub_magnitude};

endmodule
