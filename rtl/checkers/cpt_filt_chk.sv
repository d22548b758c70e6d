module cpt_filt_chk (
    clk,
    rst_n,
    fi_valid,
    fi_data,
    rs_valid,
    rs_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam int LATENCY = 5;
  localparam int MAX_PROBES = 16;
  localparam int COUNT_W = 5;
  localparam int SUM_W = CPT_CWT_W + 5;
  localparam logic [SUM_W-1:0] WEIGHT_ONE = SUM_W'(1) << 32;
  localparam int RESULT_W = CPT_LANES * CPT_TEXEL_W;

  input logic clk;
  input logic rst_n;
  input logic fi_valid;
  input logic [FI_W-1:0] fi_data;
  input logic rs_valid;
  input logic [RS_W-1:0] rs_data;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire fi_qlast = fi_data[FI_QLAST_BIT];
  wire fi_err = fi_data[FI_ERR_BIT];
  wire [CPT_SLOT_W-1:0] fi_slot = fi_data[FI_SLOT_LSB+:CPT_SLOT_W];
  wire fi_single = fi_data[FI_FMT_LSB+:5] == CPT_FMT_R32F;

  logic [CPT_LANES-1:0] single_upper_zero;
  logic [CPT_LANES-1:0] single_flushed;

  always_comb begin
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      single_upper_zero[lane] = rs_data[RS_DATA_LSB+lane*CPT_TEXEL_W+32+:32] == '0;
      single_flushed[lane] = rs_data[RS_DATA_LSB+lane*CPT_TEXEL_W+23+:8] != '0
          || rs_data[RS_DATA_LSB+lane*CPT_TEXEL_W+:32] == '0;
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
  a_error_zero :
  assert property (rs_valid && rs_data[RS_ERR_BIT] |-> rs_data[RS_DATA_LSB+:RESULT_W] == '0);

endmodule

bind cpt_filt cpt_filt_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fi_valid(fi_valid),
    .fi_data(fi_data),
    .rs_valid(rs_valid),
    .rs_data(rs_data)
);
