module cpt_fmt_formal (
    clk,
    rst_n,
    tx_valid,
    tx_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam LATENCY = 2;
  localparam ENTRY_W = CPT_SLOT_W + 2;

  input clk;
  input rst_n;
  input tx_valid;
  input [TX_W-1:0] tx_data;

  wire fi_valid;
  wire [FI_W-1:0] fi_data;

  cpt_fmt u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(tx_valid),
      .tx_data(tx_data),
      .fi_valid(fi_valid),
      .fi_data(fi_data)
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

  // passes in flight, slot, error and quad-last flag of each
  reg [LATENCY:1] model_valid_q;
  reg [ENTRY_W-1:0] model_entry_q[1:LATENCY];
  wire [ENTRY_W-1:0] tx_entry = {
    tx_data[TX_QLAST_BIT], tx_data[TX_ERR_BIT], tx_data[TX_SLOT_LSB+:CPT_SLOT_W]
  };
  wire [ENTRY_W-1:0] fi_entry = {
    fi_data[FI_QLAST_BIT], fi_data[FI_ERR_BIT], fi_data[FI_SLOT_LSB+:CPT_SLOT_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= {LATENCY{1'b0}};
    end else begin
      model_valid_q <= {model_valid_q[LATENCY-1:1], tx_valid};
    end
  end

  always @(posedge clk) begin : model_shift
    integer stage;
    model_entry_q[1] <= tx_entry;
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      model_entry_q[stage] <= model_entry_q[stage-1];
    end
  end

  always @(*) begin
    if (rst_n) begin
      // one pass out for every pass in, exactly two cycles later, with its own fields
      assert (fi_valid == model_valid_q[LATENCY]);
      if (fi_valid) begin
        assert (fi_entry == model_entry_q[LATENCY]);
      end

      cover (fi_valid && model_valid_q[1] && fi_data[FI_QLAST_BIT] && fi_data[FI_ERR_BIT]);
    end
  end

endmodule
