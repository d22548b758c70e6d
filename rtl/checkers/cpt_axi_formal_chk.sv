module cpt_axi_formal_chk (
    clk,
    rst_n,
    m_axi_arid,
    m_axi_arlen,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rerr,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    dd_valid,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last
);

  `include "cpt_defs.vh"

  localparam int unsigned IDS = 1 << CPT_AXI_ID_W;
  localparam int unsigned BEATS_W = 9;
  localparam logic [CPT_AXI_ID_W-1:0] FILL_IDS = CPT_AXI_ID_W'(CPT_TRACKERS);

  input logic clk;
  input logic rst_n;
  input logic [CPT_AXI_ID_W-1:0] m_axi_arid;
  input logic [7:0] m_axi_arlen;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [CPT_AXI_ID_W-1:0] m_axi_rid;
  input logic [CPT_AXI_DATA_W-1:0] m_axi_rdata;
  input logic m_axi_rerr;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic dd_valid;
  input logic fb_valid;
  input logic [CPT_AXI_ID_W-1:0] fb_id;
  input logic [CPT_AXI_DATA_W-1:0] fb_data;
  input logic fb_err;
  input logic fb_last;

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

  // beats still owed per id, as seen at the port
  logic [BEATS_W-1:0] owed[IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        owed[i] <= '0;
      end
    end else begin
      if (r_handshake && owed[m_axi_rid] != '0) begin
        owed[m_axi_rid] <= owed[m_axi_rid] - 1'b1;
      end
      if (ar_handshake) begin
        owed[m_axi_arid] <= {1'b0, m_axi_arlen} + 1'b1;
      end
    end
  end

  // the beat a cycle ago
  logic beat_fill_q;
  logic [CPT_AXI_ID_W-1:0] beat_id_q;
  logic [CPT_AXI_DATA_W-1:0] beat_data_q;
  logic beat_err_q;
  logic beat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_fill_q <= 1'b0;
    end else begin
      beat_fill_q <= r_handshake && (m_axi_rid < FILL_IDS) && (owed[m_axi_rid] != '0);
    end
  end

  always_ff @(posedge clk) begin
    beat_id_q   <= m_axi_rid;
    beat_data_q <= m_axi_rdata;
    beat_err_q  <= m_axi_rerr;
    beat_last_q <= m_axi_rlast;
  end

  // an id is not issued again before all its beats have returned
  a_ar_not_owed :
  assert property (ar_handshake |-> owed[m_axi_arid] == '0);

  // every fill beat reaches the fill side once, the cycle after the port
  a_beat_to_fill_once :
  assert property (fb_valid == beat_fill_q);
  a_beat_payload :
  assert property (beat_fill_q |-> fb_id == beat_id_q && fb_data == beat_data_q
      && fb_err == beat_err_q && fb_last == beat_last_q);
  a_beat_not_desc :
  assert property (beat_fill_q |-> !dd_valid);

  c_interleaved :
  cover property (r_handshake && !m_axi_rlast ##1 r_handshake && !m_axi_rlast);

endmodule

bind cpt_axi cpt_axi_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arid(m_axi_arid),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rerr(m_axi_rresp[1]),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .dd_valid(dd_valid),
    .fb_valid(fb_valid),
    .fb_id(fb_id),
    .fb_data(fb_data),
    .fb_err(fb_err),
    .fb_last(fb_last)
);
