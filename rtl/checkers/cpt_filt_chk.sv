module cpt_filt_chk (
    clk,
    rst_n,
    fi_valid,
    fi_data,
    rs_valid,
    rs_data,
    single_loop_en,
    single_window,
    single_round_valid,
    single_round_exp
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int LATENCY = 5;
  localparam int MAX_PROBES = 16;
  localparam int COUNT_W = 5;
  localparam int SUM_W = CPT_CWT_W + 5;
  localparam logic [SUM_W-1:0] WEIGHT_ONE = SUM_W'(1) << 32;
  localparam int RESULT_W = CPT_LANES * CPT_TEXEL_W;
  localparam int WINDOW_W = 64;
  localparam int WINDOW_RANGE_W = 57;
  localparam int ROUND_EXP_W = 10;

  input logic clk;
  input logic rst_n;
  input logic fi_valid;
  input logic [FI_W-1:0] fi_data;
  input logic rs_valid;
  input logic [RS_W-1:0] rs_data;
  input logic single_loop_en;
  input logic [CPT_LANES-1:0][WINDOW_W-1:0] single_window;
  input logic single_round_valid;
  input logic [CPT_LANES-1:0][ROUND_EXP_W-1:0] single_round_exp;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire fi_qlast = fi_data[FI_QLAST_BIT];
  wire fi_err = fi_data[FI_ERR_BIT];
  wire [CPT_SLOT_W-1:0] fi_slot = fi_data[FI_SLOT_LSB+:CPT_SLOT_W];
  wire fi_single = fi_data[FI_FMT_LSB+:5] == CPT_FMT_R32F;

  logic [CPT_LANES-1:0] window_in_range;
  logic [CPT_LANES-1:0] round_in_range;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      window_in_range[lane] = single_window[lane][WINDOW_W-1:WINDOW_RANGE_W] == '0
          || single_window[lane][WINDOW_W-1:WINDOW_RANGE_W] == '1;
      round_in_range[lane] = $signed(single_round_exp[lane]) < ROUND_EXP_W'(255);
    end
  end

  logic [CPT_LANES-1:0] single_upper_zero;
  logic [CPT_LANES-1:0] single_flushed;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      single_upper_zero[lane] = rs_data[RS_DATA_LSB+lane*CPT_TEXEL_W+32+:32] == '0;
      single_flushed[lane] = rs_data[RS_DATA_LSB+lane*CPT_TEXEL_W+23+:8] != '0
          || rs_data[RS_DATA_LSB+lane*CPT_TEXEL_W+:31] == '0;
    end
  end

  // the open quad
  logic open_q;
  logic err_q;
  logic [CPT_SLOT_W-1:0] slot_q;
  logic [COUNT_W-1:0] count_q;
  logic single_q;
  logic [CPT_LANES-1:0][SUM_W-1:0] weight_q;

  logic [CPT_LANES-1:0][SUM_W-1:0] weight_next;
  logic [CPT_LANES-1:0] weight_ok;
  wire quad_err = (open_q && err_q) || fi_err;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      weight_next[lane] = open_q ? weight_q[lane] : '0;
      for (int k = 0; k < CPT_TEXELS; k++) begin
        int texel;
        texel = lane * CPT_TEXELS + k;
        weight_next[lane] += SUM_W'(fi_data[FI_WEIGHT_LSB+texel*CPT_CWT_W+:CPT_CWT_W]);
      end
      weight_ok[lane] = weight_next[lane] <= WEIGHT_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      err_q <= 1'b0;
      slot_q <= '0;
      single_q <= 1'b0;
      count_q <= '0;
      weight_q <= '0;
    end else if (fi_valid) begin
      open_q <= !fi_qlast;
      err_q <= quad_err;
      slot_q <= fi_slot;
      single_q <= fi_single;
      count_q <= open_q ? count_q + 1'b1 : COUNT_W'(1);
      weight_q <= weight_next;
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !rs_valid);
  a_valid_known :
  assert property (!$isunknown(rs_valid));

  // input contract: one slot per quad, at most 16 probe cycles, weights sum to at most one
  a_quad_slot :
  assert property (fi_valid && open_q |-> fi_slot == slot_q);
  a_quad_length :
  assert property (fi_valid && open_q |-> count_q < COUNT_W'(MAX_PROBES));
  a_quad_weight :
  assert property (fi_valid |-> &weight_ok);

  // one response per quad, at its last probe cycle plus the latency, in order
  a_response :
  assert property (fi_valid && fi_qlast |-> ##LATENCY rs_valid);
  a_no_early :
  assert property (rs_valid |-> $past(fi_valid && fi_qlast, LATENCY));
  a_order :
  assert property (rs_valid |-> rs_data[RS_SLOT_LSB+:CPT_SLOT_W] == $past(fi_slot, LATENCY));
  a_error :
  assert property (rs_valid |-> rs_data[RS_ERR_BIT] == $past(quad_err, LATENCY));
  a_single_upper :
  assert property (rs_valid && $past(fi_single, LATENCY) |-> &single_upper_zero);
  a_single_no_subnormal :
  assert property (rs_valid && $past(fi_single, LATENCY) |-> &single_flushed);
  a_format_held :
  assert property (fi_valid && open_q |-> fi_single == single_q);
  // r32f window: weights of at most one keep it within 57 bits and the result finite
  a_single_window :
  assert property (single_loop_en |=> &window_in_range);
  a_single_finite :
  assert property (single_round_valid |-> &round_in_range);
  a_error_zero :
  assert property (rs_valid && rs_data[RS_ERR_BIT] |-> rs_data[RS_DATA_LSB+:RESULT_W] == '0);

endmodule

bind cpt_filt cpt_filt_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fi_valid(fi_valid),
    .fi_data(fi_data),
    .rs_valid(rs_valid),
    .rs_data(rs_data),
    .single_loop_en(g_lane[0].u_single.loop_en_q),
    .single_window({
      g_lane[3].u_single.window_q,
      g_lane[2].u_single.window_q,
      g_lane[1].u_single.window_q,
      g_lane[0].u_single.window_q
    }),
    .single_round_valid(s4_valid_q && s4_single_q && !s4_err_q),
    .single_round_exp({
      g_lane[3].u_single.rounded_exp,
      g_lane[2].u_single.rounded_exp,
      g_lane[1].u_single.rounded_exp,
      g_lane[0].u_single.rounded_exp
    })
);
