module cpt_fmt (
    clk,
    rst_n,
    tx_valid,
    tx_data,
    fi_valid,
    fi_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam LANE_TEXELS = CPT_LANES * CPT_TEXELS;
  localparam LEVELS = 2;
  localparam CORNERS = 4;
  localparam CHANNELS = 4;
  localparam PART_W = 17;
  localparam FMT_W = 5;
  localparam CMPF_W = 3;
  localparam FP32_W = 32;
  localparam KEY32_W = 31;
  localparam KEY16_W = 15;
  localparam [CPT_WT_W-1:0] WEIGHT_ONE = 9'd256;
  localparam [CPT_FP16_W-1:0] HALF_ONE = 16'h3c00;
  localparam [FP32_W-1:0] SINGLE_ONE = 32'h3f800000;

  input clk;
  input rst_n;
  input tx_valid;
  input [TX_W-1:0] tx_data;
  output fi_valid;
  output [FI_W-1:0] fi_data;

  wire [SB_W-1:0] sideband = tx_data[TX_SB_LSB+:SB_W];
  wire [CPT_LANES-1:0] lane_mask = sideband[SB_LMASK_LSB+:CPT_LANES];
  wire [FMT_W-1:0] format = sideband[SB_FMT_LSB+:FMT_W];
  wire [LANE_TEXELS-1:0] texel_valid = tx_data[TX_TVALID_LSB+:LANE_TEXELS];
  wire [LANE_TEXELS-1:0] border_flag = sideband[SB_BFLAG_LSB+:LANE_TEXELS];
  wire gaussian = sideband[SB_PFILT_BIT];

  // the format reaches each decoder as a one-hot through gates of its own, qualified by
  // the texel's read bit, because synthesis maps every decoder as a module of its own and
  // does not buffer one net shared by all 32. the decode of an unread texel is never used.
  localparam FORMATS = CPT_FMT_LAST + 1;
  wire [FORMATS-1:0] format_onehot;

  genvar index;

  generate
    for (index = 0; index < FORMATS; index = index + 1) begin : g_format
      assign format_onehot[index] = format == index;
    end
  endgenerate

  // decode, one two-stage decoder per texel
  wire [LANE_TEXELS*CPT_TEXEL_W-1:0] decoded_s1;
  wire [LANE_TEXELS-1:0] used_s0;

  genvar lane;
  genvar texel;
  genvar level;

  generate
    for (texel = 0; texel < LANE_TEXELS; texel = texel + 1) begin : g_texel
      wire read = texel_valid[texel] & lane_mask[texel/CPT_TEXELS];

      cpt_fmt_texel u_texel (
          .clk(clk),
          .format_select(format_onehot & {FORMATS{read}}),
          .element(tx_data[TX_DATA_LSB+texel*CPT_ELEM_W+:CPT_ELEM_W]),
          .subtexel(sideband[SB_SUB_LSB+texel*SB_SUB_W+:SB_SUB_W]),
          .texel(decoded_s1[texel*CPT_TEXEL_W+:CPT_TEXEL_W])
      );

      assign used_s0[texel] = (texel_valid[texel] | border_flag[texel]) &
          lane_mask[texel/CPT_TEXELS];
    end
  endgenerate

  // border colour, once per probe cycle
  wire [CPT_TEXEL_W-1:0] border_s0;

  cpt_fmt_border u_border (
      .format(format),
      .color (sideband[SB_BCOL_LSB+:CHANNELS*FP32_W]),
      .texel (border_s0)
  );

  // shadow reference keys, once per lane
  wire [CPT_LANES-1:0] ref_negative_s0;
  wire [CPT_LANES-1:0] ref_nan_s0;
  wire [CPT_LANES*KEY32_W-1:0] ref_single_s0;
  wire [CPT_LANES*KEY16_W-1:0] ref_half_s0;
  wire [CPT_LANES-1:0] ref_inexact_s0;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_ref
      cpt_fmt_ref u_ref (
          .ref_value(sideband[SB_REF_LSB+lane*FP32_W+:FP32_W]),
          .ref_negative(ref_negative_s0[lane]),
          .ref_nan(ref_nan_s0[lane]),
          .ref_single(ref_single_s0[lane*KEY32_W+:KEY32_W]),
          .ref_half(ref_half_s0[lane*KEY16_W+:KEY16_W]),
          .ref_inexact(ref_inexact_s0[lane])
      );
    end
  endgenerate

  // partial weights: axis weights per level, blend times probe weight per level
  wire [LANE_TEXELS*PART_W-1:0] bilinear_s0;
  wire [CPT_LANES*LEVELS*PART_W-1:0] blend_s0;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      wire [CPT_FRAC_W-1:0] lfrac = sideband[SB_LFRAC_LSB+lane*CPT_FRAC_W+:CPT_FRAC_W];
      wire [CPT_WT_W-1:0] probe_weight = sideband[SB_PW_LSB+lane*CPT_WT_W+:CPT_WT_W];
      wire [CPT_WT_W-1:0] blend_weight[0:LEVELS-1];

      assign blend_weight[0] = WEIGHT_ONE - {1'b0, lfrac};
      assign blend_weight[1] = {1'b0, lfrac};

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire [CPT_FRAC_W-1:0] fx = sideband[SB_FX_LSB+(lane*LEVELS+level)*CPT_FRAC_W+:CPT_FRAC_W];
        wire [CPT_FRAC_W-1:0] fy = sideband[SB_FY_LSB+(lane*LEVELS+level)*CPT_FRAC_W+:CPT_FRAC_W];
        wire [CPT_FRAC_W-1:0] gauss_x;
        wire [CPT_FRAC_W-1:0] gauss_y;

        cpt_fmt_gauss_table u_gauss_x (
            .fraction(fx),
            .weight  (gauss_x)
        );

        cpt_fmt_gauss_table u_gauss_y (
            .fraction(fy),
            .weight  (gauss_y)
        );

        // column 0 takes the table entry or 256 - f, column 1 the rest of 256
        wire [CPT_WT_W-1:0] near_x = gaussian ? {1'b0, gauss_x} : WEIGHT_ONE - {1'b0, fx};
        wire [CPT_WT_W-1:0] near_y = gaussian ? {1'b0, gauss_y} : WEIGHT_ONE - {1'b0, fy};
        wire [CPT_WT_W-1:0] weight_x[0:1];
        wire [CPT_WT_W-1:0] weight_y[0:1];

        assign weight_x[0] = near_x;
        assign weight_x[1] = WEIGHT_ONE - near_x;
        assign weight_y[0] = near_y;
        assign weight_y[1] = WEIGHT_ONE - near_y;

        assign blend_s0[(lane*LEVELS+level)*PART_W+:PART_W] =
            {8'd0, blend_weight[level]} * {8'd0, probe_weight};

        for (texel = 0; texel < CORNERS; texel = texel + 1) begin : g_corner
          assign bilinear_s0[(lane*CPT_TEXELS+level*CORNERS+texel)*PART_W+:PART_W] =
              {8'd0, weight_x[texel%2]} * {8'd0, weight_y[texel/2]};
        end
      end
    end
  endgenerate

  // stage 1
  reg s1_valid_q;
  reg [CPT_SLOT_W-1:0] s1_slot_q;
  reg s1_err_q;
  reg s1_qlast_q;
  reg [CPT_LANES-1:0] s1_lmask_q;
  reg [FMT_W-1:0] s1_fmt_q;
  reg s1_single_q;
  reg s1_cmpen_q;
  reg [CMPF_W-1:0] s1_cmpf_q;
  reg [CPT_LANES-1:0] s1_ref_negative_q;
  reg [CPT_LANES-1:0] s1_ref_nan_q;
  reg [CPT_LANES*KEY32_W-1:0] s1_ref_single_q;
  reg [CPT_LANES*KEY16_W-1:0] s1_ref_half_q;
  reg [CPT_LANES-1:0] s1_ref_inexact_q;
  reg [CPT_TEXEL_W-1:0] s1_border_q;
  reg [LANE_TEXELS-1:0] s1_bflag_q;
  reg [LANE_TEXELS-1:0] s1_used_q;
  reg [LANE_TEXELS*PART_W-1:0] s1_bilinear_q;
  reg [CPT_LANES*LEVELS*PART_W-1:0] s1_blend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else s1_valid_q <= tx_valid;
  end

  always @(posedge clk) begin
    s1_slot_q <= tx_data[TX_SLOT_LSB+:CPT_SLOT_W];
    s1_err_q <= tx_data[TX_ERR_BIT];
    s1_qlast_q <= tx_data[TX_QLAST_BIT];
    s1_lmask_q <= lane_mask;
    s1_fmt_q <= format;
    s1_single_q <= format == CPT_FMT_R32F;
    s1_cmpen_q <= sideband[SB_CMPEN_BIT];
    s1_cmpf_q <= sideband[SB_CMPF_LSB+:CMPF_W];
    s1_ref_negative_q <= ref_negative_s0;
    s1_ref_nan_q <= ref_nan_s0;
    s1_ref_single_q <= ref_single_s0;
    s1_ref_half_q <= ref_half_s0;
    s1_ref_inexact_q <= ref_inexact_s0;
    s1_border_q <= border_s0;
    s1_bflag_q <= border_flag;
    s1_used_q <= used_s0;
    s1_bilinear_q <= bilinear_s0;
    s1_blend_q <= blend_s0;
  end

  // border injection, depth compare and combined weights
  wire [LANE_TEXELS*CPT_TEXEL_W-1:0] texel_s1;
  wire [LANE_TEXELS*CPT_CWT_W-1:0] weight_s1;
  wire [LANE_TEXELS-1:0] pass_s1;

  generate
    for (texel = 0; texel < LANE_TEXELS; texel = texel + 1) begin : g_weight
      localparam LANE = texel / CPT_TEXELS;
      localparam BLEND = LANE * LEVELS + (texel / CORNERS) % LEVELS;
      wire [PART_W-1:0] bilinear = s1_bilinear_q[texel*PART_W+:PART_W];
      wire [PART_W-1:0] blend = s1_blend_q[BLEND*PART_W+:PART_W];
      wire [CPT_CWT_W-1:0] product = {16'd0, bilinear} * {16'd0, blend};
      wire [CPT_TEXEL_W-1:0] decoded = decoded_s1[texel*CPT_TEXEL_W+:CPT_TEXEL_W];
      wire [CPT_TEXEL_W-1:0] source = s1_bflag_q[texel] ? s1_border_q : decoded;

      cpt_fmt_compare u_compare (
          .single(s1_single_q),
          .func(s1_cmpf_q),
          .value(source[FP32_W-1:0]),
          .ref_negative(s1_ref_negative_q[LANE]),
          .ref_nan(s1_ref_nan_q[LANE]),
          .ref_single(s1_ref_single_q[LANE*KEY32_W+:KEY32_W]),
          .ref_half(s1_ref_half_q[LANE*KEY16_W+:KEY16_W]),
          .ref_inexact(s1_ref_inexact_q[LANE]),
          .pass(pass_s1[texel])
      );

      wire [CPT_FP16_W-1:0] visible_half = pass_s1[texel] ? HALF_ONE : {CPT_FP16_W{1'b0}};
      wire [FP32_W-1:0] visible_single = pass_s1[texel] ? SINGLE_ONE : {FP32_W{1'b0}};
      wire [CPT_TEXEL_W-1:0] compared = s1_single_q ? {{FP32_W{1'b0}}, visible_single} :
          {HALF_ONE, visible_half, visible_half, visible_half};

      assign weight_s1[texel*CPT_CWT_W+:CPT_CWT_W] = s1_used_q[texel] ? product : {CPT_CWT_W{1'b0}};
      assign texel_s1[texel*CPT_TEXEL_W+:CPT_TEXEL_W] = !s1_used_q[texel] ? {CPT_TEXEL_W{1'b0}} :
          s1_cmpen_q ? compared : source;
    end
  endgenerate

  // stage 2, the output record
  reg s2_valid_q;
  reg [FI_W-1:0] s2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q;
  end

  always @(posedge clk) begin
    s2_data_q[FI_SLOT_LSB+:CPT_SLOT_W] <= s1_slot_q;
    s2_data_q[FI_ERR_BIT] <= s1_err_q;
    s2_data_q[FI_QLAST_BIT] <= s1_qlast_q;
    s2_data_q[FI_LMASK_LSB+:CPT_LANES] <= s1_lmask_q;
    s2_data_q[FI_FMT_LSB+:FMT_W] <= s1_fmt_q;
    s2_data_q[FI_TEXEL_LSB+:LANE_TEXELS*CPT_TEXEL_W] <= texel_s1;
    s2_data_q[FI_WEIGHT_LSB+:LANE_TEXELS*CPT_CWT_W] <= weight_s1;
  end

  assign fi_valid = s2_valid_q;
  assign fi_data  = s2_data_q;

endmodule
