module cpt_cube_lane (
    clk,
    load_s1,
    load_s2,
    load_s3,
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
  localparam CROSSES = 3;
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

  // cross components P[a] * Q[b] - P[b] * Q[a]
  localparam CROSS_XY = 0;
  localparam CROSS_XZ = 1;
  localparam CROSS_YZ = 2;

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
  input load_s1;
  input load_s2;
  input load_s3;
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

  // s1: face selection
  wire [FP32_W-1:0] dir_x = direction[0*FP32_W+:FP32_W];
  wire [FP32_W-1:0] dir_y = direction[1*FP32_W+:FP32_W];
  wire [FP32_W-1:0] dir_z = direction[2*FP32_W+:FP32_W];
  wire [MAG_W-1:0] mag_x = magnitude(dir_x[MAG_W-1:0]);
  wire [MAG_W-1:0] mag_y = magnitude(dir_y[MAG_W-1:0]);
  wire [MAG_W-1:0] mag_z = magnitude(dir_z[MAG_W-1:0]);
  wire z_major = (mag_z >= mag_x) && (mag_z >= mag_y);
  wire y_major = !z_major && (mag_y >= mag_x);
  wire [FP32_W-1:0] major = z_major ? dir_z : (y_major ? dir_y : dir_x);
  wire [MAG_W-1:0] major_mag = z_major ? mag_z : (y_major ? mag_y : mag_x);
  wire [AXIS_W-1:0] axis = z_major ? AXIS_Z : (y_major ? AXIS_Y : AXIS_X);
  wire major_nan = (major[MAG_W-1:FRAC_W] == EXP_MAX) && (major[FRAC_W-1:0] != {FRAC_W{1'b0}});
  wire major_negative = major[FP32_W-1] && !major_nan;
  wire [QC_FACE_W-1:0] face_s1 = {axis, major_negative};
  wire special_x = (dir_x[MAG_W-1:FRAC_W] == EXP_MAX);
  wire special_y = (dir_y[MAG_W-1:FRAC_W] == EXP_MAX);
  wire special_z = (dir_z[MAG_W-1:FRAC_W] == EXP_MAX);
  wire degenerate_s1 = (major_mag == {MAG_W{1'b0}}) || special_x || special_y || special_z;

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

  // s1: numerator sources and signs per face
  wire s_from_xy_s1 = (axis == AXIS_Y);
  wire t_from_xy_s1 = (axis == AXIS_X);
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
  reg s_from_xy_s1_q;
  reg t_from_xy_s1_q;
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
      s_from_xy_s1_q <= s_from_xy_s1;
      t_from_xy_s1_q <= t_from_xy_s1;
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

  // derivative pairs
  wire [FP32_W-1:0] deriv_s_s4[0:PAIRS-1];
  wire [FP32_W-1:0] deriv_t_s4[0:PAIRS-1];

  genvar pair;
  genvar comp;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire [VEC_W-1:0] first = (pair == 0) ? x_first : y_first;
      wire [VEC_W-1:0] second = (pair == 0) ? x_second : y_second;
      wire [CB_W-1:0] cross_bus[0:CROSSES-1];

      for (comp = 0; comp < CROSSES; comp = comp + 1) begin : g_cross
        localparam AXIS_A = (comp == CROSS_YZ) ? 1 : 0;
        localparam AXIS_B = (comp == CROSS_XY) ? 1 : 2;

        cpt_cube_cross u_cross (
            .clk(clk),
            .load(load_s1),
            .pa(first[AXIS_A*FP32_W+:FP32_W]),
            .pb(first[AXIS_B*FP32_W+:FP32_W]),
            .qa(second[AXIS_A*FP32_W+:FP32_W]),
            .qb(second[AXIS_B*FP32_W+:FP32_W]),
            .mant_one(cross_bus[comp][CB_MANT_ONE_LSB+:PROD_W]),
            .mant_two(cross_bus[comp][CB_MANT_TWO_LSB+:PROD_W]),
            .exp_large(cross_bus[comp][CB_EXP_LSB+:EXP_SUM_W]),
            .shift(cross_bus[comp][CB_SHIFT_LSB+:SHIFT_W]),
            .sticky(cross_bus[comp][CB_STICKY_BIT]),
            .swap(cross_bus[comp][CB_SWAP_BIT]),
            .subtract(cross_bus[comp][CB_SUBTRACT_BIT]),
            .sign_one(cross_bus[comp][CB_SIGN_ONE_BIT]),
            .nan_result(cross_bus[comp][CB_NAN_BIT]),
            .inf_result(cross_bus[comp][CB_INF_BIT]),
            .inf_negative(cross_bus[comp][CB_INF_SIGN_BIT])
        );
      end

      // s2: Ns takes c_xy on the y faces and c_xz elsewhere, Nt c_xy on the x faces and c_yz elsewhere
      wire [CB_W-1:0] s_bus = s_from_xy_s1_q ? cross_bus[CROSS_XY] : cross_bus[CROSS_XZ];
      wire [CB_W-1:0] t_bus = t_from_xy_s1_q ? cross_bus[CROSS_XY] : cross_bus[CROSS_YZ];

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
