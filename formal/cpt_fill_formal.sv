module cpt_fill_formal (
    clk,
    rst_n,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    dr_valid,
    dr_addr,
    dr_kind,
    al_valid,
    al_row,
    al_line,
    al_eclass,
    track_pick,
    track_row_pick
);

  `include "cpt_defs.vh"

  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  localparam ROW_W = CPT_TBANK_W + CPT_SETWAY_W;
    localparam IDS = 1 << CPT_AXI_ID_W;
  localparam BEATS_W = 2;
  localparam [CPT_AXI_ID_W-1:0] FILL_IDS = CPT_TRACKERS;

  input clk;
  input rst_n;
  input m_axi_arready;
  input [CPT_AXI_ID_W-1:0] m_axi_rid;
  input [CPT_AXI_DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  input dr_valid;
  input [CPT_AXI_ADDR_W-1:0] dr_addr;
  input dr_kind;
  input [SLOTS-1:0] al_valid;
  input [SLOTS*ROW_W-1:0] al_row;
  input [SLOTS*CPT_LINE_ADDR_W-1:0] al_line;
  input [CPT_ECLASS_W-1:0] al_eclass;
  input [CPT_AXI_ID_W-1:0] track_pick;
  input [CPT_TBANK_W+CPT_SETWAY_W-1:0] track_row_pick;

  // axi read master and fill trackers, joined as in cpt_top
  wire [CPT_AXI_ID_W-1:0] m_axi_arid;
  wire [CPT_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire dr_ready;
  wire dd_valid;
  wire fr_valid;
  wire fr_ready;
  wire [CPT_TRK_W-1:0] fr_id;
  wire [CPT_LINE_ADDR_W-1:0] fr_line;
  wire fb_valid;
  wire [CPT_AXI_ID_W-1:0] fb_id;
  wire [CPT_AXI_DATA_W-1:0] fb_data;
  wire fb_err;
  wire fb_last;
  wire [SLOTS-1:0] trk_free;
  wire fw_valid;
  wire [CPT_TBANK_W-1:0] fw_tbank;
  wire [CPT_SETWAY_W-1:0] fw_setway;
  wire fw_beat;
  wire [CPT_AXI_DATA_W-1:0] fw_data;
  wire cmp_valid;
  wire [ROW_W-1:0] cmp_row;
  wire cmp_err;

  cpt_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .dr_valid(dr_valid),
      .dr_ready(dr_ready),
      .dr_addr(dr_addr),
      .dr_kind(dr_kind),
      .dr_slot({CPT_DESC_SLOT_W{1'b0}}),
      .dd_valid(dd_valid),
      .dd_kind(),
      .dd_slot(),
      .dd_data(),
      .dd_last(),
      .dd_err(),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_id(fr_id),
      .fr_line(fr_line),
      .fb_valid(fb_valid),
      .fb_id(fb_id),
      .fb_data(fb_data),
      .fb_err(fb_err),
      .fb_last(fb_last),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr({CPT_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata({CPT_APB_DATA_W{1'b0}}),
      .s_apb_pstrb(4'd0),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(),
      .s_apb_pready(),
      .s_apb_pslverr(),
      .reg_tex_base(),
      .reg_smp_base(),
      .inv_tex(),
      .inv_smp(),
      .inv_texel(),
      .reg_param(),
      .slots_used({CPT_SLOT_COUNT_W{1'b0}}),
      .err_tex_read(1'b0),
      .err_smp_read(1'b0),
      .err_tex_bad(1'b0),
      .err_smp_bad(1'b0),
      .err_fill(1'b0)
  );

  cpt_tag_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .al_valid(al_valid),
      .al_row(al_row),
      .al_line(al_line),
      .al_eclass(al_eclass),
      .trk_free(trk_free),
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
      .fw_eclass(),
      .fw_data(fw_data),
      .cmp_valid(cmp_valid),
      .cmp_row(cmp_row),
      .cmp_err(cmp_err),
      .err_fill()
  );
  // verilator lint_on PINCONNECTEMPTY

  // start in reset, and pick the tracked fill id and row once
  reg started_q = 1'b0;
  reg [CPT_AXI_ID_W-1:0] track_id;
  reg [CPT_TBANK_W+CPT_SETWAY_W-1:0] track_row;
  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      track_id  <= track_pick;
      track_row <= track_row_pick;
    end
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (track_pick < FILL_IDS);
    end
  end

  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire r_handshake = m_axi_rvalid && m_axi_rready;
  wire [ROW_W-1:0] fw_row = {fw_tbank, fw_setway};

  // memory: beats only for outstanding ids, arlen + 1 of them, in any order across ids
  reg [IDS-1:0] mem_busy_q;
  reg [IDS*BEATS_W-1:0] mem_left_q;

  wire [BEATS_W-1:0] r_left = mem_left_q[m_axi_rid*BEATS_W+:BEATS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_busy_q <= {IDS{1'b0}};
      mem_left_q <= {IDS * BEATS_W{1'b0}};
    end else begin
      if (r_handshake) begin
        mem_left_q[m_axi_rid*BEATS_W+:BEATS_W] <= r_left - 1'b1;
        if (m_axi_rlast) begin
          mem_busy_q[m_axi_rid] <= 1'b0;
        end
      end
      if (ar_handshake) begin
        mem_busy_q[m_axi_arid] <= 1'b1;
        mem_left_q[m_axi_arid*BEATS_W+:BEATS_W] <= m_axi_arlen[BEATS_W-1:0] + 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n && m_axi_rvalid) begin
      assume (m_axi_rready);
      assume (mem_busy_q[m_axi_rid]);
      assume (m_axi_rlast == (r_left == 2'd1));
    end
  end

  // descriptor fetcher holds its request until taken
  reg dr_wait_q;
  reg [CPT_AXI_ADDR_W-1:0] dr_addr_q;
  reg dr_kind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_wait_q <= 1'b0;
      dr_addr_q <= {CPT_AXI_ADDR_W{1'b0}};
      dr_kind_q <= 1'b0;
    end else begin
      dr_wait_q <= dr_valid && !dr_ready;
      dr_addr_q <= dr_addr;
      dr_kind_q <= dr_kind;
    end
  end

  always @(*) begin
    if (rst_n && dr_wait_q) begin
      assume (dr_valid && (dr_addr == dr_addr_q) && (dr_kind == dr_kind_q));
    end
  end

  // tag side: a way with a fill pending is never allocated again, tracked for one row
  reg row_pend_q;

  wire [SLOTS-1:0] al_track_row;
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign al_track_row[g] = al_valid[g] && (al_row[g*ROW_W+:ROW_W] == track_row);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pend_q <= 1'b0;
    end else begin
      if (cmp_valid && (cmp_row == track_row)) begin
        row_pend_q <= 1'b0;
      end
      if (|al_track_row) begin
        row_pend_q <= 1'b1;
      end
    end
  end

  always @(*) begin : tag_side
    integer k;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (rst_n && al_valid[k]) begin
        assume (trk_free[k]);
      end
      // cpt_tag ranks its offers from 0 up, so the allocations of a cycle are a prefix
      if (rst_n && (k > 0) && al_valid[k]) begin
        assume (al_valid[k-1]);
      end
    end
    if (rst_n && (|al_track_row)) begin
      assume (!row_pend_q);
      assume ((al_track_row & (al_track_row - 1'b1)) == {SLOTS{1'b0}});
    end
  end

  // every fill beat of the last cycle
  reg beat_fill_q;
  reg fb_any_q;
  reg fb_any_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_fill_q <= 1'b0;
      fb_any_q <= 1'b0;
      fb_any_last_q <= 1'b0;
    end else begin
      beat_fill_q <= r_handshake && (m_axi_rid < FILL_IDS);
      fb_any_q <= fb_valid;
      fb_any_last_q <= fb_valid && fb_last;
    end
  end

  // one tracked fill id, from its ar to its completion, and the row its first beat wrote
  reg track_open_q;
  reg track_placed_q;
  reg [ROW_W-1:0] track_fill_row_q;
  reg track_err_q;
  reg beat_track_q;
  reg [CPT_AXI_DATA_W-1:0] beat_data_q;
  reg beat_err_q;
  reg beat_last_q;
  reg fb_track_q;
  reg [CPT_AXI_DATA_W-1:0] fb_data_q;
  reg fb_last_q;
  reg fb_err_q;

  wire fb_track = fb_valid && (fb_id == track_id);
  wire cmp_track = cmp_valid && fb_track_q && fb_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_open_q <= 1'b0;
      track_placed_q <= 1'b0;
      track_fill_row_q <= {ROW_W{1'b0}};
      track_err_q <= 1'b0;
      beat_track_q <= 1'b0;
      beat_err_q <= 1'b0;
      beat_last_q <= 1'b0;
      fb_track_q <= 1'b0;
      fb_last_q <= 1'b0;
      fb_err_q <= 1'b0;
    end else begin
      if (ar_handshake && (m_axi_arid == track_id)) begin
        track_open_q <= 1'b1;
        track_placed_q <= 1'b0;
        track_err_q <= 1'b0;
      end else if (cmp_track) begin
        track_open_q <= 1'b0;
      end else if (fb_track_q) begin
        track_placed_q <= 1'b1;
        track_fill_row_q <= fw_row;
      end
      if (fb_track && fb_err) begin
        track_err_q <= 1'b1;
      end
      beat_track_q <= r_handshake && (m_axi_rid == track_id);
      beat_err_q <= m_axi_rresp[1];
      beat_last_q <= m_axi_rlast;
      fb_track_q <= fb_track;
      fb_last_q <= fb_last;
      fb_err_q <= fb_err;
    end
  end

  always @(posedge clk) begin
    beat_data_q <= m_axi_rdata;
    fb_data_q   <= fb_data;
  end

  always @(*) begin
    if (rst_n) begin
      // the id is not reused while its beats are owed or its fill is open
      if (ar_handshake && (m_axi_arid == track_id)) begin
        assert (!mem_busy_q[track_id]);
        assert (!track_open_q);
      end

      // every fill beat reaches the fill side once, the cycle after the port
      assert (fb_valid == beat_fill_q);
      assert (fb_track == beat_track_q);
      assert (!(dd_valid && beat_fill_q));
      if (beat_track_q) begin
        assert (fb_data == beat_data_q);
        assert (fb_err == beat_err_q);
        assert (fb_last == beat_last_q);
      end

      // and is written once, both beats of a fill to one row that no other fill writes
      assert (fw_valid == fb_any_q);
      if (fb_track_q) begin
        assert (track_open_q);
        assert (fw_data == fb_data_q);
        assert (fw_beat == fb_last_q);
`ifdef FILL_ROWS
        assert (!track_placed_q || (fw_row == track_fill_row_q));
`endif
      end
`ifdef FILL_ROWS
      if (fw_valid && track_open_q && track_placed_q && (fw_row == track_fill_row_q) &&
          (track_fill_row_q == track_row)) begin
        assert (fb_track_q);
      end
`endif

      // the fill completes once, at its last beat, failed if either beat failed
      assert (cmp_valid == fb_any_last_q);
      if (cmp_track) begin
        assert (track_placed_q);
        assert (cmp_err == (track_err_q || fb_err_q));
`ifdef FILL_ROWS
        assert (cmp_row == track_fill_row_q);
`endif
      end

`ifdef FILL_ROWS
      // writes land only on allocated ways
      if (fw_valid && (fw_row == track_row)) begin
        assert (row_pend_q);
      end
`endif

      cover (cmp_track && cmp_err && (track_fill_row_q == track_row));
      cover (ar_handshake && (m_axi_arid == track_id) && track_placed_q);
    end
  end

endmodule
