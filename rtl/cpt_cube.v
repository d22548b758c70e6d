module cpt_cube (
    clk,
    rst_n,
    // request port, for the face
    req_accept,
    req_u,
    req_v,
    req_r,
    // request registers of cpt_req
    cr_valid,
    cr_slot,
    cr_deriv_explicit,
    cr_u,
    cr_v,
    cr_r,
    cr_dudx,
    cr_dvdx,
    cr_drdx,
    cr_dudy,
    cr_dvdy,
    cr_drdy,
    // cube queue
    cube_valid,
    cube_data,
    cube_pop
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam FP32_W = CPT_FP32_W;
  localparam QUAD_W = CPT_QUAD_FP32_W;
  localparam VEC_W = 3 * FP32_W;
  localparam COUNT_W = $clog2(CPT_CQ_DEPTH + 3);

  input clk;
  input rst_n;
  input req_accept;
  input [QUAD_W-1:0] req_u;
  input [QUAD_W-1:0] req_v;
  input [QUAD_W-1:0] req_r;
  input cr_valid;
  input [CPT_SLOT_W-1:0] cr_slot;
  input cr_deriv_explicit;
  input [QUAD_W-1:0] cr_u;
  input [QUAD_W-1:0] cr_v;
  input [QUAD_W-1:0] cr_r;
  input [QUAD_W-1:0] cr_dudx;
  input [QUAD_W-1:0] cr_dvdx;
  input [QUAD_W-1:0] cr_drdx;
  input [QUAD_W-1:0] cr_dudy;
  input [QUAD_W-1:0] cr_dvdy;
  input [QUAD_W-1:0] cr_drdy;
  output cube_valid;
  output [QC_W-1:0] cube_data;
  input cube_pop;

  // stage valids, the quad in s4 is pushed at the end of its cycle
  reg valid_s1_q;
  reg valid_s2_q;
  reg valid_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= cr_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  // slot of the quad, carried to the record
  reg [CPT_SLOT_W-1:0] slot_s1_q;
  reg [CPT_SLOT_W-1:0] slot_s2_q;
  reg [CPT_SLOT_W-1:0] slot_s3_q;

  always @(posedge clk) begin
    if (cr_valid) begin
      slot_s1_q <= cr_slot;
    end
    if (valid_s1_q) begin
      slot_s2_q <= slot_s1_q;
    end
    if (valid_s2_q) begin
      slot_s3_q <= slot_s2_q;
    end
  end

  // directions as {z, y, x}
  wire [VEC_W-1:0] dir_s0[0:CPT_LANES-1];
  wire [VEC_W-1:0] dir_s1[0:CPT_LANES-1];
  wire [QC_W-1:0] record_s4;
  wire implicit_s1 = !cr_deriv_explicit;

  assign record_s4[QC_SLOT_LSB+:CPT_SLOT_W] = slot_s3_q;

  genvar lane;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_dir
      assign dir_s0[lane] = {
        req_r[lane*FP32_W+:FP32_W], req_v[lane*FP32_W+:FP32_W], req_u[lane*FP32_W+:FP32_W]
      };
      assign dir_s1[lane] = {
        cr_r[lane*FP32_W+:FP32_W], cr_v[lane*FP32_W+:FP32_W], cr_u[lane*FP32_W+:FP32_W]
      };
    end

    // implicit pairs: x from lanes (1, 0) and (3, 2), y from lanes (2, 0) and (3, 1)
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      wire [VEC_W-1:0] dx_s1 = {
        cr_drdx[lane*FP32_W+:FP32_W], cr_dvdx[lane*FP32_W+:FP32_W], cr_dudx[lane*FP32_W+:FP32_W]
      };
      wire [VEC_W-1:0] dy_s1 = {
        cr_drdy[lane*FP32_W+:FP32_W], cr_dvdy[lane*FP32_W+:FP32_W], cr_dudy[lane*FP32_W+:FP32_W]
      };
      wire [VEC_W-1:0] x_first_s1 = cr_deriv_explicit ? dx_s1 : dir_s1[lane|1];
      wire [VEC_W-1:0] x_second_s1 = cr_deriv_explicit ? dir_s1[lane] : dir_s1[lane&2];
      wire [VEC_W-1:0] y_first_s1 = cr_deriv_explicit ? dy_s1 : dir_s1[lane|2];
      wire [VEC_W-1:0] y_second_s1 = cr_deriv_explicit ? dir_s1[lane] : dir_s1[lane&1];

      cpt_cube_lane u_lane (
          .clk(clk),
          .load_s0(req_accept),
          .load_s1(cr_valid),
          .load_s2(valid_s1_q),
          .load_s3(valid_s2_q),
          .direction_s0(dir_s0[lane]),
          .direction(dir_s1[lane]),
          .x_first(x_first_s1),
          .x_second(x_second_s1),
          .y_first(y_first_s1),
          .y_second(y_second_s1),
          .alias_check(implicit_s1),
          .record(record_s4[lane*QC_LANE_W+:QC_LANE_W])
      );
    end
  endgenerate

  // cube queue, popped by cpt_aniso as the quad leaves its stage 1
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  wire [COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cpt_fifo_ram #(
      .DEPTH(CPT_CQ_DEPTH),
      .WIDTH(QC_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(valid_s3_q),
      .push_data(record_s4),
      .pop(cube_pop),
      .out_valid(cube_valid),
      .out_data(cube_data),
      .full(queue_full),
      .count(queue_count)
  );

endmodule
