module cpt_addr_probe_fold (
    u_s1,
    v_s1,
    face_s1,
    fold_face_s1,
    swap_s1,
    u_keep_top_s1,
    u_keep_low_s1,
    u_negate_s1,
    v_keep_top_s1,
    v_keep_low_s1,
    v_negate_s1,
    u_centre_s1,
    v_centre_s1
);

  localparam FP_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam FACE_W = 3;
  localparam SIDE_W = 2;
  localparam [EXP_W-1:0] EXP_HALF = 8'd126;
  localparam [EXP_W-1:0] EXP_ONE = 8'd127;
  localparam [FRAC_W-1:0] FRAC_HALF = 23'h400000;

  input [FP_W-1:0] u_s1;
  input [FP_W-1:0] v_s1;
  input [FACE_W-1:0] face_s1;
  output [FACE_W-1:0] fold_face_s1;
  output swap_s1;
  output u_keep_top_s1;
  output u_keep_low_s1;
  output u_negate_s1;
  output v_keep_top_s1;
  output v_keep_low_s1;
  output v_negate_s1;
  output u_centre_s1;
  output v_centre_s1;

  // U < 0 and U > 2^32, read from the fp32 fields beside the conversion
  wire [EXP_W-1:0] u_exponent = u_s1[FP_W-2-:EXP_W];
  wire [EXP_W-1:0] v_exponent = v_s1[FP_W-2-:EXP_W];
  wire u_fraction = (u_s1[FRAC_W-1:0] != {FRAC_W{1'b0}});
  wire v_fraction = (v_s1[FRAC_W-1:0] != {FRAC_W{1'b0}});
  wire u_nan = (&u_exponent) && u_fraction;
  wire v_nan = (&v_exponent) && v_fraction;
  wire u_zero = (u_exponent == {EXP_W{1'b0}});
  wire v_zero = (v_exponent == {EXP_W{1'b0}});
  wire u_below = u_s1[FP_W-1] && !u_zero && !u_nan;
  wire v_below = v_s1[FP_W-1] && !v_zero && !v_nan;
  wire u_above = !u_s1[FP_W-1] && !u_nan &&
      ((u_exponent > EXP_ONE) || ((u_exponent == EXP_ONE) && u_fraction));
  wire v_above = !v_s1[FP_W-1] && !v_nan &&
      ((v_exponent > EXP_ONE) || ((v_exponent == EXP_ONE) && v_fraction));
  // more than half a face past the edge, s < -0.5 or s > 1.5
  wire u_deep = u_below ? ((u_exponent > EXP_HALF) || ((u_exponent == EXP_HALF) && u_fraction)) :
      ((u_exponent > EXP_ONE) || ((u_exponent == EXP_ONE) && (u_s1[FRAC_W-1:0] > FRAC_HALF)));
  wire v_deep = v_below ? ((v_exponent > EXP_HALF) || ((v_exponent == EXP_HALF) && v_fraction)) :
      ((v_exponent > EXP_ONE) || ((v_exponent == EXP_ONE) && (v_s1[FRAC_W-1:0] > FRAC_HALF)));
  wire u_out = u_below || u_above;
  wire v_out = v_below || v_above;
  wire one_out = u_out ^ v_out;

  // edge crossed, as {t axis, high side}
  wire [SIDE_W-1:0] side = u_out ? {1'b0, u_above} : {1'b1, v_above};
  wire [FACE_W-1:0] adjacent;
  wire [SIDE_W-1:0] shared;
  wire reversed;

  cpt_addr_cube_edge u_edge (
      .face(face_s1),
      .side(side),
      .adjacent(adjacent),
      .shared(shared),
      .reversed(reversed)
  );

  // past a high edge the depth d is the low 32 bits of U + 2^32, and past a low edge it is
  // 2^32 minus them. across is d at a low shared edge and 2^32 - d at a high one.
  // a depth held at 2^31 puts the probe on the centre line of the adjacent face from either side
  wire centre = one_out && (u_out ? u_deep : v_deep);
  wire across_negate = (side[0] == shared[0]) && !centre;
  wire across_to_v = shared[1];

  assign fold_face_s1 = one_out ? adjacent : face_s1;
  assign swap_s1 = one_out && (side[1] != shared[1]);
  assign u_keep_top_s1 = !(one_out && !across_to_v);
  assign v_keep_top_s1 = !(one_out && across_to_v);
  assign u_keep_low_s1 = one_out || !u_out;
  assign v_keep_low_s1 = one_out || !v_out;
  assign u_negate_s1 = one_out && (across_to_v ? reversed : across_negate);
  assign v_negate_s1 = one_out && (across_to_v ? across_negate : reversed);
  assign u_centre_s1 = centre && !across_to_v;
  assign v_centre_s1 = centre && across_to_v;

endmodule
