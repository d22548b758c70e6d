module cpt_cube_chk (
    clk,
    rst_n,
    req_accept,
    cr_valid,
    cr_u,
    cr_v,
    cr_r,
    cube_valid,
    cube_data,
    cube_pop,
    push,
    push_data,
    queue_full,
    queue_count
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int COUNT_W = $clog2(CPT_CQ_DEPTH + 3);
  localparam int PTR_W = $clog2(CPT_CQ_DEPTH);
  localparam logic [COUNT_W-1:0] DEPTH = CPT_CQ_DEPTH;
  localparam int FP32_W = CPT_FP32_W;
  localparam int QUAD_W = CPT_QUAD_FP32_W;

  input logic clk;
  input logic rst_n;
  input logic req_accept;
  input logic cr_valid;
  input logic [QUAD_W-1:0] cr_u;
  input logic [QUAD_W-1:0] cr_v;
  input logic [QUAD_W-1:0] cr_r;
  input logic cube_valid;
  input logic [QC_W-1:0] cube_data;
  input logic cube_pop;
  input logic push;
  input logic [QC_W-1:0] push_data;
  input logic queue_full;
  input logic [COUNT_W-1:0] queue_count;

  // checks start at the first reset, because a random initial state can give an edge with reset
  // high at time 0
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // face of a direction: the largest magnitude, z before y before x on a tie, with zeros,
  // subnormals and nans read as zero; a nan major component counts as positive
  function automatic logic [QC_FACE_W-1:0] face_of(
      input logic [FP32_W-1:0] x, input logic [FP32_W-1:0] y, input logic [FP32_W-1:0] z);
    logic [FP32_W-1:0] component[3];
    logic [FP32_W-2:0] size[3];
    logic [1:0] axis;
    component = '{x, y, z};
    for (int k = 0; k < 3; k++) begin
      logic [7:0] exponent;
      exponent = component[k][30:23];
      size[k] = (exponent == 8'h00 || (exponent == 8'hff && component[k][22:0] != '0)) ? '0 :
          component[k][30:0];
    end
    if (size[2] >= size[0] && size[2] >= size[1]) axis = 2'd2;
    else if (size[1] >= size[0]) axis = 2'd1;
    else axis = 2'd0;
    face_of = {
      axis, component[axis][31] && !(component[axis][30:23] == 8'hff && component[axis][22:0] != '0)
    };
  endfunction

  logic [CPT_LANES-1:0][QC_FACE_W-1:0] face_cr;
  logic [CPT_LANES-1:0][QC_FACE_W-1:0] face_push;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      face_cr[lane] =
          face_of(cr_u[lane*FP32_W+:FP32_W], cr_v[lane*FP32_W+:FP32_W], cr_r[lane*FP32_W+:FP32_W]);
      face_push[lane] = push_data[lane*QC_LANE_W+QC_FACE_LSB+:QC_FACE_W];
    end
  end

  // shadow of the queue contents
  logic [QC_W-1:0] shadow[CPT_CQ_DEPTH];
  logic [PTR_W-1:0] shadow_wr;
  logic [PTR_W-1:0] shadow_rd;
  logic [COUNT_W-1:0] shadow_count;
  wire shadow_pop = cube_pop && cube_valid;

  always_ff @(posedge clk) begin
    if (push) begin
      shadow[shadow_wr] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= '0;
      shadow_rd <= '0;
      shadow_count <= '0;
    end else begin
      if (push) begin
        shadow_wr <= shadow_wr + 1'b1;
      end
      if (shadow_pop) begin
        shadow_rd <= shadow_rd + 1'b1;
      end
      shadow_count <= shadow_count + COUNT_W'(push) - COUNT_W'(shadow_pop);
    end
  end

  // reset clears the queue; checked from the second edge of a reset, because flops come up random
  // in simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_empty :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !cube_valid && !push);

  // one push per accepted quad, four edges after its handshake
  a_push_latency :
  assert property (cr_valid |-> ##3 push);
  a_push_source :
  assert property (push |-> $past(cr_valid, 3));

  // the face is chosen from the request port at the handshake, and the request registers
  // of cpt_req take the same direction at the same edge
  a_request_registered :
  assert property (req_accept |=> cr_valid);
  a_request_source :
  assert property (cr_valid |-> $past(req_accept));
  a_face_of_registers :
  assert property (push |-> face_push == $past(face_cr, 3));

  // queue bounds
  a_no_push_full :
  assert property (push |-> !queue_full);
  a_no_pop_empty :
  assert property (cube_pop |-> cube_valid);
  a_count_bound :
  assert property (queue_count <= DEPTH);
  a_count :
  assert property (queue_count == shadow_count);

  // the head is held until popped and leaves in push order
  a_head_held :
  assert property (cube_valid && !cube_pop |=> cube_valid && $stable(cube_data));
  a_head_order :
  assert property (cube_valid |-> cube_data == shadow[shadow_rd]);
  a_valid_nonempty :
  assert property (cube_valid |-> shadow_count != '0);

  c_full :
  cover property (queue_full);
  c_push_pop :
  cover property (push && shadow_pop);
  c_back_to_back :
  cover property (push [* 4]);

endmodule

bind cpt_cube cpt_cube_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_accept(req_accept),
    .cr_valid(cr_valid),
    .cr_u(cr_u),
    .cr_v(cr_v),
    .cr_r(cr_r),
    .cube_valid(cube_valid),
    .cube_data(cube_data),
    .cube_pop(cube_pop),
    .push(valid_s3_q),
    .push_data(record_s4),
    .queue_full(queue_full),
    .queue_count(queue_count)
);
