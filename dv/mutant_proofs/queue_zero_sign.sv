module queue_zero_sign (
    clk,
    rst_n,
    push,
    push_data,
    push_flip,
    pop
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam WORDS = 6 * CPT_LANES;
  localparam SLICES = 3;
  localparam SLICE_W = (QR_W + SLICES - 1) / SLICES;
  localparam COUNT_W = $clog2(CPT_RQ_DEPTH + 3);

  input clk;
  input rst_n;
  input push;
  input [QR_W-1:0] push_data;
  input [WORDS-1:0] push_flip;
  input pop;

  // the sign of a derivative word that is an exact zero, either way in the second copy
  function automatic [QR_W-1:0] flip_zero_signs;
    input [QR_W-1:0] record;
    input [WORDS-1:0] flip;
    integer word;
    begin
      flip_zero_signs = record;
      for (word = 0; word < WORDS; word = word + 1) begin
        if (record[QR_DUDX_LSB+word*32+:31] == 31'd0) begin
          flip_zero_signs[QR_DUDX_LSB+word*32+31] = record[QR_DUDX_LSB+word*32+31] ^ flip[word];
        end
      end
    end
  endfunction

  // the two records agree except in the sign of a derivative word that is zero in both
  function automatic zero_sign_only;
    input [QR_W-1:0] first;
    input [QR_W-1:0] second;
    reg [QR_W-1:0] difference;
    integer word;
    begin
      difference = first ^ second;
      for (word = 0; word < WORDS; word = word + 1) begin
        if (first[QR_DUDX_LSB+word*32+:31] == 31'd0) begin
          difference[QR_DUDX_LSB+word*32+31] = 1'b0;
        end
      end
      zero_sign_only = (difference == {QR_W{1'b0}});
    end
  endfunction

  wire gold_valid;
  wire [QR_W-1:0] gold_data;
  wire gold_full;
  wire [COUNT_W-1:0] gold_count;
  wire gate_valid;
  wire [QR_W-1:0] gate_data;
  wire gate_full;
  wire [COUNT_W-1:0] gate_count;

  // the request queue of cpt_desc, with the records of the original and the mutated cpt_req
  cpt_fifo_sliced #(
      .DEPTH (CPT_RQ_DEPTH),
      .WIDTH (QR_W),
      .SLICES(SLICES)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .out_valid(gold_valid),
      .out_data(gold_data),
      .full(gold_full),
      .count(gold_count)
  );

  cpt_fifo_sliced #(
      .DEPTH (CPT_RQ_DEPTH),
      .WIDTH (QR_W),
      .SLICES(SLICES)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(flip_zero_signs(push_data, push_flip)),
      .pop(pop),
      .out_valid(gate_valid),
      .out_data(gate_data),
      .full(gate_full),
      .count(gate_count)
  );

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // the macro read data are cut in the script: the two copies write every word pair at one
  // address in every slice, from write registers that differ only as a pushed pair may, so
  // any pair they read back differs only in the same way. the forward register stays in the
  // proof and is held to that rule as state
  wire [QR_W-1:0] gold_read = {
    gold.g_slice[2].u_fifo.u_ram.rd_data,
    gold.g_slice[1].u_fifo.u_ram.rd_data,
    gold.g_slice[0].u_fifo.u_ram.rd_data
  };
  wire [QR_W-1:0] gate_read = {
    gate.g_slice[2].u_fifo.u_ram.rd_data,
    gate.g_slice[1].u_fifo.u_ram.rd_data,
    gate.g_slice[0].u_fifo.u_ram.rd_data
  };
  wire [QR_W-1:0] gold_head_a = {
    gold.g_slice[2].u_fifo.head_a_q, gold.g_slice[1].u_fifo.head_a_q, gold.g_slice[0].u_fifo.head_a_q
  };
  wire [QR_W-1:0] gate_head_a = {
    gate.g_slice[2].u_fifo.head_a_q, gate.g_slice[1].u_fifo.head_a_q, gate.g_slice[0].u_fifo.head_a_q
  };
  wire [QR_W-1:0] gold_head_b = {
    gold.g_slice[2].u_fifo.head_b_q, gold.g_slice[1].u_fifo.head_b_q, gold.g_slice[0].u_fifo.head_b_q
  };
  wire [QR_W-1:0] gate_head_b = {
    gate.g_slice[2].u_fifo.head_b_q, gate.g_slice[1].u_fifo.head_b_q, gate.g_slice[0].u_fifo.head_b_q
  };
  wire [QR_W-1:0] gold_write = {
    gold.g_slice[2].u_fifo.wr_data_q, gold.g_slice[1].u_fifo.wr_data_q, gold.g_slice[0].u_fifo.wr_data_q
  };
  wire [QR_W-1:0] gate_write = {
    gate.g_slice[2].u_fifo.wr_data_q, gate.g_slice[1].u_fifo.wr_data_q, gate.g_slice[0].u_fifo.wr_data_q
  };
  wire [QR_W-1:0] gold_forward = {
    gold.g_slice[2].u_fifo.fwd_data_q, gold.g_slice[1].u_fifo.fwd_data_q, gold.g_slice[0].u_fifo.fwd_data_q
  };
  wire [QR_W-1:0] gate_forward = {
    gate.g_slice[2].u_fifo.fwd_data_q, gate.g_slice[1].u_fifo.fwd_data_q, gate.g_slice[0].u_fifo.fwd_data_q
  };

  always @(*) begin
    assume (zero_sign_only(gold_read, gate_read));
    if (first) begin
      assume (zero_sign_only(gold_head_a, gate_head_a));
      assume (zero_sign_only(gold_head_b, gate_head_b));
      assume (zero_sign_only(gold_write, gate_write));
      assume (zero_sign_only(gold_forward, gate_forward));
    end
    assert (zero_sign_only(gold_head_a, gate_head_a));
    assert (zero_sign_only(gold_head_b, gate_head_b));
    assert (zero_sign_only(gold_write, gate_write));
    assert (zero_sign_only(gold_forward, gate_forward));
  end

  // every slice in step with slice 0 of the original
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      `define SAME_SLICE(copy) \
          copy.g_slice[slice].u_fifo.wr_ptr_q == gold.g_slice[0].u_fifo.wr_ptr_q && \
          copy.g_slice[slice].u_fifo.rd_ptr_q == gold.g_slice[0].u_fifo.rd_ptr_q && \
          copy.g_slice[slice].u_fifo.ram_count_q == gold.g_slice[0].u_fifo.ram_count_q && \
          copy.g_slice[slice].u_fifo.rd_pending_q == gold.g_slice[0].u_fifo.rd_pending_q && \
          copy.g_slice[slice].u_fifo.head_count_q == gold.g_slice[0].u_fifo.head_count_q && \
          copy.g_slice[slice].u_fifo.wr_en_q == gold.g_slice[0].u_fifo.wr_en_q && \
          copy.g_slice[slice].u_fifo.wr_addr_q == gold.g_slice[0].u_fifo.wr_addr_q && \
          copy.g_slice[slice].u_fifo.fwd_sel_q == gold.g_slice[0].u_fifo.fwd_sel_q && \
          copy.g_slice[slice].u_fifo.rd_en_q == gold.g_slice[0].u_fifo.rd_en_q
      wire in_step = `SAME_SLICE(gold) && `SAME_SLICE(gate);

      always @(*) begin
        if (first) assume (in_step);
        assert (in_step);
      end
    end
  endgenerate

  // what cpt_desc reads from the queue
  always @(*) begin
    assert (gold_valid == gate_valid);
    assert (gold_full == gate_full);
    assert (gold_count == gate_count);
    assert (zero_sign_only(gold_data, gate_data));
  end

endmodule
