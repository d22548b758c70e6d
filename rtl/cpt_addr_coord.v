module cpt_addr_coord (
    clk,
    u_s1,
    v_s1,
    wrap_u_s1,
    wrap_v_s1,
    cube_s1,
    face_s1,
    point_s1,
    width_s2,
    height_s2,
    block_s4,
    elem_s4,
    x_s4,
    row_s4,
    row_offset_s4,
    y_s4,
    face_s4,
    border_s4,
    fx_s4,
    fy_s4
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FP_W = 32;
  localparam WRAP_W = 2;
  localparam LEVELS = 2;
  localparam SIZE_W = 15;
  localparam COORD_W = 14;
  localparam FRAC_W = CPT_FRAC_W;
  localparam FACE_W = 3;
  localparam SIDE_W = 2;
  localparam SIDES = 4;
  localparam CORNERS = 4;
  localparam TEXELS = LEVELS * CORNERS;
  localparam FIX_W = 32;
  localparam M_W = FIX_W + 2;
  localparam DEPTH_W = FIX_W + 1;
  localparam FOLD_W = FIX_W + 1;
  localparam ROW_W = 12;

  input clk;
  input [FP_W-1:0] u_s1;
  input [FP_W-1:0] v_s1;
  input [WRAP_W-1:0] wrap_u_s1;
  input [WRAP_W-1:0] wrap_v_s1;
  input cube_s1;
  input [FACE_W-1:0] face_s1;
  input point_s1;
  input [LEVELS*SIZE_W-1:0] width_s2;
  input [LEVELS*SIZE_W-1:0] height_s2;
  input block_s4;
  input [CPT_ECLASS_W-1:0] elem_s4;
  output [TEXELS*COORD_W-1:0] x_s4;
  output [TEXELS*ROW_W-1:0] row_s4;
  output [TEXELS*COORD_W-1:0] row_offset_s4;
  output [TEXELS*COORD_W-1:0] y_s4;
  output [TEXELS*FACE_W-1:0] face_s4;
  output [TEXELS-1:0] border_s4;
  output [LEVELS*FRAC_W-1:0] fx_s4;
  output [LEVELS*FRAC_W-1:0] fy_s4;

  // a cube coordinate is converted as for clamp to border, which keeps U in [-2^32, 2^33)
  wire [WRAP_W-1:0] convert_u_s1 = cube_s1 ? CPT_WRAP_BORDER : wrap_u_s1;
  wire [WRAP_W-1:0] convert_v_s1 = cube_s1 ? CPT_WRAP_BORDER : wrap_v_s1;

  reg cube_s2;
  reg point_s2;
  reg [WRAP_W-1:0] wrap_u_s2;
  reg [WRAP_W-1:0] wrap_v_s2;
  reg cube_s3;
  reg point_s3;
  reg [WRAP_W-1:0] wrap_u_s3;
  reg [WRAP_W-1:0] wrap_v_s3;

  always @(posedge clk) begin
    cube_s2   <= cube_s1;
    point_s2  <= point_s1;
    wrap_u_s2 <= wrap_u_s1;
    wrap_v_s2 <= wrap_v_s1;
    cube_s3   <= cube_s2;
    point_s3  <= point_s2;
    wrap_u_s3 <= wrap_u_s2;
    wrap_v_s3 <= wrap_v_s2;
  end

  // probe fold
  wire [M_W-1:0] u_fixed_s1;
  wire [M_W-1:0] v_fixed_s1;
  wire [DEPTH_W-1:0] u_depth_s1;
  wire [DEPTH_W-1:0] v_depth_s1;
  wire u_above_s1;
  wire v_above_s1;
  wire fold_s3;
  wire [FACE_W-1:0] face_s3;
  wire [FOLD_W-1:0] u_operand_s3;
  wire [FOLD_W-1:0] v_operand_s3;
  wire u_negate_s3;
  wire v_negate_s3;

  cpt_addr_probe_fold u_probe_fold (
      .clk(clk),
      .cube_s1(cube_s1),
      .face_s1(face_s1),
      .u_fixed_s1(u_fixed_s1),
      .v_fixed_s1(v_fixed_s1),
      .u_depth_s1(u_depth_s1),
      .v_depth_s1(v_depth_s1),
      .u_above_s1(u_above_s1),
      .v_above_s1(v_above_s1),
      .fold_s3(fold_s3),
      .face_s3(face_s3),
      .u_operand_s3(u_operand_s3),
      .v_operand_s3(v_operand_s3),
      .u_negate_s3(u_negate_s3),
      .v_negate_s3(v_negate_s3)
  );

  // edges of the probe's face
  wire [FACE_W-1:0] probe_face_s3 = cube_s3 ? face_s3 : {FACE_W{1'b0}};
  wire [SIDES*FACE_W-1:0] adjacent_s3;
  wire [SIDES*SIDE_W-1:0] shared_s3;
  wire [SIDES-1:0] reversed_s3;

  genvar e;
  generate
    for (e = 0; e < SIDES; e = e + 1) begin : g_edge
      localparam [SIDE_W-1:0] SIDE = e;

      cpt_addr_cube_edge u_edge (
          .face(probe_face_s3),
          .side(SIDE),
          .adjacent(adjacent_s3[e*FACE_W+:FACE_W]),
          .shared(shared_s3[e*SIDE_W+:SIDE_W]),
          .reversed(reversed_s3[e])
      );
    end
  endgenerate

  reg cube_s4;
  reg point_s4;
  reg repeat_u_s4;
  reg repeat_v_s4;
  reg border_u_s4;
  reg border_v_s4;
  reg [FACE_W-1:0] probe_face_s4;
  reg [SIDES*FACE_W-1:0] adjacent_s4;
  reg [SIDES*SIDE_W-1:0] shared_s4;
  reg [SIDES-1:0] reversed_s4;

  // a cube keeps no wrap mode, and its indices clamp as for clamp to edge
  always @(posedge clk) begin
    cube_s4 <= cube_s3;
    point_s4 <= point_s3;
    repeat_u_s4 <= !cube_s3 && (wrap_u_s3 == CPT_WRAP_REPEAT);
    repeat_v_s4 <= !cube_s3 && (wrap_v_s3 == CPT_WRAP_REPEAT);
    border_u_s4 <= !cube_s3 && (wrap_u_s3 == CPT_WRAP_BORDER);
    border_v_s4 <= !cube_s3 && (wrap_v_s3 == CPT_WRAP_BORDER);
    probe_face_s4 <= probe_face_s3;
    adjacent_s4 <= adjacent_s3;
    shared_s4 <= shared_s3;
    reversed_s4 <= reversed_s3;
  end

  // axes
  wire [LEVELS*COORD_W-1:0] x0_s4;
  wire [LEVELS*COORD_W-1:0] x1_s4;
  wire [LEVELS*COORD_W-1:0] y0_s4;
  wire [LEVELS*COORD_W-1:0] y1_s4;
  wire [LEVELS*COORD_W-1:0] x0_rev_s4;
  wire [LEVELS*COORD_W-1:0] x1_rev_s4;
  wire [LEVELS*COORD_W-1:0] y0_rev_s4;
  wire [LEVELS*COORD_W-1:0] y1_rev_s4;
  wire [LEVELS-1:0] x0_out_s4;
  wire [LEVELS-1:0] x1_out_s4;
  wire [LEVELS-1:0] y0_out_s4;
  wire [LEVELS-1:0] y1_out_s4;
  wire [LEVELS-1:0] x0_below_s4;
  wire [LEVELS-1:0] x0_above_s4;
  wire [LEVELS-1:0] x1_above_s4;
  wire [LEVELS-1:0] y0_below_s4;
  wire [LEVELS-1:0] y0_above_s4;
  wire [LEVELS-1:0] y1_above_s4;
  wire [LEVELS*COORD_W-1:0] width_m1_s4;
  // cube faces are square, so the width serves both axes, and only the bound checker reads
  // the level sizes
  // verilator lint_off UNUSEDSIGNAL
  wire [LEVELS*COORD_W-1:0] height_m1_s4;
  wire [LEVELS*SIZE_W-1:0] u_size_s4;
  wire [LEVELS*SIZE_W-1:0] v_size_s4;
  // verilator lint_on UNUSEDSIGNAL

  cpt_addr_axis u_axis_u (
      .clk(clk),
      .coord_s1(u_s1),
      .wrap_s1(convert_u_s1),
      .fixed_s1(u_fixed_s1),
      .depth_s1(u_depth_s1),
      .above_s1(u_above_s1),
      .cube_s1(cube_s1),
      .fold_s3(fold_s3),
      .fold_operand_s3(u_operand_s3),
      .fold_negate_s3(u_negate_s3),
      .point_s3(point_s3),
      .point_s4(point_s4),
      .repeat_s4(repeat_u_s4),
      .border_s4(border_u_s4),
      .size_s2(width_s2),
      .low_s4(x0_s4),
      .high_s4(x1_s4),
      .low_out_s4(x0_out_s4),
      .high_out_s4(x1_out_s4),
      .low_rev_s4(x0_rev_s4),
      .high_rev_s4(x1_rev_s4),
      .low_below_s4(x0_below_s4),
      .low_above_s4(x0_above_s4),
      .high_above_s4(x1_above_s4),
      .size_m1_s4(width_m1_s4),
      .level_size_s4(u_size_s4),
      .frac_s4(fx_s4)
  );

  cpt_addr_axis u_axis_v (
      .clk(clk),
      .coord_s1(v_s1),
      .wrap_s1(convert_v_s1),
      .fixed_s1(v_fixed_s1),
      .depth_s1(v_depth_s1),
      .above_s1(v_above_s1),
      .cube_s1(cube_s1),
      .fold_s3(fold_s3),
      .fold_operand_s3(v_operand_s3),
      .fold_negate_s3(v_negate_s3),
      .point_s3(point_s3),
      .point_s4(point_s4),
      .repeat_s4(repeat_v_s4),
      .border_s4(border_v_s4),
      .size_s2(height_s2),
      .low_s4(y0_s4),
      .high_s4(y1_s4),
      .low_out_s4(y0_out_s4),
      .high_out_s4(y1_out_s4),
      .low_rev_s4(y0_rev_s4),
      .high_rev_s4(y1_rev_s4),
      .low_below_s4(y0_below_s4),
      .low_above_s4(y0_above_s4),
      .high_above_s4(y1_above_s4),
      .size_m1_s4(height_m1_s4),
      .level_size_s4(v_size_s4),
      .frac_s4(fy_s4)
  );

  // texel fold per level
  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_level
      localparam T = j * CORNERS;
      wire [CORNERS*COORD_W-1:0] x_fold;
      wire [CORNERS*COORD_W-1:0] y_fold;
      wire [ CORNERS*FACE_W-1:0] face_fold;

      cpt_addr_texel_fold u_texel_fold (
          .cube(cube_s4),
          .face(probe_face_s4),
          .adjacent(adjacent_s4),
          .shared(shared_s4),
          .reversed(reversed_s4),
          .size_m1(width_m1_s4[j*COORD_W+:COORD_W]),
          .x_low(x0_s4[j*COORD_W+:COORD_W]),
          .x_high(x1_s4[j*COORD_W+:COORD_W]),
          .x_low_rev(x0_rev_s4[j*COORD_W+:COORD_W]),
          .x_high_rev(x1_rev_s4[j*COORD_W+:COORD_W]),
          .x_low_below(x0_below_s4[j]),
          .x_low_above(x0_above_s4[j]),
          .x_high_above(x1_above_s4[j]),
          .y_low(y0_s4[j*COORD_W+:COORD_W]),
          .y_high(y1_s4[j*COORD_W+:COORD_W]),
          .y_low_rev(y0_rev_s4[j*COORD_W+:COORD_W]),
          .y_high_rev(y1_rev_s4[j*COORD_W+:COORD_W]),
          .y_low_below(y0_below_s4[j]),
          .y_low_above(y0_above_s4[j]),
          .y_high_above(y1_above_s4[j]),
          .x_fold(x_fold),
          .y_fold(y_fold),
          .face_fold(face_fold)
      );

      genvar c;
      for (c = 0; c < CORNERS; c = c + 1) begin : g_corner
        localparam COL = c % 2;
        localparam ROW = c / 2;
        wire x_out = (COL == 1) ? x1_out_s4[j] : x0_out_s4[j];
        wire y_out = (ROW == 1) ? y1_out_s4[j] : y0_out_s4[j];

        // tile row of the texel, and its line within the tile row (tile column * lines per
        // tile + line in tile), for the line address
        wire [COORD_W-1:0] x = x_fold[c*COORD_W+:COORD_W];
        wire [COORD_W-1:0] y = y_fold[c*COORD_W+:COORD_W];
        // bit 0 of the element column never selects a line
        // verilator lint_off UNUSEDSIGNAL
        wire [COORD_W-1:0] ex = block_s4 ? {2'b00, x[COORD_W-1:2]} : x;
        // verilator lint_on UNUSEDSIGNAL
        wire ey_half = block_s4 ? y[3] : y[1];
        reg [COORD_W-1:0] row_offset;
        always @(*) begin
          case (elem_s4)
            CPT_ELEM_8B: row_offset = {1'b0, ex[COORD_W-1:2], ey_half};
            CPT_ELEM_16B: row_offset = {ex[COORD_W-1:2], ey_half, ex[1]};
            default: row_offset = {2'b00, ex[COORD_W-1:2]};
          endcase
        end

        assign x_s4[(T+c)*COORD_W+:COORD_W] = x;
        assign y_s4[(T+c)*COORD_W+:COORD_W] = y;
        assign row_s4[(T+c)*ROW_W+:ROW_W] = block_s4 ? {2'b00, y[COORD_W-1:4]} : y[COORD_W-1:2];
        assign row_offset_s4[(T+c)*COORD_W+:COORD_W] = row_offset;
        assign face_s4[(T+c)*FACE_W+:FACE_W] = face_fold[c*FACE_W+:FACE_W];
        assign border_s4[T+c] = x_out || y_out;
      end
    end
  endgenerate

endmodule
