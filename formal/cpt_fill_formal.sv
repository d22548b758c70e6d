// the fairness and progress tasks assume the safety properties, which the prove task
// proves under an environment at least as wide
`ifdef FILL_DESC
`define FILL_PROGRESS
`endif
`ifdef FILL_PROGRESS
`define FILL_INDUCTION
`endif
`ifdef FILL_FAIR
`define FILL_INDUCTION
`endif
`ifdef FILL_INDUCTION
`define FILL_SAFETY assume
`else
`define FILL_SAFETY assert
`endif
`ifndef FILL_BOUND
`define FILL_BOUND 20
`endif
`ifndef FILL_AGE_W
`define FILL_AGE_W 5
`endif
`ifndef FILL_AR_STALL
`define FILL_AR_STALL 1
`endif

module cpt_fill_formal #(
    parameter TRACKERS = 4,
    parameter TRK_W = 2
) (
    clk,
    rst_n,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid,
    dr_valid,
    dr_addr,
    dr_kind,
    al_valid,
    al_row,
    al_line,
    al_eclass
);

  `include "cpt_defs.vh"

  // small size: four trackers, two tag banks of four ways, eight ids
  localparam ID_W = 3;
  localparam DATA_W = 2;
  localparam LINE_ADDR_W = 2;
  localparam ADDR_W = 4;
  localparam TBANK_W = 1;
  localparam SETWAY_W = 2;
  localparam [ID_W-1:0] DESC_ID_TEX = 3'd6;
  localparam [ID_W-1:0] DESC_ID_SMP = 3'd7;

  localparam SLOTS = CPT_FILLS_PER_CYCLE;
  localparam ROW_W = TBANK_W + SETWAY_W;
  localparam ROWS = 1 << ROW_W;
  localparam IDS = 1 << ID_W;
  localparam BEATS_W = 2;
  localparam LINE_OFFSET_W = ADDR_W - LINE_ADDR_W;
  localparam AGE_W = `FILL_AGE_W;
  // memory returns the last beat of a read within MEM_BOUND cycles of its ar, and
  // arready is low for at most AR_STALL cycles in a row
  localparam [AGE_W-1:0] MEM_BOUND = 5'd8;
  localparam [AGE_W-1:0] AR_STALL = `FILL_AR_STALL;
  // cycles from allocation to the read accepted, and to completion
  localparam [AGE_W-1:0] REQUEST_BOUND = 5'd10;
  localparam [AGE_W-1:0] FILL_BOUND = `FILL_BOUND;
`ifdef FILL_DESC
  // the memory bound holds for descriptor reads as well
  localparam MEM_IDS = IDS;
`else
  localparam MEM_IDS = TRACKERS;
`endif

  input clk;
  input rst_n;
  input m_axi_arready;
  input [ID_W-1:0] m_axi_rid;
  input [DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rvalid;
  input dr_valid;
  input [ADDR_W-1:0] dr_addr;
  input dr_kind;
  input [SLOTS-1:0] al_valid;
  input [SLOTS*ROW_W-1:0] al_row;
  input [SLOTS*LINE_ADDR_W-1:0] al_line;
  input [CPT_ECLASS_W-1:0] al_eclass;

  // axi read master and fill trackers, joined as in cpt_top
  wire [ID_W-1:0] m_axi_arid;
  wire [ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire m_axi_rlast;
  wire dr_ready;
  wire dd_valid;
  wire fr_valid;
  wire fr_ready;
  wire [TRK_W-1:0] fr_id;
  wire [LINE_ADDR_W-1:0] fr_line;
  wire fb_valid;
  wire [ID_W-1:0] fb_id;
  wire [DATA_W-1:0] fb_data;
  wire fb_err;
  wire fb_last;
  wire [SLOTS-1:0] trk_free;
  wire fw_valid;
  wire [TBANK_W-1:0] fw_tbank;
  wire [SETWAY_W-1:0] fw_setway;
  wire fw_beat;
  wire [CPT_ECLASS_W-1:0] fw_eclass;
  wire [DATA_W-1:0] fw_data;
  wire cmp_valid;
  wire [ROW_W-1:0] cmp_row;
  wire cmp_err;

  cpt_axi #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .LINE_ADDR_W(LINE_ADDR_W),
      .FILL_IDS(TRACKERS),
      .DESC_ID_TEX(DESC_ID_TEX),
      .DESC_ID_SMP(DESC_ID_SMP),
      .DESC_SLOT_W(1)
  ) u_axi (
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
      .dr_slot(1'b0),
      .dd_valid(dd_valid),
      .dd_kind(),
      .dd_slot(),
      .dd_data(),
      .dd_last(),
      .dd_err(),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_id({{(ID_W - TRK_W) {1'b0}}, fr_id}),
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
      .s_apb_pstrb(5'd0),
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

  cpt_tag_fill #(
      .TRACKERS(TRACKERS),
      .TRK_W(TRK_W),
      .ID_W(ID_W),
      .DATA_W(DATA_W),
      .LINE_ADDR_W(LINE_ADDR_W),
      .TBANK_W(TBANK_W),
      .SETWAY_W(SETWAY_W)
  ) u_fill (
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
      .fw_eclass(fw_eclass),
      .fw_data(fw_data),
      .cmp_valid(cmp_valid),
      .cmp_row(cmp_row),
      .cmp_err(cmp_err),
      .err_fill()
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

  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire r_handshake = m_axi_rvalid && m_axi_rready;
  wire [ROW_W-1:0] fw_row = {fw_tbank, fw_setway};

  // memory: beats only for outstanding ids, arlen + 1 of them with rlast on the
  // last, in any order across ids
  reg [IDS-1:0] mem_busy_q;
  reg [IDS*BEATS_W-1:0] mem_left_q;

  wire [BEATS_W-1:0] r_left = mem_left_q[m_axi_rid*BEATS_W+:BEATS_W];
  assign m_axi_rlast = (r_left == 2'd1);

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
    end
  end

`ifdef FILL_PROGRESS
  // bounded memory, and the descriptor port idle or one read of each kind in flight
  reg [MEM_IDS*AGE_W-1:0] mem_age_q;
  reg [AGE_W-1:0] ar_stall_q;
  always @(posedge clk or negedge rst_n) begin : memory_age
    integer i;
    if (!rst_n) begin
      mem_age_q  <= {MEM_IDS * AGE_W{1'b0}};
      ar_stall_q <= {AGE_W{1'b0}};
    end else begin
      for (i = 0; i < MEM_IDS; i = i + 1) begin
        if (ar_handshake && (m_axi_arid == i)) begin
          mem_age_q[i*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end else if (mem_busy_q[i]) begin
          mem_age_q[i*AGE_W+:AGE_W] <= mem_age_q[i*AGE_W+:AGE_W] + 1'b1;
        end
      end
      ar_stall_q <= (m_axi_arvalid && !m_axi_arready) ? ar_stall_q + 1'b1 : {AGE_W{1'b0}};
    end
  end

`ifdef FILL_DESC
  // the descriptor fetcher has one read slot of each kind, so it requests a kind again only
  // after the last beat of its read of that kind
  reg [1:0] desc_out_q;
  wire [1:0] desc_last = {r_handshake && m_axi_rlast && (m_axi_rid == DESC_ID_SMP),
                          r_handshake && m_axi_rlast && (m_axi_rid == DESC_ID_TEX)};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_out_q <= 2'b00;
    end else begin
      desc_out_q <= (desc_out_q & ~desc_last) | ((dr_valid && dr_ready) ? (2'b01 << dr_kind) : 2'b00);
    end
  end
`endif

  always @(*) begin : memory_bound
    integer i;
    if (rst_n) begin
`ifdef FILL_DESC
      assume (!dr_valid || !desc_out_q[dr_kind]);
`else
      assume (!dr_valid);
`endif
      assume (ar_stall_q < AR_STALL || m_axi_arready);
      for (i = 0; i < MEM_IDS; i = i + 1) begin
        assume (!mem_busy_q[i] || (mem_age_q[i*AGE_W+:AGE_W] < MEM_BOUND));
      end
    end
  end
`endif

  // descriptor fetcher holds its request until taken
  reg dr_wait_q;
  reg [ADDR_W-1:0] dr_addr_q;
  reg dr_kind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_wait_q <= 1'b0;
      dr_addr_q <= {ADDR_W{1'b0}};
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

  // the address held on ar while it waits, the fills taken and not yet accepted on ar, and
  // the descriptor reads taken and not yet accepted on ar, oldest first as {kind, address}
  reg ar_wait_q;
  reg dr_seen_q;
  reg [ID_W-1:0] ar_id_q;
  reg [ADDR_W-1:0] ar_addr_q;
  reg [7:0] ar_len_q;
  reg [1:0] fill_wait_q;
  reg [1:0] desc_wait_q;
  reg [ADDR_W:0] desc_first_q;
  reg [ADDR_W:0] desc_second_q;
  reg [TRK_W-1:0] fill_first_q;
  reg [TRK_W-1:0] fill_second_q;
  wire fill_taken = fr_valid && fr_ready;
  wire ar_desc = m_axi_arid >= DESC_ID_TEX;
  wire dr_handshake = dr_valid && dr_ready;
  wire ar_desc_handshake = ar_handshake && ar_desc;
  wire ar_fill_handshake = ar_handshake && !ar_desc;
  wire [ADDR_W:0] dr_entry = {dr_kind, dr_addr};
  wire [ADDR_W:0] ar_entry = {m_axi_arid == DESC_ID_SMP, m_axi_araddr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_q   <= 1'b0;
      dr_seen_q   <= 1'b0;
      fill_wait_q <= 2'd0;
      desc_wait_q <= 2'd0;
    end else begin
      ar_wait_q   <= m_axi_arvalid && !m_axi_arready;
      dr_seen_q   <= dr_valid;
      fill_wait_q <= fill_wait_q + fill_taken - ar_fill_handshake;
      desc_wait_q <= desc_wait_q + dr_handshake - ar_desc_handshake;
    end
  end

  always @(posedge clk) begin
    ar_id_q   <= m_axi_arid;
    ar_addr_q <= m_axi_araddr;
    ar_len_q  <= m_axi_arlen;
    if (ar_desc_handshake) begin
      desc_first_q  <= (desc_wait_q == 2'd1) ? dr_entry : desc_second_q;
      desc_second_q <= dr_entry;
    end else if (dr_handshake && (desc_wait_q == 2'd0)) begin
      desc_first_q <= dr_entry;
    end else if (dr_handshake) begin
      desc_second_q <= dr_entry;
    end
    if (ar_fill_handshake) begin
      fill_first_q  <= (fill_wait_q == 2'd1) ? fr_id : fill_second_q;
      fill_second_q <= fr_id;
    end else if (fill_taken && (fill_wait_q == 2'd0)) begin
      fill_first_q <= fr_id;
    end else if (fill_taken) begin
      fill_second_q <= fr_id;
    end
  end

  // every tracker shadowed: allocated, read issued, row, line, class, failed beat
  reg [TRACKERS-1:0] sh_busy_q;
  reg [TRACKERS-1:0] sh_issued_q;
  reg [TRACKERS-1:0] sh_err_q;
  reg [TRACKERS*ROW_W-1:0] sh_row_q;
  reg [TRACKERS*LINE_ADDR_W-1:0] sh_line_q;
  reg [TRACKERS*CPT_ECLASS_W-1:0] sh_eclass_q;
  reg [TRACKERS*AGE_W-1:0] sh_age_q;
  reg [ROWS-1:0] row_pend_q;

  // the k-th allocation of a cycle takes the k-th lowest free tracker
  reg [SLOTS*TRACKERS-1:0] al_take;
  reg [TRACKERS:0] free_count;
  always @(*) begin : alloc_map
    integer k;
    integer t;
    integer rank;
    al_take = {SLOTS * TRACKERS{1'b0}};
    rank = 0;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (!sh_busy_q[t]) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (rank == k) begin
            al_take[k*TRACKERS+t] = al_valid[k];
          end
        end
        rank = rank + 1;
      end
    end
    free_count = rank[TRACKERS:0];
  end

  // beats between the port and the fill side, and between the fill side and the bank write
  reg beat1_q;
  reg [TRK_W-1:0] beat1_id_q;
  reg [DATA_W-1:0] beat1_data_q;
  reg beat1_err_q;
  reg beat1_last_q;
  reg beat2_q;
  reg [TRK_W-1:0] beat2_id_q;
  reg [DATA_W-1:0] beat2_data_q;
  reg beat2_err_q;
  reg beat2_last_q;

  wire r_fill = r_handshake && (m_axi_rid < TRACKERS);
  wire done2 = beat2_q && beat2_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_q <= 1'b0;
      beat2_q <= 1'b0;
    end else begin
      beat1_q <= r_fill;
      beat2_q <= beat1_q;
    end
  end

  always @(posedge clk) begin
    beat1_id_q <= m_axi_rid[TRK_W-1:0];
    beat1_data_q <= m_axi_rdata;
    beat1_err_q <= m_axi_rresp[1];
    beat1_last_q <= m_axi_rlast;
    beat2_id_q <= beat1_id_q;
    beat2_data_q <= beat1_data_q;
    beat2_err_q <= beat1_err_q;
    beat2_last_q <= beat1_last_q;
  end

  always @(posedge clk or negedge rst_n) begin : shadow
    integer k;
    integer t;
    if (!rst_n) begin
      sh_busy_q <= {TRACKERS{1'b0}};
      sh_issued_q <= {TRACKERS{1'b0}};
      sh_err_q <= {TRACKERS{1'b0}};
      sh_row_q <= {TRACKERS * ROW_W{1'b0}};
      sh_line_q <= {TRACKERS * LINE_ADDR_W{1'b0}};
      sh_eclass_q <= {TRACKERS * CPT_ECLASS_W{1'b0}};
      sh_age_q <= {TRACKERS * AGE_W{1'b0}};
      row_pend_q <= {ROWS{1'b0}};
    end else begin
      for (t = 0; t < TRACKERS; t = t + 1) begin
        if (sh_busy_q[t] && (sh_age_q[t*AGE_W+:AGE_W] != {AGE_W{1'b1}})) begin
          sh_age_q[t*AGE_W+:AGE_W] <= sh_age_q[t*AGE_W+:AGE_W] + 1'b1;
        end
      end
      if (ar_handshake && (m_axi_arid < TRACKERS)) begin
        sh_issued_q[m_axi_arid[TRK_W-1:0]] <= 1'b1;
      end
      if (beat2_q && beat2_err_q) begin
        sh_err_q[beat2_id_q] <= 1'b1;
      end
      if (done2) begin
        sh_busy_q[beat2_id_q] <= 1'b0;
        row_pend_q[sh_row_q[beat2_id_q*ROW_W+:ROW_W]] <= 1'b0;
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (al_valid[k]) begin
          row_pend_q[al_row[k*ROW_W+:ROW_W]] <= 1'b1;
        end
        for (t = 0; t < TRACKERS; t = t + 1) begin
          if (al_take[k*TRACKERS+t]) begin
            sh_busy_q[t] <= 1'b1;
            sh_issued_q[t] <= 1'b0;
            sh_err_q[t] <= 1'b0;
            sh_age_q[t*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
            sh_row_q[t*ROW_W+:ROW_W] <= al_row[k*ROW_W+:ROW_W];
            sh_line_q[t*LINE_ADDR_W+:LINE_ADDR_W] <= al_line[k*LINE_ADDR_W+:LINE_ADDR_W];
            sh_eclass_q[t*CPT_ECLASS_W+:CPT_ECLASS_W] <= al_eclass;
          end
        end
      end
    end
  end

  // tag side: only offered trackers, a prefix of the offers, and rows with no fill
  // pending, each allocated once
  always @(*) begin : tag_side
    integer k;
    integer j;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (rst_n && al_valid[k]) begin
        assume (trk_free[k]);
        assume (!row_pend_q[al_row[k*ROW_W+:ROW_W]]);
        for (j = 0; j < k; j = j + 1) begin
          assume (al_row[k*ROW_W+:ROW_W] != al_row[j*ROW_W+:ROW_W]);
        end
      end
      if (rst_n && (k > 0) && al_valid[k]) begin
        assume (al_valid[k-1]);
      end
    end
  end

  wire [TRK_W-1:0] ar_trk = m_axi_arid[TRK_W-1:0];

  always @(*) begin : properties
    integer k;
    integer t;
    if (rst_n) begin
      // the offers are exactly the free trackers
      for (k = 0; k < SLOTS; k = k + 1) begin
        `FILL_SAFETY (trk_free[k] == (free_count > k));
      end

      // a waiting address stays on ar unchanged, and a fill is put on ar only when no
      // descriptor read waited, on dr or in cpt_axi, in the cycle before
      if (ar_wait_q) begin
        `FILL_SAFETY (m_axi_arvalid && (m_axi_arid == ar_id_q) && (m_axi_araddr == ar_addr_q)
            && (m_axi_arlen == ar_len_q));
      end
      if (m_axi_arvalid && !ar_wait_q && !ar_desc) begin
        `FILL_SAFETY ((desc_wait_q == 2'd0) && !dr_seen_q);
      end

      // every descriptor read taken is accepted on ar once, in the order taken, and ar is
      // offered while one waits
      `FILL_SAFETY (desc_wait_q <= 2'd2);
      `FILL_SAFETY ((desc_wait_q == 2'd0) || m_axi_arvalid);
      if (ar_desc_handshake) begin
        `FILL_SAFETY ((desc_wait_q != 2'd0) && (ar_entry == desc_first_q));
        `FILL_SAFETY ((m_axi_arid == DESC_ID_TEX) || (m_axi_arid == DESC_ID_SMP));
        `FILL_SAFETY (m_axi_arlen == ((m_axi_arid == DESC_ID_SMP) ? 8'd0 : 8'd1));
      end

      // and so is every fill request taken
      `FILL_SAFETY (fill_wait_q <= 2'd2);
      `FILL_SAFETY ((fill_wait_q == 2'd0) || m_axi_arvalid);
      if (ar_fill_handshake) begin
        `FILL_SAFETY ((fill_wait_q != 2'd0) && (m_axi_arid < TRACKERS) && (ar_trk == fill_first_q));
      end

      // every allocated tracker issues one read, for its own line
      if (ar_handshake && (m_axi_arid < TRACKERS)) begin
        `FILL_SAFETY (sh_busy_q[ar_trk] && !sh_issued_q[ar_trk]);
        `FILL_SAFETY (m_axi_araddr == {sh_line_q[ar_trk*LINE_ADDR_W+:LINE_ADDR_W], {LINE_OFFSET_W{1'b0}}});
        `FILL_SAFETY (!mem_busy_q[m_axi_arid]);
      end

      // every fill beat reaches the fill side once, the cycle after the port, and
      // only a tracker waiting for it
      `FILL_SAFETY (fb_valid == beat1_q);
      `FILL_SAFETY (!(dd_valid && beat1_q));
      if (beat1_q) begin
        `FILL_SAFETY (fb_id == {{(ID_W - TRK_W) {1'b0}}, beat1_id_q});
        `FILL_SAFETY (fb_data == beat1_data_q);
        `FILL_SAFETY (fb_err == beat1_err_q);
        `FILL_SAFETY (fb_last == beat1_last_q);
        `FILL_SAFETY (sh_busy_q[beat1_id_q] && sh_issued_q[beat1_id_q]);
      end

      // and is written once, to the row and class allocated to its tracker
      `FILL_SAFETY (fw_valid == beat2_q);
      if (beat2_q) begin
        `FILL_SAFETY (sh_busy_q[beat2_id_q] && sh_issued_q[beat2_id_q]);
        `FILL_SAFETY (fw_row == sh_row_q[beat2_id_q*ROW_W+:ROW_W]);
        `FILL_SAFETY (fw_eclass == sh_eclass_q[beat2_id_q*CPT_ECLASS_W+:CPT_ECLASS_W]);
        `FILL_SAFETY (fw_data == beat2_data_q);
        `FILL_SAFETY (fw_beat == beat2_last_q);
      end

      // one completion per fill, at its last beat, failed when either beat failed
      `FILL_SAFETY (cmp_valid == done2);
      if (done2) begin
        `FILL_SAFETY (cmp_row == sh_row_q[beat2_id_q*ROW_W+:ROW_W]);
        `FILL_SAFETY (cmp_err == (sh_err_q[beat2_id_q] || beat2_err_q));
      end

`ifdef FILL_PROGRESS
      // every allocated fill completes within FILL_BOUND cycles
      for (t = 0; t < TRACKERS; t = t + 1) begin
        assert (!sh_busy_q[t] || (sh_age_q[t*AGE_W+:AGE_W] < FILL_BOUND));
      end

      // the bounded environment still fills every tracker, lets a request wait and
      // reaches the bound
      cover (done2 && (&sh_busy_q));
      cover (sh_busy_q[TRACKERS-1] && !sh_issued_q[TRACKERS-1] && (sh_age_q[(TRACKERS-1)*AGE_W+:AGE_W] == 5'd6));
`ifndef FILL_DESC
      cover (done2 && (sh_age_q[beat2_id_q*AGE_W+:AGE_W] == FILL_BOUND - 1'b1));
`else
      // descriptor reads of both kinds in flight beside fills, and a fill request held back by one
      cover (done2 && (desc_out_q == 2'b11));
      cover (fr_valid && !fr_ready && dr_valid && dr_ready && (&sh_busy_q));
`endif
`endif

      cover (done2 && cmp_err);
`ifndef FILL_PROGRESS
      // a descriptor read put on ar ahead of a fill taken before it
      cover (m_axi_arvalid && !ar_wait_q && ar_desc && (fill_wait_q != 2'd0));
`endif
      cover (ar_handshake && (m_axi_arid < TRACKERS) && (free_count == 0));
    end
  end

`ifdef FILL_INDUCTION
  // a waiting tracker is requested after at most TRACKERS - 1 requests of other trackers,
  // and within TRACKERS cycles in which cpt_axi could take a request
  localparam PASSED_W = TRK_W + 1;
  reg [TRACKERS*PASSED_W-1:0] passed_q;
  reg [TRACKERS*PASSED_W-1:0] open_q;
  reg [TRACKERS-1:0] requested_q;
  wire fr_handshake = fr_valid && fr_ready;
  wire fr_open = fr_ready || !fr_valid;

  always @(posedge clk or negedge rst_n) begin : request_count
    integer t;
    integer k;
    if (!rst_n) begin
      passed_q <= {TRACKERS * PASSED_W{1'b0}};
      open_q <= {TRACKERS * PASSED_W{1'b0}};
      requested_q <= {TRACKERS{1'b0}};
    end else begin
      for (t = 0; t < TRACKERS; t = t + 1) begin
        if (fr_handshake && (fr_id != t) && (passed_q[t*PASSED_W+:PASSED_W] != {PASSED_W{1'b1}})) begin
          passed_q[t*PASSED_W+:PASSED_W] <= passed_q[t*PASSED_W+:PASSED_W] + 1'b1;
        end
        if (sh_busy_q[t] && !requested_q[t] && fr_open && (open_q[t*PASSED_W+:PASSED_W] != {PASSED_W{1'b1}})) begin
          open_q[t*PASSED_W+:PASSED_W] <= open_q[t*PASSED_W+:PASSED_W] + 1'b1;
        end
        if (fr_handshake && (fr_id == t)) begin
          requested_q[t] <= 1'b1;
        end
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (al_take[k*TRACKERS+t]) begin
            passed_q[t*PASSED_W+:PASSED_W] <= {PASSED_W{1'b0}};
            open_q[t*PASSED_W+:PASSED_W] <= {PASSED_W{1'b0}};
            requested_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  // induction invariants of the request side: every tracker waiting for its read is
  // at exactly one place, and the round-robin position bounds the requests ahead of it
  wire [TRACKERS-1:0] in_wait = u_fill.tag_wait_q;
  wire in_fr_any = u_fill.tag_fr_valid_q;
  wire [TRK_W-1:0] in_fr_id = u_fill.tag_fr_id_q;
  wire in_skid_any = u_axi.ar_skid_valid_q;
  wire [ID_W-1:0] in_skid_id = u_axi.ar_skid_id_q;
  wire in_out_any = u_axi.ar_valid_q;
  wire [ID_W-1:0] in_out_id = u_axi.ar_id_q;
  wire [IDS-1:0] axi_id_busy = u_axi.id_busy_q;
  wire [TRACKERS-1:0] fill_busy = u_fill.tag_busy_q;
  wire [TRACKERS-1:0] rr_mask = u_fill.tag_rr_mask_q;
  wire [SLOTS*TRACKERS-1:0] cand = u_fill.tag_cand_q;
  wire [TRACKERS-1:0] fr_oh = {{TRACKERS - 1{1'b0}}, 1'b1} << in_fr_id;

  // the k-th lowest free tracker, one-hot
  reg [SLOTS*TRACKERS-1:0] rank_oh;
  always @(*) begin : rank_map
    integer k;
    integer t;
    integer rank;
    rank_oh = {SLOTS * TRACKERS{1'b0}};
    rank = 0;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (!sh_busy_q[t]) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (rank == k) begin
            rank_oh[k*TRACKERS+t] = 1'b1;
          end
        end
        rank = rank + 1;
      end
    end
  end

  // first tracker of the round-robin order
  reg [TRK_W-1:0] rr_start;
  always @(*) begin : rr_first
    integer t;
    rr_start = {TRK_W{1'b0}};
    for (t = TRACKERS - 1; t >= 0; t = t - 1) begin
      if (rr_mask[t]) begin
        rr_start = t[TRK_W-1:0];
      end
    end
  end

  always @(*) begin : request_invariants
    integer t;
    integer k;
    reg [2:0] places;
    reg [TRK_W-1:0] ahead;
    if (rst_n) begin
      assert (((rr_mask << 1) & ~rr_mask) == {TRACKERS{1'b0}});
      assert (!in_fr_any || (rr_mask == ~((fr_oh << 1) - 1'b1)));
      assert (!in_skid_any || in_out_any);
      assert (!u_axi.ar_desc_valid_q || (u_axi.ar_desc_id_q >= DESC_ID_TEX));
      for (k = 0; k < SLOTS; k = k + 1) begin
        assert ((free_count <= k) || (cand[k*TRACKERS+:TRACKERS] == rank_oh[k*TRACKERS+:TRACKERS]));
      end
      for (t = 0; t < TRACKERS; t = t + 1) begin
        places = in_wait[t] + (in_fr_any && (in_fr_id == t)) + (in_skid_any && (in_skid_id == t)) +
            (in_out_any && (in_out_id == t));
        ahead = t[TRK_W-1:0] - rr_start;
        assert (fill_busy[t] == sh_busy_q[t]);
        assert (places == ((sh_busy_q[t] && !sh_issued_q[t]) ? 3'd1 : 3'd0));
        assert (!sh_busy_q[t] || (requested_q[t] == !(in_wait[t] || (in_fr_any && (in_fr_id == t)))));
        if (in_wait[t]) begin
          assert (passed_q[t*PASSED_W+:PASSED_W] + ahead + (in_fr_any && (in_fr_id != t)) < TRACKERS);
          assert (open_q[t*PASSED_W+:PASSED_W] <= passed_q[t*PASSED_W+:PASSED_W] + in_fr_any);
        end
        if (in_fr_any && (in_fr_id == t)) begin
          assert (passed_q[t*PASSED_W+:PASSED_W] < TRACKERS);
          assert (open_q[t*PASSED_W+:PASSED_W] <= passed_q[t*PASSED_W+:PASSED_W] + 1'b1);
        end
      end
    end
  end

`ifdef FILL_FAIR
  always @(*) begin : fairness
    if (rst_n) begin
      if (fr_handshake) begin
        assert (passed_q[fr_id*PASSED_W+:PASSED_W] < TRACKERS);
        assert (open_q[fr_id*PASSED_W+:PASSED_W] <= TRACKERS);
      end
      cover (fr_handshake && (passed_q[fr_id*PASSED_W+:PASSED_W] == TRACKERS - 1));
      cover (fr_handshake && (open_q[fr_id*PASSED_W+:PASSED_W] == TRACKERS));
    end
  end
`endif

`ifdef FILL_PROGRESS
`ifndef FILL_DESC
  // induction invariants of the read and beat side, and the ages at each place
  always @(*) begin : progress_invariants
    integer t;
    integer i;
    reg [2:0] after;
    if (rst_n) begin
      assert (u_axi.ar_open_q || (sh_busy_q == {TRACKERS{1'b0}}));
      assert (!u_axi.ar_desc_valid_q);
      assert (!in_skid_any || (in_skid_id < TRACKERS));
      assert (!in_out_any || (in_out_id < TRACKERS));
      for (i = TRACKERS; i < IDS; i = i + 1) begin
        assert (!mem_busy_q[i] && !axi_id_busy[i]);
      end
      for (t = 0; t < TRACKERS; t = t + 1) begin
        after = mem_busy_q[t] + (beat1_q && beat1_last_q && (beat1_id_q == t)) +
            (beat2_q && beat2_last_q && (beat2_id_q == t));
        assert (after == ((sh_busy_q[t] && sh_issued_q[t]) ? 3'd1 : 3'd0));
        assert (axi_id_busy[t] == (mem_busy_q[t] || (beat1_q && beat1_last_q && (beat1_id_q == t))));
        assert (!(sh_busy_q[t] && !sh_issued_q[t]) || (sh_age_q[t*AGE_W+:AGE_W] < REQUEST_BOUND));
        assert (!mem_busy_q[t] || (sh_age_q[t*AGE_W+:AGE_W] <= mem_age_q[t*AGE_W+:AGE_W] + REQUEST_BOUND));
        assert (!(beat1_q && beat1_last_q && (beat1_id_q == t)) ||
            (sh_age_q[t*AGE_W+:AGE_W] < REQUEST_BOUND + MEM_BOUND + 5'd1));
      end
    end
  end
`endif
`endif
`endif

endmodule
