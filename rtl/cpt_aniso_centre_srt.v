module cpt_aniso_centre_srt (
    rem_sum,
    rem_carry,
    quotient,
    quotient_minus,
    feed,
    divisor,
    next_sum,
    next_carry,
    next_quotient,
    next_quotient_minus
);

  parameter ITERATIONS = 6;

  localparam REM_W = 27;
  localparam QUOT_W = 28;
  localparam EST_W = 4;
  localparam EST_LSB = REM_W - EST_W;

  input [REM_W-1:0] rem_sum;
  input [REM_W-1:0] rem_carry;
  input [QUOT_W-1:0] quotient;
  input [QUOT_W-1:0] quotient_minus;
  input [ITERATIONS-1:0] feed;
  input [REM_W-1:0] divisor;
  output [REM_W-1:0] next_sum;
  output [REM_W-1:0] next_carry;
  output [QUOT_W-1:0] next_quotient;
  output [QUOT_W-1:0] next_quotient_minus;

  // the remainder is kept in carry-save form modulo 8 with 24 fraction bits, and every
  // iteration shifts in one more dividend bit below the divisor
  reg [REM_W-1:0] sum[0:ITERATIONS];
  reg [REM_W-1:0] carry[0:ITERATIONS];
  reg [QUOT_W-1:0] quot[0:ITERATIONS];
  reg [QUOT_W-1:0] quot_minus[0:ITERATIONS];
  reg [REM_W-1:0] twice_sum;
  reg [REM_W-1:0] twice_carry;
  reg [EST_W-1:0] estimate;
  reg digit_plus;
  reg digit_zero;
  reg [REM_W-1:0] operand;
  integer step;

  always @(*) begin
    sum[0] = rem_sum;
    carry[0] = rem_carry;
    quot[0] = quotient;
    quot_minus[0] = quotient_minus;
    for (step = 0; step < ITERATIONS; step = step + 1) begin
      twice_sum = {sum[step][REM_W-2:0], feed[ITERATIONS-1-step]};
      twice_carry = {carry[step][REM_W-2:0], 1'b0};

      // digit selection from the top three integer bits and one fraction bit
      estimate = twice_sum[EST_LSB+:EST_W] + twice_carry[EST_LSB+:EST_W];
      digit_plus = !estimate[EST_W-1];
      digit_zero = (estimate == {EST_W{1'b1}});

      // subtract the divisor for +1, add it for -1
      if (digit_plus) begin
        operand = ~divisor;
      end else if (digit_zero) begin
        operand = {REM_W{1'b0}};
      end else begin
        operand = divisor;
      end

      sum[step+1] = twice_sum ^ twice_carry ^ operand;
      carry[step+1] = {
        (twice_sum[REM_W-2:0] & twice_carry[REM_W-2:0]) |
        (twice_sum[REM_W-2:0] & operand[REM_W-2:0]) |
        (twice_carry[REM_W-2:0] & operand[REM_W-2:0]),
        digit_plus
      };

      // on-the-fly conversion, quot_minus is quot less one unit in the last place
      if (digit_plus) begin
        quot[step+1] = {quot[step][QUOT_W-2:0], 1'b1};
        quot_minus[step+1] = {quot[step][QUOT_W-2:0], 1'b0};
      end else if (digit_zero) begin
        quot[step+1] = {quot[step][QUOT_W-2:0], 1'b0};
        quot_minus[step+1] = {quot_minus[step][QUOT_W-2:0], 1'b1};
      end else begin
        quot[step+1] = {quot_minus[step][QUOT_W-2:0], 1'b1};
        quot_minus[step+1] = {quot_minus[step][QUOT_W-2:0], 1'b0};
      end
    end
  end

  assign next_sum = sum[ITERATIONS];
  assign next_carry = carry[ITERATIONS];
  assign next_quotient = quot[ITERATIONS];
  assign next_quotient_minus = quot_minus[ITERATIONS];

endmodule
