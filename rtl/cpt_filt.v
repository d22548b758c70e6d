module cpt_filt (
    clk,
    rst_n,
    fi_valid,
    fi_data,
    rs_valid,
    rs_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam CHANNELS = 4;
  localparam LANE_TEXELS = CPT_LANES * CPT_TEXELS;
  localparam RESULT_W = CPT_LANES * CPT_TEXEL_W;
  localparam FP32_W = 32;
  localparam FMT_W = 5;

  input clk;
  input rst_n;
  input fi_valid;
  input [FI_W-1:0] fi_data;
  output rs_valid;
  output [RS_W-1:0] rs_data;

  wire [LANE_TEXELS*CPT_TEXEL_W-1:0] texels = fi_data[FI_TEXEL_LSB+:LANE_TEXELS*CPT_TEXEL_W];
  wire [LANE_TEXELS*CPT_CWT_W-1:0] weights = fi_data[FI_WEIGHT_LSB+:LANE_TEXELS*CPT_CWT_W];

  // stage 1
  reg s1_valid_q;
  reg s1_qlast_q;
  reg s1_err_q;
  reg [CPT_SLOT_W-1:0] s1_slot_q;
  reg s1_single_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else s1_valid_q <= fi_valid;
  end

  always @(posedge clk) begin
    s1_qlast_q <= fi_data[FI_QLAST_BIT];
    s1_err_q <= fi_data[FI_ERR_BIT];
    s1_slot_q <= fi_data[FI_SLOT_LSB+:CPT_SLOT_W];
    s1_single_q <= fi_data[FI_FMT_LSB+:FMT_W] == CPT_FMT_R32F;
  end

  // stage 2, accumulation over the probe cycles of a quad
  reg start_q;
  reg s2_done_q;
  reg s2_err_q;
  reg [CPT_SLOT_W-1:0] s2_slot_q;
  reg s2_single_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= 1'b1;
      s2_done_q <= 1'b0;
      s2_err_q  <= 1'b0;
    end else begin
      s2_done_q <= s1_valid_q & s1_qlast_q;
      if (s1_valid_q) begin
        start_q  <= s1_qlast_q;
        s2_err_q <= (s2_err_q & ~start_q) | s1_err_q;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_valid_q) begin
      s2_slot_q   <= s1_slot_q;
      s2_single_q <= s1_single_q;
    end
  end

  // stages 3 and 4
  reg s3_valid_q;
  reg s3_err_q;
  reg [CPT_SLOT_W-1:0] s3_slot_q;
  reg s3_single_q;
  reg s4_valid_q;
  reg s4_err_q;
  reg [CPT_SLOT_W-1:0] s4_slot_q;
  reg s4_single_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_done_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    s3_err_q <= s2_err_q;
    s3_slot_q <= s2_slot_q;
    s3_single_q <= s2_single_q;
    s4_err_q <= s3_err_q;
    s4_slot_q <= s3_slot_q;
    s4_single_q <= s3_single_q;
  end

  // one accumulator per lane and channel, and one per lane for r32f
  wire [RESULT_W-1:0] result_s4;
  wire [RESULT_W-1:0] single_s4;

  genvar lane;
  genvar channel;
  genvar texel;

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
        wire [CPT_TEXELS*CPT_FP16_W-1:0] lane_texels;

        for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_texel
          assign lane_texels[texel*CPT_FP16_W+:CPT_FP16_W] =
              texels[(lane*CPT_TEXELS+texel)*CPT_TEXEL_W+channel*CPT_FP16_W+:CPT_FP16_W];
        end

        cpt_filt_chan u_chan (
            .clk(clk),
            .acc_en(s1_valid_q),
            .acc_start(start_q),
            .texel(lane_texels),
            .weight(weights[lane*CPT_TEXELS*CPT_CWT_W+:CPT_TEXELS*CPT_CWT_W]),
            .half(result_s4[lane*CPT_TEXEL_W+channel*CPT_FP16_W+:CPT_FP16_W])
        );
      end

      wire [CPT_TEXELS*FP32_W-1:0] lane_singles;

      for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_single
        assign lane_singles[texel*FP32_W+:FP32_W] =
            texels[(lane*CPT_TEXELS+texel)*CPT_TEXEL_W+:FP32_W];
      end

      cpt_filt_single u_single (
          .clk(clk),
          .rst_n(rst_n),
          .acc_en(s1_valid_q),
          .acc_start(start_q),
          .texel(lane_singles),
          .weight(weights[lane*CPT_TEXELS*CPT_CWT_W+:CPT_TEXELS*CPT_CWT_W]),
          .single(single_s4[lane*CPT_TEXEL_W+:FP32_W])
      );

      assign single_s4[lane*CPT_TEXEL_W+FP32_W+:FP32_W] = {FP32_W{1'b0}};
    end
  endgenerate

  // stage 5, the response record
  reg rs_valid_q;
  reg [RS_W-1:0] rs_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_valid_q <= 1'b0;
    else rs_valid_q <= s4_valid_q;
  end

  always @(posedge clk) begin
    rs_data_q[RS_SLOT_LSB+:CPT_SLOT_W] <= s4_slot_q;
    rs_data_q[RS_ERR_BIT] <= s4_err_q;
    rs_data_q[RS_DATA_LSB+:RESULT_W] <= s4_err_q ? {RESULT_W{1'b0}} :
        s4_single_q ? single_s4 : result_s4;
  end

  assign rs_valid = rs_valid_q;
  assign rs_data  = rs_data_q;

endmodule
