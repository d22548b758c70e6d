module cpt_aniso_centre_chk (
    clk,
    stage_load,
    coord_magnitude,
    major,
    rem_sum_s8,
    rem_carry_s8,
    divisor_s8,
    centre
);

  input logic clk;
  input logic [9:2] stage_load;
  input logic [30:0] coord_magnitude;
  input logic [31:0] major;
  input logic [26:0] rem_sum_s8;
  input logic [26:0] rem_carry_s8;
  input logic [22:0] divisor_s8;
  input logic [31:0] centre;

  localparam logic [31:0] SINGLE_ONE = 32'h3f800000;

  default clocking cb @(posedge clk);
  endclocking

  // operands that meet the cube record rules, tracked down the stages
  // the divider has no reset, so the tracking starts cleared by an initial block
  logic [9:2] lawful;

  initial lawful = '0;

  wire operands_lawful = !major[31] && (major[30:23] != 8'd0) && (major[30:23] != 8'd255) &&
      (coord_magnitude <= major[30:0]);

  always @(posedge clk) begin
    if (stage_load[2]) begin
      lawful[2] <= operands_lawful;
    end
    for (int stage = 3; stage <= 9; stage++) begin
      if (stage_load[stage]) begin
        lawful[stage] <= lawful[stage-1];
      end
    end
  end

  // the SRT remainder stays in [-d, d) with d = A / 2 scaled to [1/2, 1)
  wire signed [26:0] remainder = rem_sum_s8 + rem_carry_s8;
  wire signed [26:0] divisor = {4'b0001, divisor_s8};

  a_remainder_bound :
  assert property (lawful[8] |-> remainder >= -divisor && remainder < divisor);

  // both face coordinates lie in [0, 1]
  a_centre_range :
  assert property (lawful[9] |-> centre <= SINGLE_ONE);

  c_centre_zero :
  cover property (lawful[9] && centre == 0);
  c_centre_one :
  cover property (lawful[9] && centre == SINGLE_ONE);

endmodule

bind cpt_aniso_centre cpt_aniso_centre_chk u_chk (
    .clk(clk),
    .stage_load(stage_load),
    .coord_magnitude(coord[30:0]),
    .major(major),
    .rem_sum_s8(rem_sum_q[8]),
    .rem_carry_s8(rem_carry_q[8]),
    .divisor_s8(divisor_q[8]),
    .centre(centre)
);
