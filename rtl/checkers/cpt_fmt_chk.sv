module cpt_fmt_chk (
    clk,
    rst_n,
    tx_valid,
    tx_data,
    fi_valid,
    fi_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int LATENCY = 2;
  localparam int TEXELS = CPT_LANES * CPT_TEXELS;
  localparam int SUM_W = CPT_CWT_W + 3;
  localparam int PROBE_SHIFT = 24;
  localparam logic [CPT_WT_W-1:0] PROBE_ONE = 9'd256;
  localparam logic [CPT_FP16_W-1:0] HALF_ONE = 16'h3c00;
  localparam logic [31:0] SINGLE_ONE = 32'h3f800000;

  input logic clk;
  input logic rst_n;
  input logic tx_valid;
  input logic [TX_W-1:0] tx_data;
  input logic fi_valid;
  input logic [FI_W-1:0] fi_data;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire [SB_W-1:0] sideband = tx_data[TX_SB_LSB+:SB_W];
  wire gaussian = sideband[SB_PFILT_BIT];
  wire [4:0] format = sideband[SB_FMT_LSB+:5];

  // expected lane sums from the input sideband
  logic [CPT_LANES-1:0][SUM_W-1:0] expect_in;
  logic [CPT_LANES-1:0] complete_in;
  logic [CPT_LANES-1:0] probe_weight_ok;
  logic [TEXELS-1:0] used_in;
  logic [TEXELS-1:0] weighted_in;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      logic [CPT_WT_W-1:0] probe_weight;
      logic [CPT_FRAC_W-1:0] lfrac;
      logic active;
      probe_weight = sideband[SB_PW_LSB+lane*CPT_WT_W+:CPT_WT_W];
      lfrac = sideband[SB_LFRAC_LSB+lane*CPT_FRAC_W+:CPT_FRAC_W];
      active = sideband[SB_LMASK_LSB+lane];
      probe_weight_ok[lane] = probe_weight <= PROBE_ONE;
      expect_in[lane] = active ? SUM_W'(probe_weight) << PROBE_SHIFT : '0;
      complete_in[lane] = 1'b1;
      for (int k = 0; k < CPT_TEXELS; k++) begin
        int texel;
        int level;
        logic [CPT_FRAC_W-1:0] fx;
        logic [CPT_FRAC_W-1:0] fy;
        logic weighted;
        texel = lane * CPT_TEXELS + k;
        level = k / 4;
        fx = sideband[SB_FX_LSB+(lane*2+level)*CPT_FRAC_W+:CPT_FRAC_W];
        fy = sideband[SB_FY_LSB+(lane*2+level)*CPT_FRAC_W+:CPT_FRAC_W];
        // 256 - f and the gaussian weights are never zero, so only bilinear fractions can vanish
        weighted = active && probe_weight != '0 && (k % 2 == 0 || fx != '0 || gaussian)
            && ((k / 2) % 2 == 0 || fy != '0 || gaussian) && (level == 0 || lfrac != '0);
        weighted_in[texel] = weighted;
        used_in[texel] = active && (tx_data[TX_TVALID_LSB+texel] || sideband[SB_BFLAG_LSB+texel]);
        if (weighted && !used_in[texel]) complete_in[lane] = 1'b0;
      end
    end
  end

  // delayed to the output
  logic [CPT_LANES-1:0][SUM_W-1:0] expect_d1;
  logic [CPT_LANES-1:0][SUM_W-1:0] expect_d2;
  logic [CPT_LANES-1:0] complete_d1;
  logic [CPT_LANES-1:0] complete_d2;
  logic [TEXELS-1:0] used_d1;
  logic [TEXELS-1:0] used_d2;
  logic compare_d1;
  logic compare_d2;
  logic [4:0] format_d1;
  logic [4:0] format_d2;

  always_ff @(posedge clk) begin
    compare_d1 <= sideband[SB_CMPEN_BIT];
    compare_d2 <= compare_d1;
    format_d1 <= format;
    format_d2 <= format_d1;
    expect_d1 <= expect_in;
    expect_d2 <= expect_d1;
    complete_d1 <= complete_in;
    complete_d2 <= complete_d1;
    used_d1 <= used_in;
    used_d2 <= used_d1;
  end

  // output lane sums
  logic [CPT_LANES-1:0][SUM_W-1:0] sum_out;
  logic [CPT_LANES-1:0] sum_bounded;
  logic [CPT_LANES-1:0] sum_exact;
  logic [TEXELS-1:0] unused_clear;
  logic [TEXELS-1:0] compare_binary;
  logic [TEXELS-1:0] block_channels;
  logic [TEXELS-1:0] normalized_range;

  // every texel, border and compare result of a normalized format lies in [0, 1], or in
  // [-1, 1] for snorm
  wire normalized_d2 = format_d2 <= CPT_FMT_LAST && format_d2 != CPT_FMT_RGBA16F &&
      format_d2 != CPT_FMT_R32F;

  always_comb begin
    for (int texel = 0; texel < TEXELS; texel++) begin
      logic [CPT_TEXEL_W-1:0] value;
      logic [ CPT_FP16_W-1:0] red;
      value = fi_data[FI_TEXEL_LSB+texel*CPT_TEXEL_W+:CPT_TEXEL_W];
      red   = value[CPT_FP16_W-1:0];
      if (!used_d2[texel] || !compare_d2) compare_binary[texel] = 1'b1;
      else if (format_d2 == CPT_FMT_R32F)
        compare_binary[texel] = value[63:32] == '0 && (value[31:0] == '0 || value[31:0] == SINGLE_ONE);
      else
        compare_binary[texel] = (red == '0 || red == HALF_ONE) && value[31:16] == red
            && value[47:32] == red && value[63:48] == HALF_ONE;
      if (!used_d2[texel] || compare_d2) block_channels[texel] = 1'b1;
      else if (format_d2 == CPT_FMT_BC4)
        block_channels[texel] = value[47:16] == '0 && value[63:48] == HALF_ONE;
      else if (format_d2 == CPT_FMT_BC5)
        block_channels[texel] = value[47:32] == '0 && value[63:48] == HALF_ONE;
      else if (format_d2 == CPT_FMT_R32F) block_channels[texel] = value[63:32] == '0;
      else block_channels[texel] = 1'b1;
      normalized_range[texel] = 1'b1;
      for (int channel = 0; channel < 4; channel++) begin
        logic [CPT_FP16_W-1:0] half;
        half = value[channel*CPT_FP16_W+:CPT_FP16_W];
        if (normalized_d2 && half[CPT_FP16_W-2:0] > HALF_ONE[CPT_FP16_W-2:0])
          normalized_range[texel] = 1'b0;
        if (normalized_d2 && half[CPT_FP16_W-1] && format_d2 != CPT_FMT_RGBA8_SNORM)
          normalized_range[texel] = 1'b0;
      end
    end
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      sum_out[lane] = '0;
      for (int k = 0; k < CPT_TEXELS; k++) begin
        sum_out[lane] += SUM_W'(fi_data[FI_WEIGHT_LSB+(lane*CPT_TEXELS+k)*CPT_CWT_W+:CPT_CWT_W]);
      end
      sum_bounded[lane] = sum_out[lane] <= expect_d2[lane];
      sum_exact[lane]   = !complete_d2[lane] || sum_out[lane] == expect_d2[lane];
    end
    for (int texel = 0; texel < TEXELS; texel++) begin
      unused_clear[texel] = used_d2[texel]
          || (fi_data[FI_WEIGHT_LSB+texel*CPT_CWT_W+:CPT_CWT_W] == '0
          && fi_data[FI_TEXEL_LSB+texel*CPT_TEXEL_W+:CPT_TEXEL_W] == '0);
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !fi_valid);
  a_valid_known :
  assert property (!$isunknown(fi_valid));

  // input contract
  a_probe_weight_range :
  assert property (tx_valid |-> &probe_weight_ok);

  // fixed latency, one output per input
  a_latency :
  assert property (tx_valid |-> ##LATENCY fi_valid);
  a_no_spurious :
  assert property (fi_valid |-> $past(tx_valid, LATENCY));
  a_fields :
  assert property (fi_valid |-> fi_data[FI_SLOT_LSB+:CPT_SLOT_W] == $past(
      tx_data[TX_SLOT_LSB+:CPT_SLOT_W], LATENCY
  ) && fi_data[FI_ERR_BIT] == $past(
      tx_data[TX_ERR_BIT], LATENCY
  ) && fi_data[FI_QLAST_BIT] == $past(
      tx_data[TX_QLAST_BIT], LATENCY
  ) && fi_data[FI_LMASK_LSB+:CPT_LANES] == $past(
      sideband[SB_LMASK_LSB+:CPT_LANES], LATENCY
  ));

  // every texel with a weight is read or bordered
  a_weighted_read :
  assert property (tx_valid && !tx_data[TX_ERR_BIT] |-> (weighted_in & ~used_in) == '0);

  // compare results are 0 or 1.0, and block and r32f texels fill their missing channels
  a_compare_binary :
  assert property (fi_valid |-> &compare_binary);
  a_missing_channels :
  assert property (fi_valid |-> &block_channels);
  a_normalized_range :
  assert property (fi_valid |-> &normalized_range);

  // combined weights
  a_weight_bounded :
  assert property (fi_valid |-> &sum_bounded);
  a_weight_exact :
  assert property (fi_valid |-> &sum_exact);
  a_unused_texel_zero :
  assert property (fi_valid |-> &unused_clear);

endmodule

bind cpt_fmt cpt_fmt_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_valid(tx_valid),
    .tx_data(tx_data),
    .fi_valid(fi_valid),
    .fi_data(fi_data)
);
