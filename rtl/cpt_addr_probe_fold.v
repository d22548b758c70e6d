module cpt_addr_probe_fold (
    clk,
    cube_s1,
    face_s1,
    u_fixed_s1,
    v_fixed_s1,
    u_depth_s1,
    v_depth_s1,
    u_above_s1,
    v_above_s1,
    fold_s3,
    face_s3,
    u_operand_s3,
    v_operand_s3,
    u_negate_s3,
    v_negate_s3
);

  localparam FACE_W = 3;
  localparam SIDE_W = 2;
  localparam FIX_W = 32;
  localparam M_W = FIX_W + 2;
  localparam DEPTH_W = FIX_W + 1;
  localparam FOLD_W = FIX_W + 1;
  localparam INDEX_W = 11;
  localparam ROW_W = 6;
  localparam COLUMN_W = INDEX_W - ROW_W;
  localparam STEP_POS_W = 12;
  localparam RECIP_W = 25;
  localparam DIFF_W = 15;
  localparam ENTRY_W = RECIP_W + DIFF_W;
  localparam SPLIT = 12;
  localparam HIGH_W = RECIP_W - SPLIT;
  localparam FRACTION_W = 24;
  localparam INTERP_W = RECIP_W + STEP_POS_W;
  localparam PRODUCT_HIGH_W = M_W + HIGH_W + 1;
  localparam PRODUCT_LOW_W = M_W + SPLIT + 1;
  localparam SUM_W = M_W + RECIP_W + 1;
  localparam ALONG_W = SUM_W - FRACTION_W;

  input clk;
  input cube_s1;
  input [FACE_W-1:0] face_s1;
  input [M_W-1:0] u_fixed_s1;
  input [M_W-1:0] v_fixed_s1;
  input [DEPTH_W-1:0] u_depth_s1;
  input [DEPTH_W-1:0] v_depth_s1;
  input u_above_s1;
  input v_above_s1;
  output fold_s3;
  output [FACE_W-1:0] face_s3;
  output [FOLD_W-1:0] u_operand_s3;
  output [FOLD_W-1:0] v_operand_s3;
  output u_negate_s3;
  output v_negate_s3;

  // fold across the edge of the greater depth, the u axis on a tie
  wire u_out_s1 = (u_depth_s1 != {DEPTH_W{1'b0}});
  wire v_out_s1 = (v_depth_s1 != {DEPTH_W{1'b0}});
  wire fold_s1 = cube_s1 && (u_out_s1 || v_out_s1);
  wire across_v_s1 = (v_depth_s1 > u_depth_s1);

  // offset along the edge from the centre line, w - 2^31 = (w + 2^32) - 3 * 2^31
  localparam [M_W-1:0] ALONG_CENTRE = {3'b011, {(FIX_W - 1) {1'b0}}};
  wire [M_W-1:0] along_fixed_s1 = across_v_s1 ? u_fixed_s1 : v_fixed_s1;

  // reciprocal table entry of each depth. both are looked up beside the across compare and
  // selected after it, because a lookup after the depth select does not fit in this stage
  localparam INDEX_TOP = DEPTH_W - 1;
  localparam POSITION_TOP = INDEX_TOP - INDEX_W;
  wire [ENTRY_W-1:0] u_entry_s1;
  wire [ENTRY_W-1:0] v_entry_s1;

  cpt_addr_recip u_recip_u (
      .index_low(u_depth_s1[INDEX_TOP-COLUMN_W-:ROW_W]),
      .index_high(u_depth_s1[INDEX_TOP-:COLUMN_W]),
      .entry(u_entry_s1)
  );

  cpt_addr_recip u_recip_v (
      .index_low(v_depth_s1[INDEX_TOP-COLUMN_W-:ROW_W]),
      .index_high(v_depth_s1[INDEX_TOP-:COLUMN_W]),
      .entry(v_entry_s1)
  );

  reg fold_s2;
  reg [SIDE_W-1:0] side_s2;
  reg [FACE_W-1:0] face_s2;
  reg [ENTRY_W-1:0] entry_s2;
  reg [STEP_POS_W-1:0] position_s2;
  reg [M_W-1:0] along_s2;

  always @(posedge clk) begin
    fold_s2 <= fold_s1;
    side_s2 <= {across_v_s1, across_v_s1 ? v_above_s1 : u_above_s1};
    face_s2 <= face_s1;
    entry_s2 <= across_v_s1 ? v_entry_s1 : u_entry_s1;
    position_s2 <= across_v_s1 ? v_depth_s1[POSITION_TOP-:STEP_POS_W] :
        u_depth_s1[POSITION_TOP-:STEP_POS_W];
    along_s2 <= along_fixed_s1 - ALONG_CENTRE;
  end

  // adjacent face
  wire [FACE_W-1:0] adjacent_s2;
  wire [SIDE_W-1:0] shared_s2;
  wire reversed_s2;

  cpt_addr_cube_edge u_edge (
      .face(face_s2),
      .side(side_s2),
      .adjacent(adjacent_s2),
      .shared(shared_s2),
      .reversed(reversed_s2)
  );

  // reciprocal of 1 + d / 2^31, interpolated between two table entries; the low ten bits of
  // the depth take no part
  wire [RECIP_W-1:0] table_s2 = entry_s2[DIFF_W+:RECIP_W];
  wire [DIFF_W-1:0] step_s2 = entry_s2[DIFF_W-1:0];

  // r = R - ((R - R') * j >> 12), written as one subtraction whose low ones make the
  // truncated product round the difference down
  wire [DIFF_W+STEP_POS_W-1:0] delta_s2 = step_s2 * position_s2;
  // verilator lint_off UNUSEDSIGNAL
  wire [INTERP_W-1:0] interp_s2 = {table_s2, {STEP_POS_W{1'b1}}} -
      {{(INTERP_W - DIFF_W - STEP_POS_W) {1'b0}}, delta_s2};
  // verilator lint_on UNUSEDSIGNAL
  wire [RECIP_W-1:0] recip_s2 = interp_s2[INTERP_W-1:STEP_POS_W];

  // along product in two halves of r, added in the next stage
  wire signed [PRODUCT_HIGH_W-1:0] product_high_s2 =
      $signed(along_s2) * $signed({1'b0, recip_s2[RECIP_W-1:SPLIT]});
  wire signed [PRODUCT_LOW_W-1:0] product_low_s2 =
      $signed(along_s2) * $signed({1'b0, recip_s2[SPLIT-1:0]});

  reg fold_q;
  reg [FACE_W-1:0] face_q;
  reg [SIDE_W-1:0] shared_s3;
  reg reversed_s3;
  reg [RECIP_W-1:0] recip_s3;
  reg signed [PRODUCT_HIGH_W-1:0] product_high_s3;
  reg signed [PRODUCT_LOW_W-1:0] product_low_s3;

  always @(posedge clk) begin
    fold_q <= fold_s2;
    face_q <= fold_s2 ? adjacent_s2 : face_s2;
    shared_s3 <= shared_s2;
    reversed_s3 <= reversed_s2;
    recip_s3 <= recip_s2;
    product_high_s3 <= product_high_s2;
    product_low_s3 <= product_low_s2;
  end

  assign fold_s3 = fold_q;
  assign face_s3 = face_q;

  // along coordinate 2^31 + floor((w - 2^31) * r / 2^24), clamped to the face
  localparam signed [SUM_W-1:0] ALONG_ROUND = {
    {(SUM_W - FIX_W - FRACTION_W) {1'b0}}, 1'b1, {(FIX_W + FRACTION_W - 1) {1'b0}}
  };
  localparam signed [ALONG_W-1:0] ALONG_FULL = {{(ALONG_W - FIX_W - 1) {1'b0}}, 1'b1, {FIX_W{1'b0}}};
  wire signed [SUM_W-1:0] high_wide_s3 = {
    {(SUM_W - PRODUCT_HIGH_W) {product_high_s3[PRODUCT_HIGH_W-1]}}, product_high_s3
  };
  wire signed [SUM_W-1:0] low_wide_s3 = {
    {(SUM_W - PRODUCT_LOW_W) {product_low_s3[PRODUCT_LOW_W-1]}}, product_low_s3
  };
  // the fraction below the coordinate is dropped
  // verilator lint_off UNUSEDSIGNAL
  wire signed [SUM_W-1:0] sum_s3 = (high_wide_s3 <<< SPLIT) + low_wide_s3 + ALONG_ROUND;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ALONG_W-1:0] along_raw_s3 = sum_s3[SUM_W-1:FRACTION_W];
  wire [FOLD_W-1:0] along_s3 = along_raw_s3[ALONG_W-1] ? {FOLD_W{1'b0}} :
      (along_raw_s3 > ALONG_FULL) ? ALONG_FULL[FOLD_W-1:0] : along_raw_s3[FOLD_W-1:0];

  // across coordinate: 2^32 - a = 2^31 + 128 * r at a high shared edge, and a itself, passed
  // complemented, at a low one
  localparam [FOLD_W-1:0] ACROSS_HALF = {2'b01, {(FIX_W - 1) {1'b0}}};
  wire [FOLD_W-1:0] across_high_s3 = ACROSS_HALF + {1'b0, recip_s3, {(FIX_W - RECIP_W) {1'b0}}};
  wire across_negate_s3 = !shared_s3[0];
  wire [FOLD_W-1:0] across_s3 = across_high_s3 ^ {FOLD_W{across_negate_s3}};
  wire [FOLD_W-1:0] along_operand_s3 = along_s3 ^ {FOLD_W{reversed_s3}};

  // a shared t edge carries the across coordinate on v
  wire across_to_v_s3 = shared_s3[1];
  assign u_operand_s3 = across_to_v_s3 ? along_operand_s3 : across_s3;
  assign v_operand_s3 = across_to_v_s3 ? across_s3 : along_operand_s3;
  assign u_negate_s3 = across_to_v_s3 ? reversed_s3 : across_negate_s3;
  assign v_negate_s3 = across_to_v_s3 ? across_negate_s3 : reversed_s3;

endmodule
