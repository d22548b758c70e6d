module cpt_aniso_step (
    component,
    factor,
    step
);

  localparam FP32_W = 32;
  localparam FACTOR_W = 16;
  localparam PROD_W = 24;
  localparam EXP_W = 10;
  localparam [FP32_W-1:0] QNAN = 32'h7fc00000;
  // the product weighs 2^(exponent - 147), so the result exponent is exponent - 20 + lead
  localparam [EXP_W-1:0] EXP_OFFSET = 10'd20;

  // component carries sign, exponent field, the top 7 fraction bits and a non-zero low fraction
  input [16:0] component;
  input [FACTOR_W-1:0] factor;
  output reg [FP32_W-1:0] step;

  wire comp_sign = component[16];
  wire [7:0] comp_exp = component[15:8];
  wire [6:0] comp_frac = component[7:1];
  wire comp_low = component[0];
  wire [PROD_W-1:0] product = {16'b0, 1'b1, comp_frac} * {8'b0, factor};

  reg [4:0] lead;
  integer bit_index;

  always @(*) begin
    lead = 5'd0;
    for (bit_index = 1; bit_index < PROD_W; bit_index = bit_index + 1) begin
      if (product[bit_index]) begin
        lead = bit_index[4:0];
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [PROD_W-1:0] normalised = product << (5'd23 - lead);
  // verilator lint_on UNUSEDSIGNAL
  wire [EXP_W-1:0] result_exp = {2'b0, comp_exp} + {5'b0, lead} - EXP_OFFSET;
  wire underflow = result_exp[EXP_W-1] || (result_exp == {EXP_W{1'b0}});
  wire overflow = !result_exp[EXP_W-1] && (result_exp >= 10'd255);

  always @(*) begin
    if ((factor == {FACTOR_W{1'b0}}) || (comp_exp == 8'd0)) begin
      step = {FP32_W{1'b0}};
    end else if (comp_exp == 8'hff) begin
      step = ((comp_frac != 7'd0) || comp_low) ? QNAN : {comp_sign, 8'hff, 23'd0};
    end else if (underflow) begin
      step = {FP32_W{1'b0}};
    end else if (overflow) begin
      step = {comp_sign, 8'hff, 23'd0};
    end else begin
      step = {comp_sign, result_exp[7:0], normalised[22:0]};
    end
  end

endmodule
