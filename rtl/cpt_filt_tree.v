module cpt_filt_tree (
    terms,
    extra,
    sum,
    carry
);

  parameter WIDTH = 74;

  localparam TERMS = 8;

  input [TERMS*WIDTH-1:0] terms;
  input [WIDTH-1:0] extra;
  output [WIDTH-1:0] sum;
  output [WIDTH-1:0] carry;

  // nine operands to two in four levels
  wire [WIDTH-1:0] l1_sum0;
  wire [WIDTH-1:0] l1_carry0;
  wire [WIDTH-1:0] l1_sum1;
  wire [WIDTH-1:0] l1_carry1;
  wire [WIDTH-1:0] l1_sum2;
  wire [WIDTH-1:0] l1_carry2;
  wire [WIDTH-1:0] l2_sum0;
  wire [WIDTH-1:0] l2_carry0;
  wire [WIDTH-1:0] l2_sum1;
  wire [WIDTH-1:0] l2_carry1;
  wire [WIDTH-1:0] l3_sum;
  wire [WIDTH-1:0] l3_carry;

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l1_0 (
      .in_a (terms[0*WIDTH+:WIDTH]),
      .in_b (terms[1*WIDTH+:WIDTH]),
      .in_c (terms[2*WIDTH+:WIDTH]),
      .sum  (l1_sum0),
      .carry(l1_carry0)
  );

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l1_1 (
      .in_a (terms[3*WIDTH+:WIDTH]),
      .in_b (terms[4*WIDTH+:WIDTH]),
      .in_c (terms[5*WIDTH+:WIDTH]),
      .sum  (l1_sum1),
      .carry(l1_carry1)
  );

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l1_2 (
      .in_a (terms[6*WIDTH+:WIDTH]),
      .in_b (terms[7*WIDTH+:WIDTH]),
      .in_c (extra),
      .sum  (l1_sum2),
      .carry(l1_carry2)
  );

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l2_0 (
      .in_a (l1_sum0),
      .in_b (l1_carry0),
      .in_c (l1_sum1),
      .sum  (l2_sum0),
      .carry(l2_carry0)
  );

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l2_1 (
      .in_a (l1_carry1),
      .in_b (l1_sum2),
      .in_c (l1_carry2),
      .sum  (l2_sum1),
      .carry(l2_carry1)
  );

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l3 (
      .in_a (l2_sum0),
      .in_b (l2_carry0),
      .in_c (l2_sum1),
      .sum  (l3_sum),
      .carry(l3_carry)
  );

  cpt_filt_csa #(
      .WIDTH(WIDTH)
  ) u_l4 (
      .in_a (l3_sum),
      .in_b (l3_carry),
      .in_c (l2_carry1),
      .sum  (sum),
      .carry(carry)
  );

endmodule
