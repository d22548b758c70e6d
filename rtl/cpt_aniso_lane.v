module cpt_aniso_lane (
    clk,
    stage_load,
    dudx,
    dvdx,
    dudy,
    dvdy,
    coord_r,
    width_s1,
    width_log_s1,
    height_s1,
    height_log_s1,
    is_array_s1,
    layer_max_s1,
    lod_offset_s6,
    lod_explicit_s6,
    lod_min_s7,
    lod_max_s7,
    nearest_s8,
    error_s8,
    level_s9,
    lfrac_s9,
    layer_s9
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam STAGES = 9;
  localparam FP32_W = 32;
  localparam MANT_W = 24;
  localparam SIZE_W = 15;
  localparam SIZE_LOG_W = 4;
  localparam PROD_W = MANT_W + SIZE_W;
  localparam SETUP_W = 8;
  localparam LEN_W = 16;
  localparam LOG2_W = 17;
  localparam OFFSET_W = 15;
  localparam LOD_SUM_W = 16;
  localparam CLAMP_W = SC_CLAMP_W;
  localparam LAYER_W = QA_LAYER_W;
  localparam LEVEL_W = QA_LEVEL_W;
  localparam LFRAC_W = QA_LFRAC_W;
  localparam PARTS = 4;

  // setup exponents are held with a bias of 128, and 0 marks a zero magnitude
  localparam [SETUP_W-1:0] SETUP_EXP_BIAS = 8'd128;
  localparam [SETUP_W-1:0] SETUP_EXP_SAT = 8'd191;
  localparam [SETUP_W-1:0] SETUP_MANT_SAT = 8'd255;
  localparam [LOD_SUM_W-1:0] LOD_LOW = -16'sd8192;
  localparam [LOD_SUM_W-1:0] LOD_HIGH = 16'sd8191;

  input clk;
  input [STAGES-1:0] stage_load;
  input [FP32_W-1:0] dudx;
  input [FP32_W-1:0] dvdx;
  input [FP32_W-1:0] dudy;
  input [FP32_W-1:0] dvdy;
  input [FP32_W-1:0] coord_r;
  input [SIZE_W-1:0] width_s1;
  input [SIZE_LOG_W-1:0] width_log_s1;
  input [SIZE_W-1:0] height_s1;
  input [SIZE_LOG_W-1:0] height_log_s1;
  input is_array_s1;
  input [LAYER_W-1:0] layer_max_s1;
  input [OFFSET_W-1:0] lod_offset_s6;
  input lod_explicit_s6;
  input [CLAMP_W-1:0] lod_min_s7;
  input [CLAMP_W-1:0] lod_max_s7;
  input nearest_s8;
  input error_s8;
  output [LEVEL_W-1:0] level_s9;
  output [LFRAC_W-1:0] lfrac_s9;
  output [LAYER_W-1:0] layer_s9;

  integer part;

  // s1: capture
  reg [FP32_W-1:0] deriv_s1_q[0:PARTS-1];
  reg [FP32_W-1:0] coord_r_s1_q;

  always @(posedge clk) begin
    if (stage_load[0]) begin
      deriv_s1_q[0] <= dudx;
      deriv_s1_q[1] <= dvdx;
      deriv_s1_q[2] <= dudy;
      deriv_s1_q[3] <= dvdy;
      coord_r_s1_q  <= coord_r;
    end
  end

  // s2: texel-space magnitudes, parts ax, bx, ay, by
  reg [PROD_W-1:0] prod_s2[0:PARTS-1];
  reg zero_s2[0:PARTS-1];
  reg inf_s2[0:PARTS-1];
  reg [PROD_W-1:0] prod_s2_q[0:PARTS-1];
  reg [7:0] exp_s2_q[0:PARTS-1];
  reg zero_s2_q[0:PARTS-1];
  reg inf_s2_q[0:PARTS-1];
  reg [SIZE_LOG_W-1:0] size_log_s2_q[0:PARTS-1];

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      prod_s2[part] = {{SIZE_W{1'b0}}, 1'b1, deriv_s1_q[part][22:0]} *
          {{MANT_W{1'b0}}, ((part % 2 == 0) ? width_s1 : height_s1)};
      zero_s2[part] = (deriv_s1_q[part][30:23] == 8'd0) ||
          ((deriv_s1_q[part][30:23] == 8'd255) && (deriv_s1_q[part][22:0] != 23'd0));
      inf_s2[part] = (deriv_s1_q[part][30:23] == 8'd255) && (deriv_s1_q[part][22:0] == 23'd0);
    end
  end

  always @(posedge clk) begin
    if (stage_load[1]) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        prod_s2_q[part] <= prod_s2[part];
        exp_s2_q[part] <= deriv_s1_q[part][30:23];
        zero_s2_q[part] <= zero_s2[part];
        inf_s2_q[part] <= inf_s2[part];
        size_log_s2_q[part] <= (part % 2 == 0) ? width_log_s1 : height_log_s1;
      end
    end
  end

  // s2: array layer, floor(r + 0.5) clamped to the layer range
  wire [7:0] layer_exp_s2 = coord_r_s1_q[30:23];
  wire layer_nan_s2 = (layer_exp_s2 == 8'd255) && (coord_r_s1_q[22:0] != 23'd0);
  // 150 - exponent, only used for exponents 126 to 137, so five bits are enough
  wire [4:0] layer_shift_s2 = 5'd22 - layer_exp_s2[4:0];
  wire [MANT_W:0] layer_round_s2 = {1'b0, 1'b1, coord_r_s1_q[22:0]} +
      ({{MANT_W{1'b0}}, 1'b1} << (layer_shift_s2 - 5'd1));
  wire [MANT_W:0] layer_whole_s2 = layer_round_s2 >> layer_shift_s2;
  wire layer_high_s2 = (layer_exp_s2 >= 8'd138) ||
      (layer_whole_s2 > {{(MANT_W + 1 - LAYER_W) {1'b0}}, layer_max_s1});
  reg [LAYER_W-1:0] layer_s2;

  always @(*) begin
    if (!is_array_s1 || layer_nan_s2 || coord_r_s1_q[31] || (layer_exp_s2 < 8'd126)) begin
      layer_s2 = {LAYER_W{1'b0}};
    end else if (layer_high_s2) begin
      layer_s2 = layer_max_s1;
    end else begin
      layer_s2 = layer_whole_s2[LAYER_W-1:0];
    end
  end

  reg [LAYER_W-1:0] layer_q[2:9];
  integer stage;

  always @(posedge clk) begin
    if (stage_load[1]) begin
      layer_q[2] <= layer_s2;
    end
    for (stage = 3; stage <= 8; stage = stage + 1) begin
      if (stage_load[stage-1]) begin
        layer_q[stage] <= layer_q[stage-1];
      end
    end
    if (stage_load[8]) begin
      layer_q[9] <= error_s8 ? {LAYER_W{1'b0}} : layer_q[8];
    end
  end

  // s3: setup precision values
  // the product's leading one sits at bit 23 + log2(size) or one above
  reg [PROD_W-17:0] setup_shift_s3[0:PARTS-1];
  reg [8:0] setup_top_s3[0:PARTS-1];
  reg [9:0] setup_exp_s3[0:PARTS-1];
  reg [SETUP_W-1:0] setup_e_s3[0:PARTS-1];
  reg [SETUP_W-1:0] setup_m_s3[0:PARTS-1];
  reg [SETUP_W-1:0] setup_e_s3_q[0:PARTS-1];
  reg [SETUP_W-1:0] setup_m_s3_q[0:PARTS-1];

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      setup_shift_s3[part] = prod_s2_q[part][PROD_W-1:16] >> size_log_s2_q[part];
      setup_top_s3[part] = setup_shift_s3[part][8:0];
      setup_exp_s3[part] = {2'b0, exp_s2_q[part]} + {6'b0, size_log_s2_q[part]} +
          {9'b0, setup_top_s3[part][8]} + 10'd1;
      if (zero_s2_q[part]) begin
        setup_e_s3[part] = 8'd0;
        setup_m_s3[part] = 8'd0;
      end else if (inf_s2_q[part] || (setup_exp_s3[part] > {2'b0, SETUP_EXP_SAT})) begin
        setup_e_s3[part] = SETUP_EXP_SAT;
        setup_m_s3[part] = SETUP_MANT_SAT;
      end else begin
        setup_e_s3[part] = setup_exp_s3[part][SETUP_W-1:0];
        setup_m_s3[part] = setup_top_s3[part][8] ? setup_top_s3[part][8:1] :
            setup_top_s3[part][7:0];
      end
    end
  end

  always @(posedge clk) begin
    if (stage_load[2]) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        setup_e_s3_q[part] <= setup_e_s3[part];
        setup_m_s3_q[part] <= setup_m_s3[part];
      end
    end
  end

  // s4: order the parts of each vector
  reg [SETUP_W-1:0] major_e_s4[0:1];
  reg [SETUP_W-1:0] major_m_s4[0:1];
  reg [SETUP_W-1:0] minor_e_s4[0:1];
  reg [SETUP_W-1:0] minor_m_s4[0:1];
  reg [SETUP_W-1:0] exp_gap_s4[0:1];
  reg [SETUP_W-1:0] minor_b_s4[0:1];
  reg [SETUP_W-1:0] major_e_s4_q[0:1];
  reg [SETUP_W-1:0] major_m_s4_q[0:1];
  reg [SETUP_W-1:0] minor_b_s4_q[0:1];
  integer vec;

  always @(*) begin
    for (vec = 0; vec < 2; vec = vec + 1) begin
      if ({setup_e_s3_q[2*vec], setup_m_s3_q[2*vec]} >=
          {setup_e_s3_q[2*vec+1], setup_m_s3_q[2*vec+1]}) begin
        major_e_s4[vec] = setup_e_s3_q[2*vec];
        major_m_s4[vec] = setup_m_s3_q[2*vec];
        minor_e_s4[vec] = setup_e_s3_q[2*vec+1];
        minor_m_s4[vec] = setup_m_s3_q[2*vec+1];
      end else begin
        major_e_s4[vec] = setup_e_s3_q[2*vec+1];
        major_m_s4[vec] = setup_m_s3_q[2*vec+1];
        minor_e_s4[vec] = setup_e_s3_q[2*vec];
        minor_m_s4[vec] = setup_m_s3_q[2*vec];
      end
      exp_gap_s4[vec] = major_e_s4[vec] - minor_e_s4[vec];
      if ((minor_m_s4[vec] == 8'd0) || (exp_gap_s4[vec] >= 8'd8)) begin
        minor_b_s4[vec] = 8'd0;
      end else begin
        minor_b_s4[vec] = minor_m_s4[vec] >> exp_gap_s4[vec][2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (stage_load[3]) begin
      for (vec = 0; vec < 2; vec = vec + 1) begin
        major_e_s4_q[vec] <= major_e_s4[vec];
        major_m_s4_q[vec] <= major_m_s4[vec];
        minor_b_s4_q[vec] <= minor_b_s4[vec];
      end
    end
  end

  // s5: two-part linear length
  reg [LEN_W-1:0] length_s5[0:1];
  reg [SETUP_W-1:0] major_e_s5_q[0:1];
  reg [LEN_W-1:0] length_s5_q[0:1];

  always @(*) begin
    for (vec = 0; vec < 2; vec = vec + 1) begin
      if ({minor_b_s4_q[vec], 3'b0} < ({3'b0, major_m_s4_q[vec]} * 11'd3)) begin
        length_s5[vec] = {1'b0, major_m_s4_q[vec], 7'b0} + {8'b0, minor_b_s4_q[vec]} * 16'd20;
      end else begin
        length_s5[vec] = {8'b0, major_m_s4_q[vec]} * 16'd109 + {8'b0, minor_b_s4_q[vec]} * 16'd70;
      end
    end
  end

  always @(posedge clk) begin
    if (stage_load[4]) begin
      for (vec = 0; vec < 2; vec = vec + 1) begin
        major_e_s5_q[vec] <= major_e_s4_q[vec];
        length_s5_q[vec]  <= length_s5[vec];
      end
    end
  end

  // s6: log2 of each length
  wire [7:0] log2_index_s6[0:1];
  wire [7:0] log2_fraction_s6[0:1];
  reg signed [LOG2_W-1:0] log2_s6_q[0:1];
  reg zero_s6_q[0:1];

  genvar gvec;
  generate
    for (gvec = 0; gvec < 2; gvec = gvec + 1) begin : g_log2
      assign log2_index_s6[gvec] = length_s5_q[gvec][15] ? length_s5_q[gvec][14:7] :
          length_s5_q[gvec][13:6];

      cpt_aniso_log2 u_log2 (
          .fraction(log2_index_s6[gvec]),
          .log2_fraction(log2_fraction_s6[gvec])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (stage_load[5]) begin
      for (vec = 0; vec < 2; vec = vec + 1) begin
        log2_s6_q[vec] <= {{(LOG2_W - 8) {1'b0}}, log2_fraction_s6[vec]} +
            {({1'b0, major_e_s5_q[vec]} - {1'b0, SETUP_EXP_BIAS} + length_s5_q[vec][15]), 8'b0};
        zero_s6_q[vec] <= (major_e_s5_q[vec] == 8'd0);
      end
    end
  end

  // s7: raw LOD, then bias
  reg signed [LOG2_W-1:0] lod_raw_s7;
  reg signed [LOD_SUM_W-1:0] lod_raw_sat_s7;
  reg signed [LOD_SUM_W-1:0] lod_sum_s7;
  reg signed [LOD_SUM_W-1:0] lod_s7;
  reg signed [LOD_SUM_W-1:0] lod_s7_q;

  // a zero vector counts as minus infinity
  wire x_longer_s7 = zero_s6_q[1] || (!zero_s6_q[0] && (log2_s6_q[0] >= log2_s6_q[1]));

  always @(*) begin
    if (zero_s6_q[0] && zero_s6_q[1]) begin
      lod_raw_s7 = -17'sd8192;
    end else if (x_longer_s7) begin
      lod_raw_s7 = log2_s6_q[0];
    end else begin
      lod_raw_s7 = log2_s6_q[1];
    end
    if (lod_raw_s7 < -17'sd8192) begin
      lod_raw_sat_s7 = LOD_LOW;
    end else if (lod_raw_s7 > 17'sd8191) begin
      lod_raw_sat_s7 = LOD_HIGH;
    end else begin
      lod_raw_sat_s7 = lod_raw_s7[LOD_SUM_W-1:0];
    end
    lod_sum_s7 = {lod_offset_s6[OFFSET_W-1], lod_offset_s6} +
        (lod_explicit_s6 ? 16'sd0 : lod_raw_sat_s7);
    if (lod_sum_s7 < -16'sd8192) begin
      lod_s7 = LOD_LOW;
    end else if (lod_sum_s7 > 16'sd8191) begin
      lod_s7 = LOD_HIGH;
    end else begin
      lod_s7 = lod_sum_s7;
    end
  end

  always @(posedge clk) begin
    if (stage_load[6]) begin
      lod_s7_q <= lod_s7;
    end
  end

  // s8: clamp to the sampler and level range
  reg signed [LOD_SUM_W-1:0] lod_floor_s8;
  reg [CLAMP_W-1:0] lod_clamped_s8;
  reg [CLAMP_W-1:0] lod_clamped_s8_q;

  always @(*) begin
    if (lod_s7_q < $signed({4'b0, lod_min_s7})) begin
      lod_floor_s8 = {4'b0, lod_min_s7};
    end else begin
      lod_floor_s8 = lod_s7_q;
    end
    if (lod_floor_s8 > $signed({4'b0, lod_max_s7})) begin
      lod_clamped_s8 = lod_max_s7;
    end else begin
      lod_clamped_s8 = lod_floor_s8[CLAMP_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (stage_load[7]) begin
      lod_clamped_s8_q <= lod_clamped_s8;
    end
  end

  // s9: level and blend fraction
  wire [LEVEL_W-1:0] level_nearest_s9 = lod_clamped_s8_q[CLAMP_W-1:8] + {3'b0, lod_clamped_s8_q[7]};
  reg [LEVEL_W-1:0] level_s9_q;
  reg [LFRAC_W-1:0] lfrac_s9_q;

  always @(posedge clk) begin
    if (stage_load[8]) begin
      if (error_s8) begin
        level_s9_q <= {LEVEL_W{1'b0}};
        lfrac_s9_q <= {LFRAC_W{1'b0}};
      end else if (nearest_s8) begin
        level_s9_q <= level_nearest_s9;
        lfrac_s9_q <= {LFRAC_W{1'b0}};
      end else begin
        level_s9_q <= lod_clamped_s8_q[CLAMP_W-1:8];
        lfrac_s9_q <= lod_clamped_s8_q[7:0];
      end
    end
  end

  assign level_s9 = level_s9_q;
  assign lfrac_s9 = lfrac_s9_q;
  assign layer_s9 = layer_q[9];

endmodule
