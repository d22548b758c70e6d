module cpt_fifo_sliced #(
    parameter DEPTH  = 16,
    parameter WIDTH  = 64,
    parameter SLICES = 2
) (
    input clk,
    input rst_n,
    input push,
    input [WIDTH-1:0] push_data,
    input pop,
    output out_valid,
    output [WIDTH-1:0] out_data,
    output full,
    output [$clog2(DEPTH+3)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 3);
  localparam SLICE_W = (WIDTH + SLICES - 1) / SLICES;

  // every slice keeps its own pointers, counts and enables, so that one control flop or gate
  // drives the pins of one slice's macros only. the slices see the same push and pop, so they
  // stay in step, and slice 0 speaks for all of them
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLICES-1:0] slice_valid;
  wire [SLICES-1:0] slice_full;
  wire [SLICES*CNT_W-1:0] slice_count;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      localparam LSB = s * SLICE_W;
      localparam W = (s == SLICES - 1) ? WIDTH - LSB : SLICE_W;

      cpt_fifo_ram #(
          .DEPTH(DEPTH),
          .WIDTH(W)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .push(push),
          .push_data(push_data[LSB+:W]),
          .pop(pop),
          .out_valid(slice_valid[s]),
          .out_data(out_data[LSB+:W]),
          .full(slice_full[s]),
          .count(slice_count[s*CNT_W+:CNT_W])
      );
    end
  endgenerate

  assign out_valid = slice_valid[0];
  assign full = slice_full[0];
  assign count = slice_count[0+:CNT_W];

endmodule
