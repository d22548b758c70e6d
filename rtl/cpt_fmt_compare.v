module cpt_fmt_compare (
    single,
    func,
    value,
    ref_negative,
    ref_nan,
    ref_single,
    ref_half,
    ref_inexact,
    pass
);

  localparam FP32_W = 32;
  localparam KEY_W = 31;
  localparam HALF_KEY_W = 15;
  localparam FUNC_W = 3;
  localparam [FUNC_W-1:0] FUNC_NEVER = 3'd0;
  localparam [FUNC_W-1:0] FUNC_LESS = 3'd1;
  localparam [FUNC_W-1:0] FUNC_EQUAL = 3'd2;
  localparam [FUNC_W-1:0] FUNC_LEQUAL = 3'd3;
  localparam [FUNC_W-1:0] FUNC_GREATER = 3'd4;
  localparam [FUNC_W-1:0] FUNC_NOTEQUAL = 3'd5;
  localparam [FUNC_W-1:0] FUNC_GEQUAL = 3'd6;

  input single;
  input [FUNC_W-1:0] func;
  input [FP32_W-1:0] value;
  input ref_negative;
  input ref_nan;
  input [KEY_W-1:0] ref_single;
  input [HALF_KEY_W-1:0] ref_half;
  input ref_inexact;
  output reg pass;

  // texel magnitude key, fp16 in bits 15:0 unless the format is r32f
  wire value_negative = single ? value[31] : value[15];
  wire value_nan = single ? (value[30:23] == 8'hff) & (value[22:0] != 23'd0) :
      (value[14:10] == 5'h1f) & (value[9:0] != 10'd0);
  wire [KEY_W-1:0] value_key = single ? value[KEY_W-1:0] : {16'd0, value[HALF_KEY_W-1:0]};
  wire [KEY_W-1:0] ref_key = single ? ref_single : {16'd0, ref_half};
  wire inexact = !single & ref_inexact;

  // magnitudes, the truncated fp16 key stands for a value just above it
  wire magnitude_less = ref_key < value_key;
  wire magnitude_equal = (ref_key == value_key) & !inexact;
  wire magnitude_greater = !magnitude_less & !magnitude_equal;
  wire both_zero = (value_key == {KEY_W{1'b0}}) & (ref_key == {KEY_W{1'b0}}) & !inexact;

  // signed order, -0 equal to +0
  wire unordered = ref_nan | value_nan;
  wire equal = both_zero | ((ref_negative == value_negative) & magnitude_equal);
  wire less = !both_zero & (ref_negative != value_negative ? ref_negative :
      ref_negative ? magnitude_greater : magnitude_less);

  always @(*) begin
    case (func)
      FUNC_NEVER: pass = 1'b0;
      FUNC_LESS: pass = !unordered & less;
      FUNC_EQUAL: pass = !unordered & equal;
      FUNC_LEQUAL: pass = !unordered & (less | equal);
      FUNC_GREATER: pass = !unordered & !less & !equal;
      FUNC_NOTEQUAL: pass = unordered | !equal;
      FUNC_GEQUAL: pass = !unordered & !less;
      default: pass = 1'b1;
    endcase
  end

endmodule
