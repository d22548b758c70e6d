module cpt_req (
    clk,
    rst_n,
    // request port
    req_valid,
    req_ready,
    req_u,
    req_v,
    req_r,
    req_deriv_explicit,
    req_dudx,
    req_dvdx,
    req_drdx,
    req_dudy,
    req_dvdy,
    req_drdy,
    req_lod_explicit,
    req_lod,
    req_tex,
    req_smp,
    req_ref,
    req_tag,
    // request queue in cpt_desc
    rq_valid,
    rq_data,
    rq_credit,
    // request registers for cpt_cube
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
    // slot table
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head,
    slots_used
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  // request port
  input req_valid;
  output req_ready;
  input [CPT_QUAD_FP32_W-1:0] req_u;
  input [CPT_QUAD_FP32_W-1:0] req_v;
  input [CPT_QUAD_FP32_W-1:0] req_r;
  input req_deriv_explicit;
  input [CPT_QUAD_FP32_W-1:0] req_dudx;
  input [CPT_QUAD_FP32_W-1:0] req_dvdx;
  input [CPT_QUAD_FP32_W-1:0] req_drdx;
  input [CPT_QUAD_FP32_W-1:0] req_dudy;
  input [CPT_QUAD_FP32_W-1:0] req_dvdy;
  input [CPT_QUAD_FP32_W-1:0] req_drdy;
  input req_lod_explicit;
  input [CPT_FP16_W-1:0] req_lod;
  input [CPT_TEXIDX_W-1:0] req_tex;
  input [CPT_SMPIDX_W-1:0] req_smp;
  input [CPT_QUAD_FP32_W-1:0] req_ref;
  input [CPT_TAG_W-1:0] req_tag;
  // request queue in cpt_desc
  output rq_valid;
  output [QR_W-1:0] rq_data;
  input rq_credit;
  // request registers for cpt_cube
  output cr_valid;
  output [CPT_SLOT_W-1:0] cr_slot;
  output cr_deriv_explicit;
  output [CPT_QUAD_FP32_W-1:0] cr_u;
  output [CPT_QUAD_FP32_W-1:0] cr_v;
  output [CPT_QUAD_FP32_W-1:0] cr_r;
  output [CPT_QUAD_FP32_W-1:0] cr_dudx;
  output [CPT_QUAD_FP32_W-1:0] cr_dvdx;
  output [CPT_QUAD_FP32_W-1:0] cr_drdx;
  output [CPT_QUAD_FP32_W-1:0] cr_dudy;
  output [CPT_QUAD_FP32_W-1:0] cr_dvdy;
  output [CPT_QUAD_FP32_W-1:0] cr_drdy;
  // slot table
  input [CPT_SLOT_W-1:0] tag_rd_slot;
  output [CPT_TAG_W-1:0] tag_rd_data;
  input slot_free;
  output [CPT_SLOT_W-1:0] slot_head;
  output [CPT_SLOT_COUNT_W-1:0] slots_used;

  localparam QUAD_W = CPT_QUAD_FP32_W;
  localparam CREDIT_W = 5;
  localparam [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOTS - 1;
  localparam [CPT_SLOT_W-1:0] SLOT_COUNT = CPT_SLOTS;
  localparam [CREDIT_W-1:0] RQ_CREDITS = CPT_RQ_DEPTH;

  // component index of the derivative subtractors
  localparam COMP_U = 0;
  localparam COMP_V = 1;
  localparam COMP_R = 2;
  localparam COMPS = 3;

  reg req_ready_q;
  wire accept = req_valid && req_ready_q;

  // slot ring
  reg [CPT_SLOT_W-1:0] slot_head_q;
  reg [CPT_SLOT_W-1:0] slot_tail_q;
  reg [CPT_SLOT_W-1:0] slot_count_q;
  reg [CPT_TAG_W-1:0] slot_tag_q[0:CPT_SLOTS-1];
  reg [CREDIT_W-1:0] rq_credits_q;

  wire [CPT_SLOT_W-1:0] slot_count_next = slot_count_q + {{(CPT_SLOT_W - 1) {1'b0}}, accept} -
      {{(CPT_SLOT_W - 1) {1'b0}}, slot_free};
  wire [CREDIT_W-1:0] rq_credits_next = rq_credits_q - {{(CREDIT_W - 1) {1'b0}}, accept} +
      {{(CREDIT_W - 1) {1'b0}}, rq_credit};
  wire req_ready_next = (slot_count_next != SLOT_COUNT) && (rq_credits_next != {CREDIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q  <= 1'b0;
      slot_head_q  <= {CPT_SLOT_W{1'b0}};
      slot_tail_q  <= {CPT_SLOT_W{1'b0}};
      slot_count_q <= {CPT_SLOT_W{1'b0}};
      rq_credits_q <= RQ_CREDITS;
    end else begin
      req_ready_q  <= req_ready_next;
      slot_count_q <= slot_count_next;
      rq_credits_q <= rq_credits_next;
      if (accept) begin
        slot_tail_q <= (slot_tail_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : slot_tail_q + 1'b1;
      end
      if (slot_free) begin
        slot_head_q <= (slot_head_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : slot_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_tag_q[slot_tail_q] <= req_tag;
    end
  end

  assign req_ready   = req_ready_q;
  assign tag_rd_data = slot_tag_q[tag_rd_slot];
  assign slot_head   = slot_head_q;
  assign slots_used  = slot_count_q;

  // stage 1, request registers
  reg valid_s1_q;
  reg [CPT_SLOT_W-1:0] slot_s1_q;
  reg [CPT_TEXIDX_W-1:0] tex_s1_q;
  reg [CPT_SMPIDX_W-1:0] smp_s1_q;
  reg lod_explicit_s1_q;
  reg [QR_LOD_W-1:0] lod_s1_q;
  reg [QUAD_W-1:0] u_s1_q;
  reg [QUAD_W-1:0] v_s1_q;
  reg [QUAD_W-1:0] r_s1_q;
  reg [QUAD_W-1:0] ref_s1_q;
  reg deriv_explicit_s1_q;
  reg [QUAD_W-1:0] dudx_s1_q;
  reg [QUAD_W-1:0] dvdx_s1_q;
  reg [QUAD_W-1:0] drdx_s1_q;
  reg [QUAD_W-1:0] dudy_s1_q;
  reg [QUAD_W-1:0] dvdy_s1_q;
  reg [QUAD_W-1:0] drdy_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_s1_q <= slot_tail_q;
      tex_s1_q <= req_tex;
      smp_s1_q <= req_smp;
      lod_explicit_s1_q <= req_lod_explicit;
      lod_s1_q <= req_lod;
      u_s1_q <= req_u;
      v_s1_q <= req_v;
      r_s1_q <= req_r;
      ref_s1_q <= req_ref;
      deriv_explicit_s1_q <= req_deriv_explicit;
      dudx_s1_q <= req_dudx;
      dvdx_s1_q <= req_dvdx;
      drdx_s1_q <= req_drdx;
      dudy_s1_q <= req_dudy;
      dvdy_s1_q <= req_dvdy;
      drdy_s1_q <= req_drdy;
    end
  end

  assign cr_valid = valid_s1_q;
  assign cr_slot = slot_s1_q;
  assign cr_deriv_explicit = deriv_explicit_s1_q;
  assign cr_u = u_s1_q;
  assign cr_v = v_s1_q;
  assign cr_r = r_s1_q;
  assign cr_dudx = dudx_s1_q;
  assign cr_dvdx = dvdx_s1_q;
  assign cr_drdx = drdx_s1_q;
  assign cr_dudy = dudy_s1_q;
  assign cr_dvdy = dvdy_s1_q;
  assign cr_drdy = drdy_s1_q;

  // fine differences, four per component
  wire [QUAD_W-1:0] coord_s1[0:COMPS-1];
  wire [CPT_FP32_W-1:0] dx_top_s2[0:COMPS-1];
  wire [CPT_FP32_W-1:0] dx_bottom_s2[0:COMPS-1];
  wire [CPT_FP32_W-1:0] dy_left_s2[0:COMPS-1];
  wire [CPT_FP32_W-1:0] dy_right_s2[0:COMPS-1];

  assign coord_s1[COMP_U] = u_s1_q;
  assign coord_s1[COMP_V] = v_s1_q;
  assign coord_s1[COMP_R] = r_s1_q;

  genvar c;
  generate
    for (c = 0; c < COMPS; c = c + 1) begin : g_comp
      wire [CPT_FP32_W-1:0] lane0 = coord_s1[c][0*CPT_FP32_W+:CPT_FP32_W];
      wire [CPT_FP32_W-1:0] lane1 = coord_s1[c][1*CPT_FP32_W+:CPT_FP32_W];
      wire [CPT_FP32_W-1:0] lane2 = coord_s1[c][2*CPT_FP32_W+:CPT_FP32_W];
      wire [CPT_FP32_W-1:0] lane3 = coord_s1[c][3*CPT_FP32_W+:CPT_FP32_W];

      cpt_fp32_sub u_dx_top (
          .clk(clk),
          .en(valid_s1_q),
          .a(lane1),
          .b(lane0),
          .diff(dx_top_s2[c])
      );

      cpt_fp32_sub u_dx_bottom (
          .clk(clk),
          .en(valid_s1_q),
          .a(lane3),
          .b(lane2),
          .diff(dx_bottom_s2[c])
      );

      cpt_fp32_sub u_dy_left (
          .clk(clk),
          .en(valid_s1_q),
          .a(lane2),
          .b(lane0),
          .diff(dy_left_s2[c])
      );

      cpt_fp32_sub u_dy_right (
          .clk(clk),
          .en(valid_s1_q),
          .a(lane3),
          .b(lane1),
          .diff(dy_right_s2[c])
      );
    end
  endgenerate

  // stage 2, pass-through fields
  reg valid_s2_q;
  reg [CPT_SLOT_W-1:0] slot_s2_q;
  reg [CPT_TEXIDX_W-1:0] tex_s2_q;
  reg [CPT_SMPIDX_W-1:0] smp_s2_q;
  reg lod_explicit_s2_q;
  reg [QR_LOD_W-1:0] lod_s2_q;
  reg [QUAD_W-1:0] u_s2_q;
  reg [QUAD_W-1:0] v_s2_q;
  reg [QUAD_W-1:0] r_s2_q;
  reg [QUAD_W-1:0] ref_s2_q;
  reg deriv_explicit_s2_q;
  reg [QUAD_W-1:0] dudx_s2_q;
  reg [QUAD_W-1:0] dvdx_s2_q;
  reg [QUAD_W-1:0] drdx_s2_q;
  reg [QUAD_W-1:0] dudy_s2_q;
  reg [QUAD_W-1:0] dvdy_s2_q;
  reg [QUAD_W-1:0] drdy_s2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always @(posedge clk) begin
    if (valid_s1_q) begin
      slot_s2_q <= slot_s1_q;
      tex_s2_q <= tex_s1_q;
      smp_s2_q <= smp_s1_q;
      lod_explicit_s2_q <= lod_explicit_s1_q;
      lod_s2_q <= lod_s1_q;
      u_s2_q <= u_s1_q;
      v_s2_q <= v_s1_q;
      r_s2_q <= r_s1_q;
      ref_s2_q <= ref_s1_q;
      deriv_explicit_s2_q <= deriv_explicit_s1_q;
      dudx_s2_q <= dudx_s1_q;
      dvdx_s2_q <= dvdx_s1_q;
      drdx_s2_q <= drdx_s1_q;
      dudy_s2_q <= dudy_s1_q;
      dvdy_s2_q <= dvdy_s1_q;
      drdy_s2_q <= drdy_s1_q;
    end
  end

  // implicit derivatives per lane, lanes 0 1 on top and 0 2 on the left
  wire [QUAD_W-1:0] implicit_dx_s2[0:COMPS-1];
  wire [QUAD_W-1:0] implicit_dy_s2[0:COMPS-1];

  generate
    for (c = 0; c < COMPS; c = c + 1) begin : g_implicit
      assign implicit_dx_s2[c] = {dx_bottom_s2[c], dx_bottom_s2[c], dx_top_s2[c], dx_top_s2[c]};
      assign implicit_dy_s2[c] = {dy_right_s2[c], dy_left_s2[c], dy_right_s2[c], dy_left_s2[c]};
    end
  endgenerate

  // request record
  reg [QR_W-1:0] record_s2;

  always @(*) begin
    record_s2 = {QR_W{1'b0}};
    record_s2[QR_SLOT_LSB+:CPT_SLOT_W] = slot_s2_q;
    record_s2[QR_TEXIDX_LSB+:CPT_TEXIDX_W] = tex_s2_q;
    record_s2[QR_SMPIDX_LSB+:CPT_SMPIDX_W] = smp_s2_q;
    record_s2[QR_LODEXP_BIT] = lod_explicit_s2_q;
    record_s2[QR_LOD_LSB+:QR_LOD_W] = lod_s2_q;
    record_s2[QR_U_LSB+:QUAD_W] = u_s2_q;
    record_s2[QR_V_LSB+:QUAD_W] = v_s2_q;
    record_s2[QR_R_LSB+:QUAD_W] = r_s2_q;
    record_s2[QR_REF_LSB+:QUAD_W] = ref_s2_q;
    if (deriv_explicit_s2_q) begin
      record_s2[QR_DUDX_LSB+:QUAD_W] = dudx_s2_q;
      record_s2[QR_DVDX_LSB+:QUAD_W] = dvdx_s2_q;
      record_s2[QR_DRDX_LSB+:QUAD_W] = drdx_s2_q;
      record_s2[QR_DUDY_LSB+:QUAD_W] = dudy_s2_q;
      record_s2[QR_DVDY_LSB+:QUAD_W] = dvdy_s2_q;
      record_s2[QR_DRDY_LSB+:QUAD_W] = drdy_s2_q;
    end else begin
      record_s2[QR_DUDX_LSB+:QUAD_W] = implicit_dx_s2[COMP_U];
      record_s2[QR_DVDX_LSB+:QUAD_W] = implicit_dx_s2[COMP_V];
      record_s2[QR_DRDX_LSB+:QUAD_W] = implicit_dx_s2[COMP_R];
      record_s2[QR_DUDY_LSB+:QUAD_W] = implicit_dy_s2[COMP_U];
      record_s2[QR_DVDY_LSB+:QUAD_W] = implicit_dy_s2[COMP_V];
      record_s2[QR_DRDY_LSB+:QUAD_W] = implicit_dy_s2[COMP_R];
    end
  end

  assign rq_valid = valid_s2_q;
  assign rq_data  = record_s2;

endmodule
