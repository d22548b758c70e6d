module cpt_cube_lane (
    clk,
    load_s0,
    load_s1,
    load_s2,
    load_s3,
    direction_s0,
    direction,
    x_first,
    x_second,
    y_first,
    y_second,
    alias_check,
    record
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam FP32_W = CPT_FP32_W;
  localparam MAG_W = FP32_W - 1;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam VEC_W = 3 * FP32_W;
  localparam PAIRS = 2;
  localparam AXIS_W = 2;
  localparam PROD_W = 48;
  localparam EXP_SUM_W = EXP_W + 1;
  localparam SHIFT_W = 6;
  localparam SEXP_W = 11;
  localparam GQ_INDEX_W = 9;
  localparam GQ_LOW_W = 6;
  localparam GQ_FRAC_W = 10;
  localparam GQ_W = 19;
  localparam DELTA_W = 11;
  localparam INTERP_W = GQ_W + GQ_FRAC_W;

  // axes and faces
  localparam [AXIS_W-1:0] AXIS_X = 2'd0;
  localparam [AXIS_W-1:0] AXIS_Y = 2'd1;
  localparam [AXIS_W-1:0] AXIS_Z = 2'd2;
  localparam [QC_FACE_W-1:0] FACE_POS_X = 3'd0;
  localparam [QC_FACE_W-1:0] FACE_NEG_X = 3'd1;
  localparam [QC_FACE_W-1:0] FACE_POS_Y = 3'd2;
  localparam [QC_FACE_W-1:0] FACE_NEG_Y = 3'd3;
  localparam [QC_FACE_W-1:0] FACE_POS_Z = 3'd4;

  // packed cross component fields
  localparam CB_INF_SIGN_BIT = 0;
  localparam CB_INF_BIT = 1;
  localparam CB_NAN_BIT = 2;
  localparam CB_SIGN_ONE_BIT = 3;
  localparam CB_SUBTRACT_BIT = 4;
  localparam CB_SWAP_BIT = 5;
  localparam CB_STICKY_BIT = 6;
  localparam CB_SHIFT_LSB = 7;
  localparam CB_EXP_LSB = CB_SHIFT_LSB + SHIFT_W;
  localparam CB_MANT_TWO_LSB = CB_EXP_LSB + EXP_SUM_W;
  localparam CB_MANT_ONE_LSB = CB_MANT_TWO_LSB + PROD_W;
  localparam CB_W = CB_MANT_ONE_LSB + PROD_W;

  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [FP32_W-1:0] SINGLE_ONE = 32'h3f80_0000;
  localparam [SEXP_W-1:0] SCALE_BIAS = 11'd126;
  localparam [GQ_FRAC_W-1:0] INTERP_ROUND = {GQ_FRAC_W{1'b1}};

  input clk;
  input load_s0;
  input load_s1;
  input load_s2;
  input load_s3;
  input [VEC_W-1:0] direction_s0;
  input [VEC_W-1:0] direction;
  input [VEC_W-1:0] x_first;
  input [VEC_W-1:0] x_second;
  input [VEC_W-1:0] y_first;
  input [VEC_W-1:0] y_second;
  input alias_check;
  output [QC_LANE_W-1:0] record;

  // magnitude for face selection, nan and subnormals as zero
  function [MAG_W-1:0] magnitude;
    input [MAG_W-1:0] value;
    reg zero;
    reg nan;
    begin
      zero = (value[MAG_W-1:FRAC_W] == {EXP_W{1'b0}});
      nan = (value[MAG_W-1:FRAC_W] == EXP_MAX) && (value[FRAC_W-1:0] != {FRAC_W{1'b0}});
      magnitude = (zero || nan) ? {MAG_W{1'b0}} : value;
    end
  endfunction

  function [FP32_W-1:0] flushed;
    input [FP32_W-1:0] value;
    begin
      if (value[FP32_W-2:FRAC_W] == {EXP_W{1'b0}}) begin
        flushed = {value[FP32_W-1], {MAG_W{1'b0}}};
      end else begin
        flushed = value;
      end
    end
  endfunction

  function [FP32_W-1:0] negated;
    input [FP32_W-1:0] value;
    begin
      negated = {~value[FP32_W-1], value[MAG_W-1:0]};
    end
  endfunction

  // A(P) <= 0 on the lane's face, with the major component of P and the face sign; a nan is not
  function not_ahead;
    input [FP32_W-1:0] value;
    input face_negative;
    reg nan;
    begin
      nan = (value[MAG_W-1:FRAC_W] == EXP_MAX) && (value[FRAC_W-1:0] != {FRAC_W{1'b0}});
      not_ahead = !nan &&
          ((value[MAG_W-1:FRAC_W] == {EXP_W{1'b0}}) || (value[FP32_W-1] ^ face_negative));
    end
  endfunction

  // s0: face selection from the request port, so that stage 1 starts its products with the
  // face already known. the request registers load the same direction at the same edge.
  wire [FP32_W-1:0] port_x = direction_s0[0*FP32_W+:FP32_W];
  wire [FP32_W-1:0] port_y = direction_s0[1*FP32_W+:FP32_W];
  wire [FP32_W-1:0] port_z = direction_s0[2*FP32_W+:FP32_W];
  wire [MAG_W-1:0] port_mag_x = magnitude(port_x[MAG_W-1:0]);
  wire [MAG_W-1:0] port_mag_y = magnitude(port_y[MAG_W-1:0]);
  wire [MAG_W-1:0] port_mag_z = magnitude(port_z[MAG_W-1:0]);
  wire z_major_s0 = (port_mag_z >= port_mag_x) && (port_mag_z >= port_mag_y);
  wire y_major_s0 = !z_major_s0 && (port_mag_y >= port_mag_x);
  wire [FP32_W-1:0] major_s0 = z_major_s0 ? port_z : (y_major_s0 ? port_y : port_x);
  wire [AXIS_W-1:0] axis_s0 = z_major_s0 ? AXIS_Z : (y_major_s0 ? AXIS_Y : AXIS_X);
  wire major_nan_s0 = (major_s0[MAG_W-1:FRAC_W] == EXP_MAX) &&
      (major_s0[FRAC_W-1:0] != {FRAC_W{1'b0}});
  wire major_negative_s0 = major_s0[FP32_W-1] && !major_nan_s0;
  wire special_s0 = (port_x[MAG_W-1:FRAC_W] == EXP_MAX) || (port_y[MAG_W-1:FRAC_W] == EXP_MAX) ||
      (port_z[MAG_W-1:FRAC_W] == EXP_MAX);

  reg [QC_FACE_W-1:0] face_s0_q;
  reg degenerate_s0_q;

  always @(posedge clk) begin
    if (load_s0) begin
      face_s0_q <= {axis_s0, major_negative_s0};
      degenerate_s0_q <= ((port_mag_x | port_mag_y | port_mag_z) == {MAG_W{1'b0}}) || special_s0;
    end
  end

  // s1: the major component of the registered direction
  wire [FP32_W-1:0] dir_x = direction[0*FP32_W+:FP32_W];
  wire [FP32_W-1:0] dir_y = direction[1*FP32_W+:FP32_W];
  wire [FP32_W-1:0] dir_z = direction[2*FP32_W+:FP32_W];
  wire [QC_FACE_W-1:0] face_s1 = face_s0_q;
  wire [AXIS_W-1:0] axis = face_s1[QC_FACE_W-1:1];
  wire major_negative = face_s1[0];
  wire degenerate_s1 = degenerate_s0_q;
  wire [MAG_W-1:0] major_field = (axis == AXIS_Z) ? dir_z[MAG_W-1:0] :
      ((axis == AXIS_Y) ? dir_y[MAG_W-1:0] : dir_x[MAG_W-1:0]);
  wire [MAG_W-1:0] major_mag = magnitude(major_field);

  // s1: implicit pairs more than a quarter turn apart on this face
  wire [FP32_W-1:0] x_first_major = x_first[axis*FP32_W+:FP32_W];
  wire [FP32_W-1:0] x_second_major = x_second[axis*FP32_W+:FP32_W];
  wire [FP32_W-1:0] y_first_major = y_first[axis*FP32_W+:FP32_W];
  wire [FP32_W-1:0] y_second_major = y_second[axis*FP32_W+:FP32_W];
  wire x_first_behind = not_ahead(x_first_major, major_negative);
  wire x_second_behind = not_ahead(x_second_major, major_negative);
  wire y_first_behind = not_ahead(y_first_major, major_negative);
  wire y_second_behind = not_ahead(y_second_major, major_negative);
  wire x_aliased_s1 = alias_check && (x_first_behind || x_second_behind);
  wire y_aliased_s1 = alias_check && (y_first_behind || y_second_behind);

  // s1: centre operands of the own direction
  wire [FP32_W-1:0] flat_x = flushed(dir_x);
  wire [FP32_W-1:0] flat_y = flushed(dir_y);
  wire [FP32_W-1:0] flat_z = flushed(dir_z);
  reg [FP32_W-1:0] sc_s1;
  reg [FP32_W-1:0] tc_s1;

  always @(*) begin
    case (face_s1)
      FACE_POS_X: begin
        sc_s1 = negated(flat_z);
        tc_s1 = negated(flat_y);
      end
      FACE_NEG_X: begin
        sc_s1 = flat_z;
        tc_s1 = negated(flat_y);
      end
      FACE_POS_Y: begin
        sc_s1 = flat_x;
        tc_s1 = flat_z;
      end
      FACE_NEG_Y: begin
        sc_s1 = flat_x;
        tc_s1 = negated(flat_z);
      end
      FACE_POS_Z: begin
        sc_s1 = flat_x;
        tc_s1 = negated(flat_y);
      end
      default: begin
        sc_s1 = negated(flat_x);
        tc_s1 = negated(flat_y);
      end
    endcase
  end

  wire [FP32_W-1:0] ma_s1 = {1'b0, major_mag};
  wire [SEXP_W-1:0] exp_offset_s1 = SCALE_BIAS - {{(SEXP_W - EXP_W - 1) {1'b0}}, major_mag[MAG_W-1:FRAC_W], 1'b0};

  // s1: numerator signs per face
  wire s_negate_s1 = (face_s1 == FACE_NEG_Y);
  wire t_negate_s1 = (face_s1 == FACE_NEG_X) || (face_s1 == FACE_POS_Y) ||
      (face_s1 == FACE_NEG_Y) || (face_s1 == FACE_POS_Z);

  reg [QC_FACE_W-1:0] face_s1_q;
  reg degenerate_s1_q;
  reg [FP32_W-1:0] sc_s1_q;
  reg [FP32_W-1:0] tc_s1_q;
  reg [FP32_W-1:0] ma_s1_q;
  reg [SEXP_W-1:0] exp_offset_s1_q;
  reg [GQ_INDEX_W-1:0] gq_index_s1_q;
  reg [GQ_FRAC_W-1:0] gq_frac_s1_q;
  reg s_negate_s1_q;
  reg t_negate_s1_q;
  reg [PAIRS-1:0] aliased_s1_q;

  always @(posedge clk) begin
    if (load_s1) begin
      face_s1_q <= face_s1;
      degenerate_s1_q <= degenerate_s1;
      sc_s1_q <= degenerate_s1 ? {FP32_W{1'b0}} : sc_s1;
      tc_s1_q <= degenerate_s1 ? {FP32_W{1'b0}} : tc_s1;
      ma_s1_q <= degenerate_s1 ? SINGLE_ONE : ma_s1;
      exp_offset_s1_q <= exp_offset_s1;
      gq_index_s1_q <= {1'b0, major_mag[FRAC_W-1-:8]};
      gq_frac_s1_q <= major_mag[FRAC_W-9-:GQ_FRAC_W];
      s_negate_s1_q <= s_negate_s1;
      t_negate_s1_q <= t_negate_s1;
      aliased_s1_q <= {y_aliased_s1, x_aliased_s1};
    end
  end

  // s2: GQ pair for the interpolation
  wire [GQ_W-1:0] gq_low_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GQ_W-1:0] gq_high_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GQ_INDEX_W-1:0] gq_next_s2 = gq_index_s1_q + 1'b1;

  cpt_cube_gq u_gq_low (
      .index_low(gq_index_s1_q[GQ_LOW_W-1:0]),
      .index_high(gq_index_s1_q[GQ_INDEX_W-1:GQ_LOW_W]),
      .gq(gq_low_s2)
  );

  cpt_cube_gq u_gq_high (
      .index_low(gq_next_s2[GQ_LOW_W-1:0]),
      .index_high(gq_next_s2[GQ_INDEX_W-1:GQ_LOW_W]),
      .gq(gq_high_s2)
  );

  // neighbouring entries differ by less than 2^11
  wire [DELTA_W-1:0] gq_delta_s2 = gq_low_s2[DELTA_W-1:0] - gq_high_s2[DELTA_W-1:0];

  reg [QC_FACE_W-1:0] face_s2_q;
  reg degenerate_s2_q;
  reg [FP32_W-1:0] sc_s2_q;
  reg [FP32_W-1:0] tc_s2_q;
  reg [FP32_W-1:0] ma_s2_q;
  reg [GQ_W-1:0] gq_s2_q;
  reg [DELTA_W-1:0] gq_delta_s2_q;
  reg [GQ_FRAC_W-1:0] gq_frac_s2_q;

  always @(posedge clk) begin
    if (load_s2) begin
      face_s2_q <= face_s1_q;
      degenerate_s2_q <= degenerate_s1_q;
      sc_s2_q <= sc_s1_q;
      tc_s2_q <= tc_s1_q;
      ma_s2_q <= ma_s1_q;
      gq_s2_q <= gq_low_s2;
      gq_delta_s2_q <= gq_delta_s2;
      gq_frac_s2_q <= gq_frac_s1_q;
    end
  end

  // s3: q = GQ[i] - floor(delta * j / 1024), as one sum so the product needs no separate carry
  // propagate adder; adding 1023 turns the floor of the difference into the floor of the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTERP_W-1:0] interp_s3 = {gq_s2_q, INTERP_ROUND} - gq_delta_s2_q * gq_frac_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [QC_FACE_W-1:0] face_s3_q;
  reg degenerate_s3_q;
  reg [FP32_W-1:0] sc_s3_q;
  reg [FP32_W-1:0] tc_s3_q;
  reg [FP32_W-1:0] ma_s3_q;
  reg [GQ_W-1:0] q_s3_q;

  always @(posedge clk) begin
    if (load_s3) begin
      face_s3_q <= face_s2_q;
      degenerate_s3_q <= degenerate_s2_q;
      sc_s3_q <= sc_s2_q;
      tc_s3_q <= tc_s2_q;
      ma_s3_q <= ma_s2_q;
      q_s3_q <= interp_s3[INTERP_W-1-:GQ_W];
    end
  end

  // s1: operands of the two numerators of each pair. Ns is c_xy on the y faces and c_xz
  // elsewhere, Nt is c_xy on the x faces and c_yz elsewhere, so only four of the six products
  // of a pair are formed
  wire y_axis_s1 = (axis == AXIS_Y);
  wire x_axis_s1 = (axis == AXIS_X);

  wire [FP32_W-1:0] deriv_s_s4[0:PAIRS-1];
  wire [FP32_W-1:0] deriv_t_s4[0:PAIRS-1];

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire [ VEC_W-1:0] first = (pair == 0) ? x_first : y_first;
      wire [ VEC_W-1:0] second = (pair == 0) ? x_second : y_second;

      wire [FP32_W-1:0] first_x = first[0*FP32_W+:FP32_W];
      wire [FP32_W-1:0] first_y = first[1*FP32_W+:FP32_W];
      wire [FP32_W-1:0] first_z = first[2*FP32_W+:FP32_W];
      wire [FP32_W-1:0] second_x = second[0*FP32_W+:FP32_W];
      wire [FP32_W-1:0] second_y = second[1*FP32_W+:FP32_W];
      wire [FP32_W-1:0] second_z = second[2*FP32_W+:FP32_W];

      wire [  CB_W-1:0] s_bus;
      wire [  CB_W-1:0] t_bus;

      cpt_cube_cross u_cross_s (
          .clk(clk),
          .load(load_s1),
          .pa(first_x),
          .pb(y_axis_s1 ? first_y : first_z),
          .qa(second_x),
          .qb(y_axis_s1 ? second_y : second_z),
          .mant_one(s_bus[CB_MANT_ONE_LSB+:PROD_W]),
          .mant_two(s_bus[CB_MANT_TWO_LSB+:PROD_W]),
          .exp_large(s_bus[CB_EXP_LSB+:EXP_SUM_W]),
          .shift(s_bus[CB_SHIFT_LSB+:SHIFT_W]),
          .sticky(s_bus[CB_STICKY_BIT]),
          .swap(s_bus[CB_SWAP_BIT]),
          .subtract(s_bus[CB_SUBTRACT_BIT]),
          .sign_one(s_bus[CB_SIGN_ONE_BIT]),
          .nan_result(s_bus[CB_NAN_BIT]),
          .inf_result(s_bus[CB_INF_BIT]),
          .inf_negative(s_bus[CB_INF_SIGN_BIT])
      );

      cpt_cube_cross u_cross_t (
          .clk(clk),
          .load(load_s1),
          .pa(x_axis_s1 ? first_x : first_y),
          .pb(x_axis_s1 ? first_y : first_z),
          .qa(x_axis_s1 ? second_x : second_y),
          .qb(x_axis_s1 ? second_y : second_z),
          .mant_one(t_bus[CB_MANT_ONE_LSB+:PROD_W]),
          .mant_two(t_bus[CB_MANT_TWO_LSB+:PROD_W]),
          .exp_large(t_bus[CB_EXP_LSB+:EXP_SUM_W]),
          .shift(t_bus[CB_SHIFT_LSB+:SHIFT_W]),
          .sticky(t_bus[CB_STICKY_BIT]),
          .swap(t_bus[CB_SWAP_BIT]),
          .subtract(t_bus[CB_SUBTRACT_BIT]),
          .sign_one(t_bus[CB_SIGN_ONE_BIT]),
          .nan_result(t_bus[CB_NAN_BIT]),
          .inf_result(t_bus[CB_INF_BIT]),
          .inf_negative(t_bus[CB_INF_SIGN_BIT])
      );

      cpt_cube_numer u_numer_s (
          .clk(clk),
          .load_s2(load_s2),
          .load_s3(load_s3),
          .mant_one(s_bus[CB_MANT_ONE_LSB+:PROD_W]),
          .mant_two(s_bus[CB_MANT_TWO_LSB+:PROD_W]),
          .exp_large(s_bus[CB_EXP_LSB+:EXP_SUM_W]),
          .shift(s_bus[CB_SHIFT_LSB+:SHIFT_W]),
          .sticky(s_bus[CB_STICKY_BIT]),
          .swap(s_bus[CB_SWAP_BIT]),
          .subtract(s_bus[CB_SUBTRACT_BIT]),
          .sign_one(s_bus[CB_SIGN_ONE_BIT]),
          .nan_result(s_bus[CB_NAN_BIT]),
          .inf_result(s_bus[CB_INF_BIT]),
          .inf_negative(s_bus[CB_INF_SIGN_BIT]),
          .aliased(aliased_s1_q[pair]),
          .negate(s_negate_s1_q),
          .exp_offset(exp_offset_s1_q),
          .q(q_s3_q),
          .deriv(deriv_s_s4[pair])
      );

      cpt_cube_numer u_numer_t (
          .clk(clk),
          .load_s2(load_s2),
          .load_s3(load_s3),
          .mant_one(t_bus[CB_MANT_ONE_LSB+:PROD_W]),
          .mant_two(t_bus[CB_MANT_TWO_LSB+:PROD_W]),
          .exp_large(t_bus[CB_EXP_LSB+:EXP_SUM_W]),
          .shift(t_bus[CB_SHIFT_LSB+:SHIFT_W]),
          .sticky(t_bus[CB_STICKY_BIT]),
          .swap(t_bus[CB_SWAP_BIT]),
          .subtract(t_bus[CB_SUBTRACT_BIT]),
          .sign_one(t_bus[CB_SIGN_ONE_BIT]),
          .nan_result(t_bus[CB_NAN_BIT]),
          .inf_result(t_bus[CB_INF_BIT]),
          .inf_negative(t_bus[CB_INF_SIGN_BIT]),
          .aliased(aliased_s1_q[pair]),
          .negate(t_negate_s1_q),
          .exp_offset(exp_offset_s1_q),
          .q(q_s3_q),
          .deriv(deriv_t_s4[pair])
      );
    end
  endgenerate

  // s4: record, degenerate lanes with zero derivatives
  wire [FP32_W-1:0] dsdx_s4 = degenerate_s3_q ? {FP32_W{1'b0}} : deriv_s_s4[0];
  wire [FP32_W-1:0] dtdx_s4 = degenerate_s3_q ? {FP32_W{1'b0}} : deriv_t_s4[0];
  wire [FP32_W-1:0] dsdy_s4 = degenerate_s3_q ? {FP32_W{1'b0}} : deriv_s_s4[1];
  wire [FP32_W-1:0] dtdy_s4 = degenerate_s3_q ? {FP32_W{1'b0}} : deriv_t_s4[1];

  assign record[QC_FACE_LSB+:QC_FACE_W] = face_s3_q;
  assign record[QC_SC_LSB+:FP32_W] = sc_s3_q;
  assign record[QC_TC_LSB+:FP32_W] = tc_s3_q;
  assign record[QC_MA_LSB+:FP32_W] = ma_s3_q;
  assign record[QC_DSDX_LSB+:FP32_W] = dsdx_s4;
  assign record[QC_DTDX_LSB+:FP32_W] = dtdx_s4;
  assign record[QC_DSDY_LSB+:FP32_W] = dsdy_s4;
  assign record[QC_DTDY_LSB+:FP32_W] = dtdy_s4;

endmodule
