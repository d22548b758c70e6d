module cpt_filt_csa (
    in_a,
    in_b,
    in_c,
    sum,
    carry
);

  parameter WIDTH = 74;

  input [WIDTH-1:0] in_a;
  input [WIDTH-1:0] in_b;
  input [WIDTH-1:0] in_c;
  output [WIDTH-1:0] sum;
  output [WIDTH-1:0] carry;

  // the carry out of the top bit is dropped, sums are modulo 2^WIDTH
  // verilator lint_off UNUSEDSIGNAL
  wire [WIDTH-1:0] majority = (in_a & in_b) | (in_a & in_c) | (in_b & in_c);
  // verilator lint_on UNUSEDSIGNAL

  assign sum   = in_a ^ in_b ^ in_c;
  assign carry = {majority[WIDTH-2:0], 1'b0};

endmodule
