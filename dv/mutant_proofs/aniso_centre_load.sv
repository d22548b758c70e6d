module aniso_centre_load (
    clk,
    rst_n,
    qd_valid,
    qd_data,
    reg_param,
    cube_valid,
    cube_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  // one lane per proof, because the dividers of the lanes are independent
  parameter LANE = 0;

  localparam STAGES = 9;

  input clk;
  input rst_n;
  input qd_valid;
  input [QD_W-1:0] qd_data;
  input [CPT_PARAMS_W-1:0] reg_param;
  input cube_valid;
  input [QC_W-1:0] cube_data;

  wire gold_cube_pop;
  wire gold_qa_valid;
  wire [QA_W-1:0] gold_qa_data;
  wire gate_cube_pop;
  wire gate_qa_valid;
  wire [QA_W-1:0] gate_qa_data;

  cpt_aniso gold (
      .clk(clk),
      .rst_n(rst_n),
      .qd_valid(qd_valid),
      .qd_data(qd_data),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(gold_cube_pop),
      .qa_valid(gold_qa_valid),
      .qa_data(gold_qa_data)
  );

  gate_cpt_aniso gate (
      .clk(clk),
      .rst_n(rst_n),
      .qd_valid(qd_valid),
      .qd_data(qd_data),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(gate_cube_pop),
      .qa_valid(gate_qa_valid),
      .qa_data(gate_qa_data)
  );

  // both copies start from one common state, reset included
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // stage valids and the per-quad carries that select the centre
  reg same_carries;
  integer stage;

  always @(*) begin
    same_carries = gold.valid_q == gate.valid_q;
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin
      same_carries = same_carries && gold.cube_q[stage] == gate.cube_q[stage] &&
          gold.error_q[stage] == gate.error_q[stage];
    end
  end

  // the delay lines of both copies hold the same quads, so the macros read back one free
  // value (the script cuts them)
  wire same_delay =
      gold.u_delay.wr_ptr_q == gate.u_delay.wr_ptr_q &&
      gold.u_delay.rd_row_q == gate.u_delay.rd_row_q &&
      gold.u_delay.wr_en_q == gate.u_delay.wr_en_q &&
      gold.u_delay.wr_row_q == gate.u_delay.wr_row_q &&
      gold.u_delay.wr_data_q == gate.u_delay.wr_data_q;

  always @(*) begin
    assume (gold.u_delay.u_ram.rd_data == gate.u_delay.u_ram.rd_data);
  end

  // a divider stage holds the same values in both copies while a cube quad occupies it. The
  // mutated copy also loads its dividers for other quads and idle stages, so they may differ
  // at any other time
  `define SAME_STAGE_2(unit) \
      (gold.g_centre[LANE].unit.sum_s2_q == gate.g_centre[LANE].unit.sum_s2_q && \
       gold.g_centre[LANE].unit.divisor_q[2] == gate.g_centre[LANE].unit.divisor_q[2])
  `define SAME_STAGE_3(unit) \
      (gold.g_centre[LANE].unit.first_sum_s3_q == gate.g_centre[LANE].unit.first_sum_s3_q && \
       gold.g_centre[LANE].unit.feed_q[3] == gate.g_centre[LANE].unit.feed_q[3] && \
       gold.g_centre[LANE].unit.sticky_q[3] == gate.g_centre[LANE].unit.sticky_q[3] && \
       gold.g_centre[LANE].unit.zero_q[3] == gate.g_centre[LANE].unit.zero_q[3] && \
       gold.g_centre[LANE].unit.exp_q[3] == gate.g_centre[LANE].unit.exp_q[3] && \
       gold.g_centre[LANE].unit.divisor_q[3] == gate.g_centre[LANE].unit.divisor_q[3])
  `define SAME_SRT(unit, k) \
      (gold.g_centre[LANE].unit.divisor_q[k] == gate.g_centre[LANE].unit.divisor_q[k] && \
       gold.g_centre[LANE].unit.sticky_q[k] == gate.g_centre[LANE].unit.sticky_q[k] && \
       gold.g_centre[LANE].unit.zero_q[k] == gate.g_centre[LANE].unit.zero_q[k] && \
       gold.g_centre[LANE].unit.exp_q[k] == gate.g_centre[LANE].unit.exp_q[k] && \
       gold.g_centre[LANE].unit.rem_sum_q[k] == gate.g_centre[LANE].unit.rem_sum_q[k] && \
       gold.g_centre[LANE].unit.rem_carry_q[k] == gate.g_centre[LANE].unit.rem_carry_q[k] && \
       gold.g_centre[LANE].unit.quot_q[k] == gate.g_centre[LANE].unit.quot_q[k] && \
       gold.g_centre[LANE].unit.quot_minus_q[k] == gate.g_centre[LANE].unit.quot_minus_q[k])
  `define SAME_FED_SRT(unit, k) \
      (`SAME_SRT(unit, k) && \
       gold.g_centre[LANE].unit.feed_q[k] == gate.g_centre[LANE].unit.feed_q[k])
  `define SAME_STAGE_9(unit) \
      (gold.g_centre[LANE].unit.centre_s9_q == gate.g_centre[LANE].unit.centre_s9_q)

  wire [STAGES:2] same_centre;

  assign same_centre[2] = `SAME_STAGE_2(u_centre_s) && `SAME_STAGE_2(u_centre_t);
  assign same_centre[3] = `SAME_STAGE_3(u_centre_s) && `SAME_STAGE_3(u_centre_t);
  assign same_centre[4] = `SAME_FED_SRT(u_centre_s, 4) && `SAME_FED_SRT(u_centre_t, 4);
  assign same_centre[5] = `SAME_FED_SRT(u_centre_s, 5) && `SAME_FED_SRT(u_centre_t, 5);
  assign same_centre[6] = `SAME_FED_SRT(u_centre_s, 6) && `SAME_FED_SRT(u_centre_t, 6);
  assign same_centre[7] = `SAME_FED_SRT(u_centre_s, 7) && `SAME_FED_SRT(u_centre_t, 7);
  assign same_centre[8] = `SAME_SRT(u_centre_s, 8) && `SAME_SRT(u_centre_t, 8);
  assign same_centre[9] = `SAME_STAGE_9(u_centre_s) && `SAME_STAGE_9(u_centre_t);

  genvar index;
  generate
    for (index = 2; index <= STAGES; index = index + 1) begin : g_stage
      wire cube_here = gold.valid_q[index] && gold.cube_q[index];

      always @(*) begin
        if (first) assume (!cube_here || same_centre[index]);
        assert (!cube_here || same_centre[index]);
      end
    end
  endgenerate

  always @(*) begin
    if (first) begin
      assume (same_carries);
      assume (same_delay);
    end
    assert (same_carries);
    assert (same_delay);

    // the output port, with qa_data read only while qa_valid is high
    assert (gold_qa_valid == gate_qa_valid);
    assert (gold_cube_pop == gate_cube_pop);
    assert (!gold_qa_valid || gold_qa_data[QA_U_LSB-1:0] == gate_qa_data[QA_U_LSB-1:0]);
    assert (!gold_qa_valid || gold_qa_data[QA_W-1:QA_REF_LSB] == gate_qa_data[QA_W-1:QA_REF_LSB]);
    assert (!gold_qa_valid ||
            gold_qa_data[QA_U_LSB+LANE*32+:32] == gate_qa_data[QA_U_LSB+LANE*32+:32]);
    assert (!gold_qa_valid ||
            gold_qa_data[QA_V_LSB+LANE*32+:32] == gate_qa_data[QA_V_LSB+LANE*32+:32]);
  end

endmodule
