module cpt_fifo_sliced_chk #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned SLICES = 2
) (
    clk,
    rst_n,
    slice_valid,
    slice_full,
    slice_count
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 3);

  input logic clk;
  input logic rst_n;
  input logic [SLICES-1:0] slice_valid;
  input logic [SLICES-1:0] slice_full;
  input logic [SLICES*CNT_W-1:0] slice_count;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  // every slice holds the same entries as slice 0
  function automatic logic slices_agree(input logic [SLICES-1:0] valid,
                                        input logic [SLICES-1:0] full,
                                        input logic [SLICES*CNT_W-1:0] count);
    logic ok = 1'b1;
    for (int s = 1; s < SLICES; s++) begin
      if (valid[s] != valid[0] || full[s] != full[0] ||
          count[s*CNT_W+:CNT_W] != count[0+:CNT_W]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_slices_in_step :
  assert property (slices_agree(slice_valid, slice_full, slice_count))
  else $error("cpt_fifo_sliced: slices disagree on their entries");

endmodule

bind cpt_fifo_sliced cpt_fifo_sliced_chk #(
    .DEPTH (DEPTH),
    .SLICES(SLICES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slice_valid(slice_valid),
    .slice_full(slice_full),
    .slice_count(slice_count)
);
