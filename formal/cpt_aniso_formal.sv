module cpt_aniso_formal (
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

  localparam LATENCY = 9;
  localparam ENTRY_W = CPT_SLOT_W + 1;

  input clk;
  input rst_n;
  input qd_valid;
  input [QD_W-1:0] qd_data;
  input [CPT_PARAMS_W-1:0] reg_param;
  input cube_valid;
  input [QC_W-1:0] cube_data;

  wire cube_pop;
  wire qa_valid;
  wire [QA_W-1:0] qa_data;

  cpt_aniso u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .qd_valid(qd_valid),
      .qd_data(qd_data),
      .reg_param(reg_param),
      .cube_valid(cube_valid),
      .cube_data(cube_data),
      .cube_pop(cube_pop),
      .qa_valid(qa_valid),
      .qa_data(qa_data)
  );

  // start in reset
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // quads in flight with their slot and error flag
  reg [LATENCY:1] model_valid_q;
  reg [ENTRY_W-1:0] model_entry_q[1:LATENCY];
  wire [ENTRY_W-1:0] qd_entry = {qd_data[QD_ERR_BIT], qd_data[QD_REQ_LSB+QR_SLOT_LSB+:CPT_SLOT_W]};
  wire [ENTRY_W-1:0] qa_entry = {qa_data[QA_ERR_BIT], qa_data[QA_SLOT_LSB+:CPT_SLOT_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= {LATENCY{1'b0}};
    end else begin
      model_valid_q <= {model_valid_q[LATENCY-1:1], qd_valid};
    end
  end

  always @(posedge clk) begin : model_shift
    integer stage;
    model_entry_q[1] <= qd_entry;
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      model_entry_q[stage] <= model_entry_q[stage-1];
    end
  end

  always @(*) begin
    if (rst_n) begin
      // one quad out for every quad in, exactly nine cycles later, with its slot and error flag
      assert (qa_valid == model_valid_q[LATENCY]);
      if (qa_valid) begin
        assert (qa_entry == model_entry_q[LATENCY]);
      end

      // the cube queue is popped once per quad, in the cycle after it arrives
      assert (cube_pop == model_valid_q[1]);

      cover (qa_valid && model_valid_q[LATENCY-1] && qa_data[QA_ERR_BIT]);
    end
  end

endmodule
