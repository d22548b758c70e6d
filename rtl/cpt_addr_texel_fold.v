module cpt_addr_texel_fold (
    cube,
    face,
    adjacent,
    shared,
    reversed,
    size_m1,
    x_low,
    x_high,
    x_low_rev,
    x_high_rev,
    x_low_below,
    x_low_above,
    x_high_above,
    y_low,
    y_high,
    y_low_rev,
    y_high_rev,
    y_low_below,
    y_low_above,
    y_high_above,
    x_fold,
    y_fold,
    face_fold
);

  localparam COORD_W = 14;
  localparam FACE_W = 3;
  localparam SIDE_W = 2;
  localparam SIDES = 4;
  localparam CORNERS = 4;

  input cube;
  input [FACE_W-1:0] face;
  input [SIDES*FACE_W-1:0] adjacent;
  input [SIDES*SIDE_W-1:0] shared;
  input [SIDES-1:0] reversed;
  input [COORD_W-1:0] size_m1;
  input [COORD_W-1:0] x_low;
  input [COORD_W-1:0] x_high;
  input [COORD_W-1:0] x_low_rev;
  input [COORD_W-1:0] x_high_rev;
  input x_low_below;
  input x_low_above;
  input x_high_above;
  input [COORD_W-1:0] y_low;
  input [COORD_W-1:0] y_high;
  input [COORD_W-1:0] y_low_rev;
  input [COORD_W-1:0] y_high_rev;
  input y_low_below;
  input y_low_above;
  input y_high_above;
  output [CORNERS*COORD_W-1:0] x_fold;
  output [CORNERS*COORD_W-1:0] y_fold;
  output [CORNERS*FACE_W-1:0] face_fold;

  genvar c;
  generate
    for (c = 0; c < CORNERS; c = c + 1) begin : g_corner
      localparam COL = c % 2;
      localparam ROW = c / 2;

      // indices of the corner, clamped into the face
      wire [COORD_W-1:0] x = (COL == 1) ? x_high : x_low;
      wire [COORD_W-1:0] x_rev = (COL == 1) ? x_high_rev : x_low_rev;
      wire x_below = (COL == 1) ? 1'b0 : x_low_below;
      wire x_above = (COL == 1) ? x_high_above : x_low_above;
      wire [COORD_W-1:0] y = (ROW == 1) ? y_high : y_low;
      wire [COORD_W-1:0] y_rev = (ROW == 1) ? y_high_rev : y_low_rev;
      wire y_below = (ROW == 1) ? 1'b0 : y_low_below;
      wire y_above = (ROW == 1) ? y_high_above : y_low_above;

      // one index outside crosses its edge; both outside keep the clamped texel
      wire x_outside = cube && (x_below || x_above);
      wire y_outside = cube && (y_below || y_above);
      wire crossing = x_outside ^ y_outside;
      wire [SIDE_W-1:0] side = x_outside ? {1'b0, x_above} : {1'b1, y_above};

      // adjacent face
      wire [FACE_W-1:0] to_face = adjacent[side*FACE_W+:FACE_W];
      wire [SIDE_W-1:0] to_edge = shared[side*SIDE_W+:SIDE_W];
      wire to_reversed = reversed[side];
      wire [COORD_W-1:0] along = x_outside ? (to_reversed ? y_rev : y) : (to_reversed ? x_rev : x);
      wire [COORD_W-1:0] across = to_edge[0] ? size_m1 : {COORD_W{1'b0}};

      assign x_fold[c*COORD_W+:COORD_W]  = !crossing ? x : to_edge[1] ? along : across;
      assign y_fold[c*COORD_W+:COORD_W]  = !crossing ? y : to_edge[1] ? across : along;
      assign face_fold[c*FACE_W+:FACE_W] = crossing ? to_face : face;
    end
  endgenerate

endmodule
