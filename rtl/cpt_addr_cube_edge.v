module cpt_addr_cube_edge (
    face,
    side,
    adjacent,
    shared,
    reversed
);

  localparam FACE_W = 3;
  localparam SIDE_W = 2;

  // faces in layer order
  localparam [FACE_W-1:0] FACE_PX = 3'd0;
  localparam [FACE_W-1:0] FACE_NX = 3'd1;
  localparam [FACE_W-1:0] FACE_PY = 3'd2;
  localparam [FACE_W-1:0] FACE_NY = 3'd3;
  localparam [FACE_W-1:0] FACE_PZ = 3'd4;
  localparam [FACE_W-1:0] FACE_NZ = 3'd5;

  // edges as {t axis, high side}
  localparam [SIDE_W-1:0] EDGE_S0 = 2'd0;
  localparam [SIDE_W-1:0] EDGE_S1 = 2'd1;
  localparam [SIDE_W-1:0] EDGE_T0 = 2'd2;
  localparam [SIDE_W-1:0] EDGE_T1 = 2'd3;

  input [FACE_W-1:0] face;
  input [SIDE_W-1:0] side;
  output reg [FACE_W-1:0] adjacent;
  output reg [SIDE_W-1:0] shared;
  output reg reversed;

  wire [FACE_W+SIDE_W-1:0] entry = {face, side};

  always @(*) begin
    case (entry)
      {FACE_PX, EDGE_S0} : {adjacent, shared, reversed} = {FACE_PZ, EDGE_S1, 1'b0};
      {FACE_PX, EDGE_S1} : {adjacent, shared, reversed} = {FACE_NZ, EDGE_S0, 1'b0};
      {FACE_PX, EDGE_T0} : {adjacent, shared, reversed} = {FACE_PY, EDGE_S1, 1'b1};
      {FACE_PX, EDGE_T1} : {adjacent, shared, reversed} = {FACE_NY, EDGE_S1, 1'b0};
      {FACE_NX, EDGE_S0} : {adjacent, shared, reversed} = {FACE_NZ, EDGE_S1, 1'b0};
      {FACE_NX, EDGE_S1} : {adjacent, shared, reversed} = {FACE_PZ, EDGE_S0, 1'b0};
      {FACE_NX, EDGE_T0} : {adjacent, shared, reversed} = {FACE_PY, EDGE_S0, 1'b0};
      {FACE_NX, EDGE_T1} : {adjacent, shared, reversed} = {FACE_NY, EDGE_S0, 1'b1};
      {FACE_PY, EDGE_S0} : {adjacent, shared, reversed} = {FACE_NX, EDGE_T0, 1'b0};
      {FACE_PY, EDGE_S1} : {adjacent, shared, reversed} = {FACE_PX, EDGE_T0, 1'b1};
      {FACE_PY, EDGE_T0} : {adjacent, shared, reversed} = {FACE_NZ, EDGE_T0, 1'b1};
      {FACE_PY, EDGE_T1} : {adjacent, shared, reversed} = {FACE_PZ, EDGE_T0, 1'b0};
      {FACE_NY, EDGE_S0} : {adjacent, shared, reversed} = {FACE_NX, EDGE_T1, 1'b1};
      {FACE_NY, EDGE_S1} : {adjacent, shared, reversed} = {FACE_PX, EDGE_T1, 1'b0};
      {FACE_NY, EDGE_T0} : {adjacent, shared, reversed} = {FACE_PZ, EDGE_T1, 1'b0};
      {FACE_NY, EDGE_T1} : {adjacent, shared, reversed} = {FACE_NZ, EDGE_T1, 1'b1};
      {FACE_PZ, EDGE_S0} : {adjacent, shared, reversed} = {FACE_NX, EDGE_S1, 1'b0};
      {FACE_PZ, EDGE_S1} : {adjacent, shared, reversed} = {FACE_PX, EDGE_S0, 1'b0};
      {FACE_PZ, EDGE_T0} : {adjacent, shared, reversed} = {FACE_PY, EDGE_T1, 1'b0};
      {FACE_PZ, EDGE_T1} : {adjacent, shared, reversed} = {FACE_NY, EDGE_T0, 1'b0};
      {FACE_NZ, EDGE_S0} : {adjacent, shared, reversed} = {FACE_PX, EDGE_S1, 1'b0};
      {FACE_NZ, EDGE_S1} : {adjacent, shared, reversed} = {FACE_NX, EDGE_S0, 1'b0};
      {FACE_NZ, EDGE_T0} : {adjacent, shared, reversed} = {FACE_PY, EDGE_T0, 1'b1};
      {FACE_NZ, EDGE_T1} : {adjacent, shared, reversed} = {FACE_NY, EDGE_T1, 1'b1};
      // faces 6 and 7 are never sent, and fold onto themselves
      default: {adjacent, shared, reversed} = {face, side, 1'b0};
    endcase
  end

endmodule
