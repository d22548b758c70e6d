module cpt_filt_formal (
    clk,
    rst_n,
    fi_valid,
    fi_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam LATENCY = 5;
  localparam ENTRY_W = CPT_SLOT_W + 1;

  input clk;
  input rst_n;
  input fi_valid;
  input [FI_W-1:0] fi_data;

  wire rs_valid;
  wire [RS_W-1:0] rs_data;

  cpt_filt u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fi_valid(fi_valid),
      .fi_data(fi_data),
      .rs_valid(rs_valid),
      .rs_data(rs_data)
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

  // the quad open at the input, and its error flag so far
  reg open_q;
  reg open_err_q;
  wire fi_qlast = fi_data[FI_QLAST_BIT];
  wire quad_err = (open_q && open_err_q) || fi_data[FI_ERR_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_err_q <= 1'b0;
    end else if (fi_valid) begin
      open_q <= !fi_qlast;
      open_err_q <= quad_err;
    end
  end

  // finished quads in flight, from the last probe cycle of each
  reg [LATENCY:1] model_valid_q;
  reg [ENTRY_W-1:0] model_entry_q[1:LATENCY];
  wire [ENTRY_W-1:0] rs_entry = {rs_data[RS_ERR_BIT], rs_data[RS_SLOT_LSB+:CPT_SLOT_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= {LATENCY{1'b0}};
    end else begin
      model_valid_q <= {model_valid_q[LATENCY-1:1], fi_valid && fi_qlast};
    end
  end

  always @(posedge clk) begin : model_shift
    integer stage;
    model_entry_q[1] <= {quad_err, fi_data[FI_SLOT_LSB+:CPT_SLOT_W]};
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      model_entry_q[stage] <= model_entry_q[stage-1];
    end
  end

  always @(*) begin
    if (rst_n) begin
      // one response per quad, five cycles after its last probe cycle, with the slot of that
      // cycle and the error flag of any of its probe cycles
      assert (rs_valid == model_valid_q[LATENCY]);
      if (rs_valid) begin
        assert (rs_entry == model_entry_q[LATENCY]);
      end

      cover (rs_valid && rs_data[RS_ERR_BIT] && model_valid_q[1]);
    end
  end

endmodule
