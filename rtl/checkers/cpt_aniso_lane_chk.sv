module cpt_aniso_lane_chk (
    clk,
    rst_n,
    stage_load,
    setup_exp,
    setup_wide,
    setup_mant,
    diag_exp,
    diag_mant,
    length_zero,
    major_mant,
    minor_b,
    length,
    radius_exp,
    radius_mant
);

  localparam int PARTS = 4;
  localparam int VECTORS = 4;
  localparam int EXP_W = 8;
  localparam int WIDE_W = 24;
  localparam int MANT_W = 12;
  localparam int LEN_W = 20;
  localparam int RADIUS_W = 9;
  localparam int SUM_W = LEN_W + 2;

  // setup exponents -126 to 63 with the bias of 128
  localparam logic [EXP_W-1:0] EXP_LOW = 8'd2;
  localparam logic [EXP_W-1:0] EXP_HIGH = 8'd191;
  localparam logic [SUM_W-1:0] LENGTH_LOW = 22'd1 << 18;
  localparam logic [SUM_W-1:0] LENGTH_HIGH = 22'd1 << 20;

  input logic clk;
  input logic rst_n;
  input logic [3:2] stage_load;
  input logic [PARTS*EXP_W-1:0] setup_exp;
  input logic [PARTS*WIDE_W-1:0] setup_wide;
  input logic [PARTS*MANT_W-1:0] setup_mant;
  input logic [PARTS*EXP_W-1:0] diag_exp;
  input logic [PARTS*MANT_W-1:0] diag_mant;
  input logic [VECTORS-1:0] length_zero;
  input logic [VECTORS*MANT_W-1:0] major_mant;
  input logic [VECTORS*MANT_W-1:0] minor_b;
  input logic [VECTORS*LEN_W-1:0] length;
  input logic [VECTORS*EXP_W-1:0] radius_exp;
  input logic [VECTORS*RADIUS_W-1:0] radius_mant;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // setup and diagonal parts, both from the stage 2 registers
  wire parts_valid = stage_load[2];

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    wire [ EXP_W-1:0] setup_e = setup_exp[part*EXP_W+:EXP_W];
    wire [WIDE_W-1:0] setup_w = setup_wide[part*WIDE_W+:WIDE_W];
    wire [MANT_W-1:0] setup_m = setup_mant[part*MANT_W+:MANT_W];
    wire [ EXP_W-1:0] diag_e = diag_exp[part*EXP_W+:EXP_W];
    wire [MANT_W-1:0] diag_m = diag_mant[part*MANT_W+:MANT_W];

    a_setup_zero :
    assert property (parts_valid && setup_e == 0 |-> setup_w == 0)
    else $error("cpt_aniso_lane: zero setup part %0d with wide mantissa %h", part, setup_w);

    a_setup_normal :
    assert property (parts_valid && setup_e != 0 |->
        setup_w[WIDE_W-1] && setup_e >= EXP_LOW && setup_e <= EXP_HIGH)
    else $error("cpt_aniso_lane: setup part %0d is (%0d, %h)", part, setup_e, setup_w);

    a_setup_mant :
    assert property (parts_valid |-> setup_m == setup_w[WIDE_W-1-:MANT_W])
    else $error("cpt_aniso_lane: setup part %0d mantissa %h from wide %h", part, setup_m, setup_w);

    a_diag_zero :
    assert property (parts_valid && diag_e == 0 |-> diag_m == 0)
    else $error("cpt_aniso_lane: zero diagonal part %0d with mantissa %h", part, diag_m);

    a_diag_normal :
    assert property (parts_valid && diag_e != 0 |->
        diag_m[MANT_W-1] && diag_e >= EXP_LOW && diag_e <= EXP_HIGH)
    else $error("cpt_aniso_lane: diagonal part %0d is (%0d, %h)", part, diag_e, diag_m);

    cover property (parts_valid && setup_e == EXP_HIGH);
    cover property (parts_valid && diag_e == EXP_HIGH);
  end

  // lengths of x and y from the setup parts, of the diagonals a stage later
  for (genvar vector = 0; vector < VECTORS; vector++) begin : g_vector
    wire valid = (vector < 2) ? stage_load[2] : stage_load[3];
    wire [MANT_W-1:0] major = major_mant[vector*MANT_W+:MANT_W];
    wire [MANT_W-1:0] minor = minor_b[vector*MANT_W+:MANT_W];
    wire [LEN_W-1:0] value = length[vector*LEN_W+:LEN_W];
    wire [EXP_W-1:0] radius_e = radius_exp[vector*EXP_W+:EXP_W];
    wire [RADIUS_W-1:0] radius_m = radius_mant[vector*RADIUS_W+:RADIUS_W];

    // the sum is formed again without truncation, so a carry out of the length fails the bound
    wire short_branch = (SUM_W'(minor) * 8) < (SUM_W'(major) * 3);
    wire [SUM_W-1:0] exact = short_branch ? SUM_W'(major) * 128 + SUM_W'(minor) * 20 :
        SUM_W'(major) * 109 + SUM_W'(minor) * 70;

    a_length_range :
    assert property (valid && !length_zero[vector] |->
        exact >= LENGTH_LOW && exact < LENGTH_HIGH && exact[LEN_W-1:0] == value)
    else $error("cpt_aniso_lane: length %0d is %h, %h untruncated", vector, value, exact);

    a_radius_zero :
    assert property (valid && radius_e == 0 |-> radius_m == 0)
    else $error("cpt_aniso_lane: zero radius %0d with mantissa %0d", vector, radius_m);

    // a 9-bit mantissa with its top bit set is 256 to 511
    a_radius_normal :
    assert property (valid && radius_e != 0 |-> radius_m[RADIUS_W-1])
    else $error("cpt_aniso_lane: radius %0d mantissa %0d", vector, radius_m);

    cover property (valid && !length_zero[vector] && value[LEN_W-1]);
    cover property (valid && !length_zero[vector] && !value[LEN_W-1]);
  end

endmodule

// the lane has no reset port, so the checker takes the reset of cpt_aniso by its upward name
bind cpt_aniso_lane cpt_aniso_lane_chk u_chk (
    .clk(clk),
    .rst_n(cpt_aniso.rst_n),
    .stage_load(stage_load[3:2]),
    .setup_exp({setup_e_s2_q[3], setup_e_s2_q[2], setup_e_s2_q[1], setup_e_s2_q[0]}),
    .setup_wide({setup_w_s2_q[3], setup_w_s2_q[2], setup_w_s2_q[1], setup_w_s2_q[0]}),
    .setup_mant({setup_m_s3[3], setup_m_s3[2], setup_m_s3[1], setup_m_s3[0]}),
    .diag_exp({diag_e_s3[3], diag_e_s3[2], diag_e_s3[1], diag_e_s3[0]}),
    .diag_mant({diag_m_s3[3], diag_m_s3[2], diag_m_s3[1], diag_m_s3[0]}),
    .length_zero({
      g_sd[1].u_length.is_zero,
      g_sd[0].u_length.is_zero,
      g_xy[1].u_length.is_zero,
      g_xy[0].u_length.is_zero
    }),
    .major_mant({
      g_sd[1].u_length.major_mant,
      g_sd[0].u_length.major_mant,
      g_xy[1].u_length.major_mant,
      g_xy[0].u_length.major_mant
    }),
    .minor_b({
      g_sd[1].u_length.minor_b,
      g_sd[0].u_length.minor_b,
      g_xy[1].u_length.minor_b,
      g_xy[0].u_length.minor_b
    }),
    .length({
      g_sd[1].u_length.length,
      g_sd[0].u_length.length,
      g_xy[1].u_length.length,
      g_xy[0].u_length.length
    }),
    .radius_exp({radius_exp_s4[1], radius_exp_s4[0], radius_exp_s3[1], radius_exp_s3[0]}),
    .radius_mant({radius_mant_s4[1], radius_mant_s4[0], radius_mant_s3[1], radius_mant_s3[0]})
);
