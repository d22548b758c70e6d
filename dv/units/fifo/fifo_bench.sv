module fifo_bench (
    clk,
    rst_n,
    ret_push,
    ret_push_data,
    ret_pop,
    ret_out_valid,
    ret_out_data,
    ret_full,
    ret_count,
    slice_push,
    slice_push_data,
    slice_pop,
    slice_out_valid,
    slice_out_data,
    slice_full,
    slice_count,
    request_push,
    request_push_data,
    request_pop,
    request_out_valid,
    request_out_data,
    request_full,
    request_count,
    pending_push,
    pending_push_data,
    pending_pop,
    pending_out_valid,
    pending_out_data,
    pending_full,
    pending_count
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam SLICES = 3;
  localparam SLICE_W = (PD_W + SLICES - 1) / SLICES;
  localparam SHALLOW_CNT_W = $clog2(CPT_RETQ_DEPTH + 3);
  localparam DEEP_CNT_W = $clog2(CPT_PEND_DEPTH + 3);
  localparam REQUEST_CNT_W = $clog2(CPT_RQ_DEPTH + 3);

  input clk;
  input rst_n;

  // return queue shape, one cpt_fifo_ram
  input ret_push;
  input [RS_W-1:0] ret_push_data;
  input ret_pop;
  output ret_out_valid;
  output [RS_W-1:0] ret_out_data;
  output ret_full;
  output [SHALLOW_CNT_W-1:0] ret_count;

  // one pending queue slice, one cpt_fifo_ram
  input slice_push;
  input [SLICE_W-1:0] slice_push_data;
  input slice_pop;
  output slice_out_valid;
  output [SLICE_W-1:0] slice_out_data;
  output slice_full;
  output [DEEP_CNT_W-1:0] slice_count;

  // request queue shape, three slices
  input request_push;
  input [QR_W-1:0] request_push_data;
  input request_pop;
  output request_out_valid;
  output [QR_W-1:0] request_out_data;
  output request_full;
  output [REQUEST_CNT_W-1:0] request_count;

  // pending queue shape, three slices
  input pending_push;
  input [PD_W-1:0] pending_push_data;
  input pending_pop;
  output pending_out_valid;
  output [PD_W-1:0] pending_out_data;
  output pending_full;
  output [DEEP_CNT_W-1:0] pending_count;

  cpt_fifo_ram #(
      .DEPTH(CPT_RETQ_DEPTH),
      .WIDTH(RS_W)
  ) u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .push(ret_push),
      .push_data(ret_push_data),
      .pop(ret_pop),
      .out_valid(ret_out_valid),
      .out_data(ret_out_data),
      .full(ret_full),
      .count(ret_count)
  );

  cpt_fifo_ram #(
      .DEPTH(CPT_PEND_DEPTH),
      .WIDTH(SLICE_W)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .push(slice_push),
      .push_data(slice_push_data),
      .pop(slice_pop),
      .out_valid(slice_out_valid),
      .out_data(slice_out_data),
      .full(slice_full),
      .count(slice_count)
  );

  cpt_fifo_sliced #(
      .DEPTH (CPT_RQ_DEPTH),
      .WIDTH (QR_W),
      .SLICES(SLICES)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .push(request_push),
      .push_data(request_push_data),
      .pop(request_pop),
      .out_valid(request_out_valid),
      .out_data(request_out_data),
      .full(request_full),
      .count(request_count)
  );

  cpt_fifo_sliced #(
      .DEPTH (CPT_PEND_DEPTH),
      .WIDTH (PD_W),
      .SLICES(SLICES)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .push(pending_push),
      .push_data(pending_push_data),
      .pop(pending_pop),
      .out_valid(pending_out_valid),
      .out_data(pending_out_data),
      .full(pending_full),
      .count(pending_count)
  );

endmodule
