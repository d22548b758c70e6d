module cpt_axi_chk (
    clk,
    rst_n,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    dr_valid,
    dr_ready,
    dr_addr,
    dr_kind,
    dr_slot,
    dd_valid,
    dd_kind,
    dd_slot,
    dd_data,
    dd_last,
    dd_err,
    fr_valid,
    fr_ready,
    fr_id,
    fr_line,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
    ar_desc_valid_q,
    ar_skid_valid_q,
    r_valid_q,
    r_known,
    id_busy_q
);

  `include "cpt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CPT_AXI_ID_W-1:0] m_axi_arid;
  input logic [CPT_AXI_ADDR_W-1:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_arlock;
  input logic [3:0] m_axi_arcache;
  input logic [2:0] m_axi_arprot;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [CPT_AXI_ID_W-1:0] m_axi_rid;
  input logic [CPT_AXI_DATA_W-1:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic dr_valid;
  input logic dr_ready;
  input logic [CPT_AXI_ADDR_W-1:0] dr_addr;
  input logic dr_kind;
  input logic [3:0] dr_slot;
  input logic dd_valid;
  input logic dd_kind;
  input logic [3:0] dd_slot;
  input logic [CPT_AXI_DATA_W-1:0] dd_data;
  input logic dd_last;
  input logic dd_err;
  input logic fr_valid;
  input logic fr_ready;
  input logic [CPT_AXI_ID_W-1:0] fr_id;
  input logic [CPT_LINE_ADDR_W-1:0] fr_line;
  input logic fb_valid;
  input logic [CPT_AXI_ID_W-1:0] fb_id;
  input logic [CPT_AXI_DATA_W-1:0] fb_data;
  input logic fb_err;
  input logic fb_last;
  input logic ar_desc_valid_q;
  input logic ar_skid_valid_q;
  input logic r_valid_q;
  input logic r_known;
  input logic [127:0] id_busy_q;

  localparam int IDS = 128;
  localparam logic [6:0] TRACKERS = 7'd96;
  localparam logic [6:0] ID_TEX = 7'd96;
  localparam logic [6:0] ID_SMP = 7'd112;
  localparam int AR_QUEUE_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire r_handshake = m_axi_rvalid && m_axi_rready;
  wire dr_handshake = dr_valid && dr_ready;
  wire fr_handshake = fr_valid && fr_ready;

  // reference model of outstanding reads
  logic [IDS-1:0] model_busy;
  logic [8:0] model_beats_left[IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_busy <= '0;
      for (int i = 0; i < IDS; i++) begin
        model_beats_left[i] <= '0;
      end
    end else begin
      if (r_handshake && model_busy[m_axi_rid]) begin
        model_beats_left[m_axi_rid] <= model_beats_left[m_axi_rid] - 9'd1;
        if (model_beats_left[m_axi_rid] == 9'd1) begin
          model_busy[m_axi_rid] <= 1'b0;
        end
      end
      if (ar_handshake) begin
        model_busy[m_axi_arid] <= 1'b1;
        model_beats_left[m_axi_arid] <= {1'b0, m_axi_arlen} + 9'd1;
      end
    end
  end

  // the design releases an id one cycle after the model, at the registered beat
  logic [IDS-1:0] model_releasing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_releasing <= '0;
    end else begin
      model_releasing <= '0;
      if (r_handshake && model_busy[m_axi_rid] && model_beats_left[m_axi_rid] == 9'd1) begin
        model_releasing[m_axi_rid] <= 1'b1;
      end
    end
  end

  wire r_beat_known = model_busy[m_axi_rid];
  wire r_beat_last = (model_beats_left[m_axi_rid] == 9'd1);

  // expected ar order, descriptor and fill requests each in the order accepted
  logic [54:0] desc_expect[AR_QUEUE_DEPTH];
  logic [1:0] desc_expect_wr;
  logic [1:0] desc_expect_rd;
  logic [2:0] desc_expect_count;
  logic [54:0] fill_expect[AR_QUEUE_DEPTH];
  logic [1:0] fill_expect_wr;
  logic [1:0] fill_expect_rd;
  logic [2:0] fill_expect_count;
  logic ar_waited;
  logic dr_waited;
  wire [54:0] ar_desc = {
    (dr_kind ? ID_SMP : ID_TEX) + {3'd0, dr_slot}, dr_addr, (dr_kind ? 8'd0 : 8'd1)
  };
  wire [54:0] ar_fill = {fr_id, fr_line, 6'd0, 8'd1};
  wire [54:0] ar_payload = {m_axi_arid, m_axi_araddr, m_axi_arlen};
  wire ar_is_desc = m_axi_arid >= ID_TEX;
  wire ar_desc_handshake = ar_handshake && ar_is_desc;
  wire ar_fill_handshake = ar_handshake && !ar_is_desc;
  wire ar_offer_new = m_axi_arvalid && !ar_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_expect_wr <= '0;
      desc_expect_rd <= '0;
      desc_expect_count <= '0;
      fill_expect_wr <= '0;
      fill_expect_rd <= '0;
      fill_expect_count <= '0;
      ar_waited <= 1'b0;
      dr_waited <= 1'b0;
    end else begin
      if (dr_handshake) begin
        desc_expect[desc_expect_wr] <= ar_desc;
        desc_expect_wr <= desc_expect_wr + 2'd1;
      end
      if (fr_handshake) begin
        fill_expect[fill_expect_wr] <= ar_fill;
        fill_expect_wr <= fill_expect_wr + 2'd1;
      end
      if (ar_desc_handshake) begin
        desc_expect_rd <= desc_expect_rd + 2'd1;
      end
      if (ar_fill_handshake) begin
        fill_expect_rd <= fill_expect_rd + 2'd1;
      end
      desc_expect_count <= desc_expect_count + 3'(dr_handshake) - 3'(ar_desc_handshake);
      fill_expect_count <= fill_expect_count + 3'(fr_handshake) - 3'(ar_fill_handshake);
      ar_waited <= m_axi_arvalid && !m_axi_arready;
      dr_waited <= dr_valid;
    end
  end

  // reset closure is checked from the second edge of a reset, because flops come up random in
  // simulation and the edge-modelled clear only acts at the first edge when reset starts low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !m_axi_arvalid && !m_axi_rready && !dr_ready
      && !fr_ready && !fb_valid && !dd_valid);

  // requester handshakes
  a_dr_stable :
  assert property (dr_valid && !dr_ready |=> dr_valid && $stable({dr_addr, dr_kind, dr_slot}));
  a_fr_stable :
  assert property (fr_valid && !fr_ready |=> fr_valid && $stable({fr_id, fr_line}));
  a_fr_id_range :
  assert property (fr_valid |-> fr_id < TRACKERS);
  a_desc_first :
  assert property (dr_valid |-> !fr_handshake);
  a_one_taken :
  assert property (!(dr_handshake && fr_handshake));

  // ar channel
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(ar_payload));
  a_ar_fixed :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'b101 && m_axi_arburst == 2'b01
      && !m_axi_arlock && m_axi_arcache == 4'b0010 && m_axi_arprot == 3'b000);
  a_ar_shape :
  assert property (m_axi_arvalid |-> (m_axi_arid < TRACKERS && m_axi_arlen == 8'd1
      && m_axi_araddr[5:0] == 6'd0) || (m_axi_arid >= ID_TEX && m_axi_arid < ID_SMP
      && m_axi_arlen == 8'd1) || (m_axi_arid >= ID_SMP && m_axi_arlen == 8'd0));
  a_ar_in_order :
  assert property (m_axi_arvalid |-> ar_is_desc ? desc_expect_count != 3'd0
      && desc_expect[desc_expect_rd] == ar_payload : fill_expect_count != 3'd0
      && fill_expect[fill_expect_rd] == ar_payload);
  // a fill is put on ar only when no descriptor read waited, on dr or in the unit, as it was loaded
  a_ar_desc_ahead :
  assert property (ar_offer_new && !ar_is_desc |-> desc_expect_count == 3'd0 && !dr_waited);
  a_ar_no_reuse :
  assert property (ar_handshake |-> !model_busy[m_axi_arid]);
  a_ar_depth :
  assert property (desc_expect_count <= 3'd2 && fill_expect_count <= 3'd2
      && desc_expect_count + fill_expect_count <= 3'd3);
  a_ar_offered :
  assert property (desc_expect_count != 3'd0 || fill_expect_count != 3'd0 |-> m_axi_arvalid);
  a_ar_no_bubble :
  assert property (ar_desc_valid_q || ar_skid_valid_q |-> m_axi_arvalid);
  a_ar_rate :
  assert property (m_axi_arready |=> !ar_desc_valid_q && (dr_ready || !rst_n));
  a_ar_skid_drain :
  assert property (m_axi_arready && !ar_desc_valid_q && !dr_handshake |=> !ar_skid_valid_q);

  // r channel
  a_rready_open :
  assert property ($past(rst_n) |-> m_axi_rready);
  a_r_known_id :
  assert property (r_handshake |-> r_beat_known);
  a_r_last_beat :
  assert property (r_handshake && r_beat_known |-> m_axi_rlast == r_beat_last);
  a_busy_map :
  assert property (id_busy_q == (model_busy | model_releasing));
  a_r_dropped_flag :
  assert property (r_valid_q |-> r_known);

  // routing, one cycle after the beat
  logic beat_fill;
  logic beat_desc;
  logic [6:0] beat_id;
  logic [255:0] beat_data;
  logic beat_err;
  logic beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_fill <= 1'b0;
      beat_desc <= 1'b0;
    end else begin
      beat_fill <= r_handshake && r_beat_known && m_axi_rid < TRACKERS;
      beat_desc <= r_handshake && r_beat_known && m_axi_rid >= ID_TEX;
    end
  end

  always_ff @(posedge clk) begin
    beat_id   <= m_axi_rid;
    beat_data <= m_axi_rdata;
    beat_err  <= (m_axi_rresp == 2'b10) || (m_axi_rresp == 2'b11);
    beat_last <= m_axi_rlast;
  end

  a_route_fill :
  assert property (beat_fill |-> fb_valid && !dd_valid && fb_id == beat_id && fb_data == beat_data
      && fb_err == beat_err && fb_last == beat_last);
  a_route_desc :
  assert property (beat_desc |-> dd_valid && !fb_valid && dd_kind == (beat_id >= ID_SMP)
      && dd_slot == beat_id[3:0] && dd_data == beat_data && dd_err == beat_err && dd_last == beat_last);
  a_route_drop :
  assert property (!beat_fill && !beat_desc |-> !fb_valid && !dd_valid);

  c_ar_stall :
  cover property (m_axi_arvalid && !m_axi_arready ##1 ar_handshake);
  c_desc_over_fill :
  cover property (dr_valid && fr_valid && dr_ready);
  c_desc_passes_fill :
  cover property (ar_offer_new && ar_is_desc && fill_expect_count != 3'd0);
  c_back_to_back :
  cover property (ar_handshake [* 3]);
  c_fill_error :
  cover property (fb_valid && fb_err);

endmodule

bind cpt_axi cpt_axi_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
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
    .dr_slot(dr_slot),
    .dd_valid(dd_valid),
    .dd_kind(dd_kind),
    .dd_slot(dd_slot),
    .dd_data(dd_data),
    .dd_last(dd_last),
    .dd_err(dd_err),
    .fr_valid(fr_valid),
    .fr_ready(fr_ready),
    .fr_id(fr_id),
    .fr_line(fr_line),
    .fb_valid(fb_valid),
    .fb_id(fb_id),
    .fb_data(fb_data),
    .fb_err(fb_err),
    .fb_last(fb_last),
    .ar_desc_valid_q(ar_desc_valid_q),
    .ar_skid_valid_q(ar_skid_valid_q),
    .r_valid_q(r_valid_q),
    .r_known(r_known),
    .id_busy_q(id_busy_q)
);
