module cpt_ret_formal (
    clk,
    rst_n,
    alloc,
    rs_valid,
    rs_data,
    resp_ready,
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam USED_W = CPT_SLOT_W + 1;
  localparam HELD_W = $clog2(CPT_RETQ_DEPTH + 2);
  localparam PTR_W = $clog2(CPT_RETQ_DEPTH);
  localparam CNT_W = $clog2(CPT_RETQ_DEPTH + 3);
  localparam ENTRY_W = CPT_SLOT_W + 1;
  localparam POSITIONS = CPT_RETQ_DEPTH + 1;
  localparam [USED_W-1:0] SLOTS = CPT_SLOTS;
  localparam [CPT_SLOT_W-1:0] SLOT_LAST = CPT_SLOTS - 1;
  localparam [HELD_W-1:0] CREDITS = CPT_RETQ_DEPTH;
  localparam TAG_PAD_W = CPT_TAG_W - CPT_SLOT_W;

  input clk;
  input rst_n;
  input alloc;
  input rs_valid;
  input [RS_W-1:0] rs_data;
  input resp_ready;
  input pick;

  wire ret_credit;
  wire resp_valid;
  wire [CPT_RESP_DATA_W-1:0] resp_data;
  wire [CPT_TAG_W-1:0] resp_tag;
  wire resp_error;
  wire [CPT_SLOT_W-1:0] tag_rd_slot;
  wire slot_free;
  reg [CPT_SLOT_W-1:0] head_q;

  // the tag table holds each slot's own number, so resp_tag names the slot
  wire [CPT_TAG_W-1:0] tag_rd_data = {{TAG_PAD_W{1'b0}}, tag_rd_slot};

  cpt_ret u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rs_valid(rs_valid),
      .rs_data(rs_data),
      .ret_credit(ret_credit),
      .resp_valid(resp_valid),
      .resp_ready(resp_ready),
      .resp_data(resp_data),
      .resp_tag(resp_tag),
      .resp_error(resp_error),
      .tag_rd_slot(tag_rd_slot),
      .tag_rd_data(tag_rd_data),
      .slot_free(slot_free),
      .slot_head(head_q)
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

  // slot table of the request side, allocated and freed in order
  reg [CPT_SLOT_W-1:0] alloc_ptr_q;
  reg [CPT_SLOT_W-1:0] finish_ptr_q;
  reg [USED_W-1:0] used_q;
  reg [HELD_W-1:0] held_q;
  reg [HELD_W-1:0] credits_q;

  wire handshake = resp_valid && resp_ready;
  wire alloc_take = alloc && (used_q != SLOTS);
  wire [CPT_SLOT_W-1:0] rs_slot = rs_data[RS_SLOT_LSB+:CPT_SLOT_W];
  wire rs_err = rs_data[RS_ERR_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= {CPT_SLOT_W{1'b0}};
      finish_ptr_q <= {CPT_SLOT_W{1'b0}};
      head_q <= {CPT_SLOT_W{1'b0}};
      used_q <= {USED_W{1'b0}};
      held_q <= {HELD_W{1'b0}};
      credits_q <= CREDITS;
    end else begin
      if (alloc_take) begin
        alloc_ptr_q <= (alloc_ptr_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : alloc_ptr_q + 1'b1;
      end
      if (rs_valid) begin
        finish_ptr_q <= (finish_ptr_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : finish_ptr_q + 1'b1;
      end
      if (slot_free) begin
        head_q <= (head_q == SLOT_LAST) ? {CPT_SLOT_W{1'b0}} : head_q + 1'b1;
      end
      used_q <= used_q + alloc_take - slot_free;
      held_q <= held_q + rs_valid - handshake;
      credits_q <= credits_q - rs_valid + ret_credit;
    end
  end

  // the back end finishes allocated quads in slot order, one return credit each
  always @(*) begin
    if (rst_n && rs_valid) begin
      assume (used_q != {{(USED_W - HELD_W) {1'b0}}, held_q});
      assume (rs_slot == finish_ptr_q);
      assume (credits_q != {HELD_W{1'b0}});
    end
  end

  // one tracked quad, picked at any finish, with the count of quads ahead of it
  reg track_in_q;
  reg track_done_q;
  reg [CPT_SLOT_W-1:0] track_slot_q;
  reg track_err_q;
  reg [HELD_W-1:0] track_ahead_q;
  // cycles with resp_ready high since the tracked quad finished, and the quads still ahead of
  // it after its finish cycle
  reg [HELD_W-1:0] track_ready_q;
  reg [HELD_W-1:0] track_wait_q;
  reg track_next_q;

  wire track_take = rs_valid && pick && !track_in_q && !track_done_q;
  wire track_out = handshake && track_in_q && (track_ahead_q == {HELD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_slot_q <= {CPT_SLOT_W{1'b0}};
      track_err_q <= 1'b0;
      track_ahead_q <= {HELD_W{1'b0}};
      track_ready_q <= {HELD_W{1'b0}};
      track_wait_q <= {HELD_W{1'b0}};
      track_next_q <= 1'b0;
    end else begin
      track_next_q <= track_take && (held_q == handshake);
      if (track_take) begin
        track_ready_q <= {HELD_W{1'b0}};
      end else if (track_in_q && resp_ready && !track_out) begin
        track_ready_q <= track_ready_q + 1'b1;
      end
      if (track_take) begin
        track_in_q <= 1'b1;
        track_slot_q <= rs_slot;
        track_err_q <= rs_err;
        track_ahead_q <= held_q - handshake;
        track_wait_q <= held_q - handshake;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (handshake && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // oldest allocated slot first
      assert (!handshake || (resp_tag == {{TAG_PAD_W{1'b0}}, head_q}));

      // a finished quad is offered until taken, and nothing else is
      assert (resp_valid == (held_q != {HELD_W{1'b0}}));

      // quads leave in finish order, each once, with its own slot and error flag
      if (track_out) begin
        assert (resp_tag == {{TAG_PAD_W{1'b0}}, track_slot_q});
        assert (resp_error == track_err_q);
      end

      // progress: a finished quad leaves by its 16th cycle with resp_ready high
      if (track_in_q) begin
        assert (track_ready_q < CREDITS);
      end

      // latency: the quad leaves in exactly the (k + 1)-th cycle with resp_ready high after
      // its finish cycle, k being the quads still ahead of it, and behind an empty return
      // queue it is offered in the cycle after its finish cycle
      if (track_out) begin
        assert (track_ready_q == track_wait_q);
      end
      if (track_in_q && resp_ready && (track_ready_q == track_wait_q)) begin
        assert (track_out);
      end
      if (track_next_q) begin
        assert (resp_valid && (resp_tag == {{TAG_PAD_W{1'b0}}, track_slot_q}));
      end

      // one release and one credit per response
      assert (slot_free == handshake);
      assert (ret_credit == handshake);

      cover (track_out && track_err_q && (held_q == CREDITS));
      cover (track_next_q && track_out);
      cover (track_out && (track_wait_q == 5'd4));
      cover (handshake && (used_q == {{(USED_W - HELD_W) {1'b0}}, held_q}) && (held_q == CREDITS));
    end
  end

  // induction invariants: the model against the queue as it is stored, oldest first in the
  // output register, the two head flops, the ram read in flight and the ram from its read pointer.
  // the newest ram entry sits in the write register while its enable is set, and a read of the
  // row being written lands in the forward register
  wire fifo_pending = u_dut.u_retq.rd_pending_q;
  wire [1:0] fifo_head_count = u_dut.u_retq.head_count_q;
  wire [CNT_W-1:0] fifo_ram_count = u_dut.u_retq.ram_count_q;
  wire [PTR_W-1:0] fifo_rd_ptr = u_dut.u_retq.rd_ptr_q;
  wire [PTR_W-1:0] fifo_wr_ptr = u_dut.u_retq.wr_ptr_q;
  wire [ENTRY_W-1:0] fifo_head_a = u_dut.u_retq.head_a_q[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] fifo_head_b = u_dut.u_retq.head_b_q[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] fifo_read = u_dut.u_retq.u_ram.g_row[0].g_col[0].g_m32.u_macro.rdata_out[ENTRY_W-1:0];
  wire fifo_row = u_dut.u_retq.u_ram.rd_row_q;
  wire fifo_wr_en = u_dut.u_retq.wr_en_q;
  wire [PTR_W-1:0] fifo_wr_addr = u_dut.u_retq.wr_addr_q;
  wire [ENTRY_W-1:0] fifo_wr_data = u_dut.u_retq.wr_data_q[ENTRY_W-1:0];
  wire fifo_fwd_sel = u_dut.u_retq.fwd_sel_q;
  wire [ENTRY_W-1:0] fifo_fwd_data = u_dut.u_retq.fwd_data_q[ENTRY_W-1:0];
  wire fifo_rd_en = u_dut.u_retq.rd_en_q;
  wire [ENTRY_W-1:0] resp_entry = {u_dut.resp_error_q, u_dut.resp_tag_q[CPT_SLOT_W-1:0]};

  reg [POSITIONS*ENTRY_W-1:0] stored;
  reg [POSITIONS-1:0] stored_valid;

  always @(*) begin : queue_image
    integer i;
    integer r;
    reg [PTR_W-1:0] row;
    for (i = 0; i < POSITIONS; i = i + 1) begin
      r = i - {31'd0, resp_valid};
      row = PTR_W'(fifo_rd_ptr + PTR_W'(r - fifo_head_count - fifo_pending));
      stored_valid[i] = (i < held_q);
      if (resp_valid && (i == 0)) begin
        stored[i*ENTRY_W+:ENTRY_W] = resp_entry;
      end else if (r < fifo_head_count) begin
        stored[i*ENTRY_W+:ENTRY_W] = (r == 0) ? fifo_head_a : fifo_head_b;
      end else if (fifo_pending && (r == fifo_head_count)) begin
        stored[i*ENTRY_W+:ENTRY_W] = fifo_fwd_sel ? fifo_fwd_data : fifo_read;
      end else if (fifo_wr_en && (row == fifo_wr_addr)) begin
        stored[i*ENTRY_W+:ENTRY_W] = fifo_wr_data;
      end else begin
        stored[i*ENTRY_W+:ENTRY_W] = u_dut.u_retq.u_ram.g_row[0].g_col[0].g_m32.u_macro.mem[row][ENTRY_W-1:0];
      end
    end
  end

  function [CPT_SLOT_W-1:0] slot_after;
    input [CPT_SLOT_W-1:0] base;
    input integer step;
    reg [USED_W-1:0] sum;
    begin
      sum = {1'b0, base} + step[USED_W-1:0];
      slot_after = (sum >= SLOTS) ? CPT_SLOT_W'(sum - SLOTS) : sum[CPT_SLOT_W-1:0];
    end
  endfunction

  always @(*) begin : invariants
    integer i;
    if (rst_n) begin
      assert (credits_q + held_q == CREDITS);
      assert (held_q <= CREDITS);
      assert (held_q <= used_q);
      assert (used_q <= SLOTS);
      assert (head_q <= SLOT_LAST);
      assert (finish_ptr_q <= SLOT_LAST);
      assert (alloc_ptr_q <= SLOT_LAST);
      assert (finish_ptr_q == slot_after(head_q, held_q));
      assert (alloc_ptr_q == slot_after(head_q, used_q));
      assert (held_q == resp_valid + fifo_ram_count + fifo_pending + fifo_head_count);
      assert (fifo_head_count <= 2'd2);
      assert (fifo_ram_count <= CPT_RETQ_DEPTH);
      assert (fifo_wr_ptr == PTR_W'(fifo_rd_ptr + fifo_ram_count[PTR_W-1:0]));
      assert (!fifo_pending || !fifo_row);
      assert (fifo_rd_en == (fifo_ram_count != 0));
      assert (!fifo_wr_en || (fifo_ram_count != 0));
      assert (!fifo_wr_en || (fifo_wr_ptr == PTR_W'(fifo_wr_addr + 1'b1)));
      assert ((fifo_head_count != 2'd0) || (fifo_ram_count == 0 && !fifo_pending));
      assert (!track_in_q || (track_ahead_q < held_q));
      assert (!track_in_q || (track_ready_q + track_ahead_q < CREDITS));
      assert (!track_in_q || (track_ready_q + track_ahead_q == track_wait_q));
      assert (!track_next_q || (track_in_q && (track_ahead_q == {HELD_W{1'b0}})));
      assert (!resp_valid || (resp_tag[CPT_TAG_W-1:CPT_SLOT_W] == {TAG_PAD_W{1'b0}}));
      for (i = 0; i < POSITIONS; i = i + 1) begin
        if (stored_valid[i]) begin
          assert (stored[i*ENTRY_W+:CPT_SLOT_W] == slot_after(head_q, i));
        end
        if (track_in_q && (track_ahead_q == i)) begin
          assert (stored[i*ENTRY_W+:ENTRY_W] == {track_err_q, track_slot_q});
        end
      end
    end
  end

endmodule
