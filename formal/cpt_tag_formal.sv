module cpt_tag_formal (
    clk,
    rst_n,
    ps_valid,
    ps_data,
    pd_credit,
    rel_valid,
    rel_setway,
    fr_ready,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
    inv_texel,
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam CREDITS = CPT_PEND_DEPTH;
  localparam HELD_W = 2;
  localparam OUT_W = 8;
  localparam ENTRY_W = CPT_SLOT_W + 3;

  input clk;
  input rst_n;
  input ps_valid;
  input [PS_W-1:0] ps_data;
  input pd_credit;
  input [CPT_PASS_LINES-1:0] rel_valid;
  input [CPT_PASS_LINES*CPT_SETWAY_W-1:0] rel_setway;
  input fr_ready;
  input fb_valid;
  input [CPT_AXI_ID_W-1:0] fb_id;
  input [CPT_AXI_DATA_W-1:0] fb_data;
  input fb_err;
  input fb_last;
  input inv_texel;
  input pick;

  wire ps_ready;
  wire pd_valid;
  wire [PD_W-1:0] pd_data;
  wire [CPT_LINES-1:0] line_pend;
  wire [CPT_LINES-1:0] line_err;
  wire fr_valid;
  wire [CPT_TRK_W-1:0] fr_id;
  wire [CPT_LINE_ADDR_W-1:0] fr_line;
  wire fw_valid;
  wire [CPT_TBANK_W-1:0] fw_tbank;
  wire [CPT_SETWAY_W-1:0] fw_setway;
  wire fw_beat;
  wire [CPT_ECLASS_W-1:0] fw_eclass;
  wire [CPT_AXI_DATA_W-1:0] fw_data;
  wire err_fill;

  cpt_tag u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ps_valid(ps_valid),
      .ps_data(ps_data),
      .ps_ready(ps_ready),
      .pd_valid(pd_valid),
      .pd_data(pd_data),
      .pd_credit(pd_credit),
      .line_pend(line_pend),
      .line_err(line_err),
      .rel_valid(rel_valid),
      .rel_setway(rel_setway),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_id(fr_id),
      .fr_line(fr_line),
      .fb_valid(fb_valid),
      .fb_id(fb_id),
      .fb_data(fb_data),
      .fb_err(fb_err),
      .fb_last(fb_last),
      .fw_valid(fw_valid),
      .fw_tbank(fw_tbank),
      .fw_setway(fw_setway),
      .fw_beat(fw_beat),
      .fw_eclass(fw_eclass),
      .fw_data(fw_data),
      .inv_texel(inv_texel),
      .err_fill(err_fill)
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

  // cpt_data returns a pending queue credit only for a pass that it holds
  reg [OUT_W-1:0] pending_q;
  always @(*) begin
    if (rst_n && pd_credit) begin
      assume (pending_q != {OUT_W{1'b0}});
    end
  end

  // passes taken on ps and not yet sent on pd
  reg [HELD_W-1:0] held_q;
  reg settled_q;
  wire accept = ps_valid && ps_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {OUT_W{1'b0}};
      held_q <= {HELD_W{1'b0}};
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      pending_q <= pending_q + pd_valid - pd_credit;
      held_q <= held_q + accept - pd_valid;
    end
  end

  // one tracked pass, picked at any accept, with the passes ahead of it
  reg track_in_q;
  reg track_done_q;
  reg [ENTRY_W-1:0] track_entry_q;
  reg [HELD_W-1:0] track_ahead_q;

  wire track_take = accept && pick && !track_in_q && !track_done_q;
  wire track_out = pd_valid && track_in_q && (track_ahead_q == {HELD_W{1'b0}});
  wire [ENTRY_W-1:0] ps_entry = {
    ps_data[PS_QLAST_BIT], ps_data[PS_QFIRST_BIT], ps_data[PS_ERR_BIT], ps_data[PS_SLOT_LSB+:CPT_SLOT_W]
  };
  wire [ENTRY_W-1:0] pd_entry = {
    pd_data[PD_QLAST_BIT], pd_data[PD_QFIRST_BIT], pd_data[PD_ERR_BIT], pd_data[PD_SLOT_LSB+:CPT_SLOT_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_ahead_q <= {HELD_W{1'b0}};
    end else begin
      if (track_take) begin
        track_in_q <= 1'b1;
        track_ahead_q <= held_q - pd_valid;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (pd_valid && track_in_q) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (track_take) begin
      track_entry_q <= ps_entry;
    end
  end

  // the tracked pass at the lookup stage with every line held, hit or allocated
  wire track_waiting = track_in_q && (pd_valid ? (track_ahead_q == 2'd1) :
      (track_ahead_q == {HELD_W{1'b0}}));
  wire credit_held = (pending_q + pd_valid) < CREDITS;
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= track_waiting && u_dut.tag_all_held_s1 && credit_held;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // passes leave in the order they were taken, each once, with their slot and flags
      assert (!pd_valid || (held_q != {HELD_W{1'b0}}));
      if (track_out) begin
        assert (pd_entry == track_entry_q);
      end

      // at most 192 passes in the pending queue
      assert (pending_q <= CREDITS);

      // ps_ready is high while the input buffer has room, from the first edge after reset
      assert (!ps_ready || ((held_q - pd_valid) != 2'd2));
      if (settled_q) begin
        assert (ps_ready == ((held_q - pd_valid) != 2'd2));
      end

      // progress: the lookup pass leaves in the first cycle in which every line it needs is
      // held and a pending queue credit is free, and is on pd in the next
      if (ready_q) begin
        assert (track_out);
      end
      if (track_out) begin
        assert (ready_q);
      end

      cover (track_out && (track_ahead_q == 0) && (held_q == 2'd2));
    end
  end

`ifdef TAG_INDUCTION
  // induction invariants: the model against the two-entry input buffer, its pointers and the
  // pending queue credits
  localparam ENTRIES = CPT_PASS_LINES;
  wire [1:0] buf_count = u_dut.tag_buf_count_q;
  wire buf_rd = u_dut.tag_buf_rd_q;
  wire [HELD_W-1:0] track_place = track_ahead_q - pd_valid;
  wire track_slot = buf_rd ^ track_place[0];
  wire [PS_W-1:0] track_pass = track_slot ? u_dut.tag_buf1_pass_q : u_dut.tag_buf0_pass_q;
  wire [ENTRY_W-1:0] track_stored = {
    track_pass[PS_QLAST_BIT], track_pass[PS_QFIRST_BIT], track_pass[PS_ERR_BIT],
    track_pass[PS_SLOT_LSB+:CPT_SLOT_W]
  };

  always @(*) begin
    if (rst_n) begin
      assert ({1'b0, u_dut.tag_credit_q} + {1'b0, pending_q} + pd_valid == CREDITS);
      assert (held_q == buf_count + pd_valid);
      assert (buf_count <= 2'd2);
      assert (u_dut.tag_buf_wr_q == (buf_rd ^ buf_count[0]));
      assert (u_dut.tag_buf_rd_entry_q == {ENTRIES{buf_rd}});
      assert (settled_q || (!ps_ready && (held_q == {HELD_W{1'b0}}) && !track_in_q));
      assert (!ready_q || (pd_valid && track_in_q && (track_ahead_q == {HELD_W{1'b0}})));
      if (track_in_q) begin
        assert (track_ahead_q < held_q);
        if (!(pd_valid && (track_ahead_q == {HELD_W{1'b0}}))) begin
          assert (track_place < buf_count);
          assert (track_stored == track_entry_q);
        end
      end
    end
  end
`endif

endmodule
