module filt_single_window (
    clk,
    rst_n,
    fi_valid,
    fi_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  // one lane per proof, because the lanes are independent and the solver time grows faster than the lane count
  parameter LANE = 0;

  input clk;
  input rst_n;
  input fi_valid;
  input [FI_W-1:0] fi_data;

  cpt_filt gold (
      .clk(clk),
      .rst_n(rst_n),
      .fi_valid(fi_valid),
      .fi_data(fi_data),
      .rs_valid(),
      .rs_data()
  );

  // both copies start from one common state
  reg first = 1'b1;
  reg previous_start;

  always @(posedge clk) begin
    first <= 1'b0;
    previous_start <= gold.start_q;
  end

  genvar lane;
  genvar term;
  generate
    for (lane = LANE; lane == LANE; lane = lane + 1) begin : g_lane
      wire [31:0] single_gate;

      // the mutated lane sees exactly the inputs of the original lane
      gate_cpt_filt_single gate (
          .clk(clk),
          .rst_n(rst_n),
          .acc_en(gold.s1_valid_q),
          .acc_start(gold.start_q),
          .texel(gold.g_lane[lane].lane_singles),
          .weight(gold.weights[lane*CPT_TEXELS*CPT_CWT_W+:CPT_TEXELS*CPT_CWT_W]),
          .single(single_gate)
      );

      wire [CPT_TEXELS-1:0] term_special;

      for (term = 0; term < CPT_TEXELS; term = term + 1) begin : g_term
        assign term_special[term] = gold.g_lane[lane].u_single.g_term[term].u_term.nan_q |
            gold.g_lane[lane].u_single.g_term[term].u_term.pinf_q |
            gold.g_lane[lane].u_single.g_term[term].u_term.ninf_q;

        wire same_term =
            gold.g_lane[lane].u_single.g_term[term].u_term.scale_q == gate.g_term[term].u_term.scale_q &&
            gold.g_lane[lane].u_single.g_term[term].u_term.negative_q == gate.g_term[term].u_term.negative_q &&
            gold.g_lane[lane].u_single.g_term[term].u_term.nan_q == gate.g_term[term].u_term.nan_q &&
            gold.g_lane[lane].u_single.g_term[term].u_term.pinf_q == gate.g_term[term].u_term.pinf_q &&
            gold.g_lane[lane].u_single.g_term[term].u_term.ninf_q == gate.g_term[term].u_term.ninf_q &&
            gold.g_lane[lane].u_single.g_term[term].u_term.g_split.low_q == gate.g_term[term].u_term.g_split.low_q &&
            gold.g_lane[lane].u_single.g_term[term].u_term.g_split.high_q == gate.g_term[term].u_term.g_split.high_q;

        always @(*) begin
          if (first) assume (same_term);
          assert (same_term);
        end
      end

      wire special_s1 = |term_special;
      wire special_s2 = gold.g_lane[lane].u_single.s2_nan_q | gold.g_lane[lane].u_single.s2_pinf_q |
          gold.g_lane[lane].u_single.s2_ninf_q;
      wire special_acc = gold.g_lane[lane].u_single.acc_nan_q | gold.g_lane[lane].u_single.acc_pinf_q |
          gold.g_lane[lane].u_single.acc_ninf_q;
      wire special_s4 = gold.g_lane[lane].u_single.s4_nan_q | gold.g_lane[lane].u_single.s4_pinf_q |
          gold.g_lane[lane].u_single.s4_ninf_q;
      wire loop_en = gold.g_lane[lane].u_single.loop_en_q;
      wire loop_start = gold.g_lane[lane].u_single.loop_start_q;

      // registers out of reach of the decode
      wire same_plain =
          gold.g_lane[lane].u_single.loop_en_q == gate.loop_en_q &&
          gold.g_lane[lane].u_single.loop_start_q == gate.loop_start_q &&
          gold.g_lane[lane].u_single.s1_zeros_q == gate.s1_zeros_q &&
          gold.g_lane[lane].u_single.s1_negative_zero_q == gate.s1_negative_zero_q &&
          gold.g_lane[lane].u_single.s1_other_q == gate.s1_other_q &&
          gold.g_lane[lane].u_single.s2_nan_q == gate.s2_nan_q &&
          gold.g_lane[lane].u_single.s2_pinf_q == gate.s2_pinf_q &&
          gold.g_lane[lane].u_single.s2_ninf_q == gate.s2_ninf_q &&
          gold.g_lane[lane].u_single.s2_negative_zero_q == gate.s2_negative_zero_q &&
          gold.g_lane[lane].u_single.s2_other_q == gate.s2_other_q &&
          gold.g_lane[lane].u_single.acc_nan_q == gate.acc_nan_q &&
          gold.g_lane[lane].u_single.acc_pinf_q == gate.acc_pinf_q &&
          gold.g_lane[lane].u_single.acc_ninf_q == gate.acc_ninf_q &&
          gold.g_lane[lane].u_single.acc_negative_zero_q == gate.acc_negative_zero_q &&
          gold.g_lane[lane].u_single.acc_other_q == gate.acc_other_q &&
          gold.g_lane[lane].u_single.s4_nan_q == gate.s4_nan_q &&
          gold.g_lane[lane].u_single.s4_pinf_q == gate.s4_pinf_q &&
          gold.g_lane[lane].u_single.s4_ninf_q == gate.s4_ninf_q &&
          gold.g_lane[lane].u_single.s4_negative_zero_q == gate.s4_negative_zero_q;
      // registers that a texel with exponent 255 can reach, by stage
      wire same_stage1 =
          gold.g_lane[lane].u_single.s1_cycle_rank_q == gate.s1_cycle_rank_q &&
          gold.g_lane[lane].u_single.s1_counted_q == gate.s1_counted_q;
      wire same_run =
          gold.g_lane[lane].u_single.run_exp_q == gate.run_exp_q;
      wire same_stage2 =
          gold.g_lane[lane].u_single.s2_aligned_q == gate.s2_aligned_q &&
          gold.g_lane[lane].u_single.s2_negative_q == gate.s2_negative_q &&
          gold.g_lane[lane].u_single.s2_owed_q == gate.s2_owed_q &&
          gold.g_lane[lane].u_single.s2_lost_q == gate.s2_lost_q &&
          gold.g_lane[lane].u_single.s2_exp_q == gate.s2_exp_q;
      wire same_shift =
          gold.g_lane[lane].u_single.s2_run_shift_q == gate.s2_run_shift_q;
      wire same_window =
          gold.g_lane[lane].u_single.window_q == gate.window_q &&
          gold.g_lane[lane].u_single.sticky_q == gate.sticky_q &&
          gold.g_lane[lane].u_single.window_exp_q == gate.window_exp_q;
      wire same_stage4 =
          gold.g_lane[lane].u_single.s4_zero_q == gate.s4_zero_q &&
          gold.g_lane[lane].u_single.s4_exponent_q == gate.s4_exponent_q &&
          gold.g_lane[lane].u_single.s4_mantissa_q == gate.s4_mantissa_q &&
          gold.g_lane[lane].u_single.s4_guard_q == gate.s4_guard_q &&
          gold.g_lane[lane].u_single.s4_sticky_q == gate.s4_sticky_q &&
          gold.g_lane[lane].u_single.s4_below_ones_q == gate.s4_below_ones_q &&
          gold.g_lane[lane].u_single.s4_negative_q == gate.s4_negative_q;

      always @(*) begin
        if (first) begin
          assume (same_plain);
          assume (same_stage1);
          assume (same_run);
          assume (same_stage2);
          assume (same_shift);
          assume (same_window);
          assume (same_stage4);
        end

        // the lane result that cpt_filt registers into its response, in every cycle
        assert (gold.single_s4[lane*CPT_TEXEL_W+:32] == single_gate);

        // every difference is covered by a special flag of its own accumulation
        assert (same_plain);
        assert (first || !loop_en || loop_start == previous_start);
        assert (special_s1 || same_stage1);
        // a stale exponent is harmless while the next accumulation is bound to start afresh
        assert ((loop_en && special_s2) || (special_acc && !(loop_en && loop_start)) || gold.start_q || same_run);
        assert (special_s2 || (special_acc && !previous_start) || same_stage2);
        assert (special_s2 || special_acc || previous_start || same_shift);
        assert (special_acc || same_window);
        assert (special_s4 || same_stage4);
      end
    end
  endgenerate

endmodule
