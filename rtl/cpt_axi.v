module cpt_axi (
    clk,
    rst_n,
    // axi4 read master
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
    // descriptor reads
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
    // fills
    fr_valid,
    fr_ready,
    fr_id,
    fr_line,
    fb_valid,
    fb_id,
    fb_data,
    fb_err,
    fb_last,
    // apb4 slave
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    // register outputs
    reg_tex_base,
    reg_smp_base,
    inv_tex,
    inv_smp,
    inv_texel,
    reg_param,
    // status and error events
    slots_used,
    err_tex_read,
    err_smp_read,
    err_tex_bad,
    err_smp_bad,
    err_fill
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  parameter ADDR_W = CPT_AXI_ADDR_W;
  parameter DATA_W = CPT_AXI_DATA_W;
  parameter ID_W = CPT_AXI_ID_W;
  parameter LINE_ADDR_W = CPT_LINE_ADDR_W;
  parameter FILL_IDS = CPT_TRACKERS;
  parameter [ID_W-1:0] DESC_ID_TEX = CPT_DESC_ID_TEX;
  parameter [ID_W-1:0] DESC_ID_SMP = CPT_DESC_ID_SMP;
  parameter DESC_SLOT_W = CPT_DESC_SLOT_W;

  input clk;
  input rst_n;
  // axi4 read master
  output [ID_W-1:0] m_axi_arid;
  output [ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [ID_W-1:0] m_axi_rid;
  input [DATA_W-1:0] m_axi_rdata;
  // only rresp[1] separates errors from okay and exokay
  // verilator lint_off UNUSEDSIGNAL
  input [1:0] m_axi_rresp;
  // verilator lint_on UNUSEDSIGNAL
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;
  // descriptor reads
  input dr_valid;
  output dr_ready;
  input [ADDR_W-1:0] dr_addr;
  input dr_kind;
  input [DESC_SLOT_W-1:0] dr_slot;
  output dd_valid;
  output dd_kind;
  output [DESC_SLOT_W-1:0] dd_slot;
  output [DATA_W-1:0] dd_data;
  output dd_last;
  output dd_err;
  // fills
  input fr_valid;
  output fr_ready;
  input [ID_W-1:0] fr_id;
  input [LINE_ADDR_W-1:0] fr_line;
  output fb_valid;
  output [ID_W-1:0] fb_id;
  output [DATA_W-1:0] fb_data;
  output fb_err;
  output fb_last;
  // apb4 slave
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [CPT_APB_ADDR_W-1:0] s_apb_paddr;
  input [CPT_APB_DATA_W-1:0] s_apb_pwdata;
  input [3:0] s_apb_pstrb;
  input [2:0] s_apb_pprot;
  output [CPT_APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;
  // register outputs
  output [CPT_TABLE_BASE_W-1:0] reg_tex_base;
  output [CPT_TABLE_BASE_W-1:0] reg_smp_base;
  output inv_tex;
  output inv_smp;
  output inv_texel;
  output [CPT_PARAMS_W-1:0] reg_param;
  // status and error events
  input [CPT_SLOT_COUNT_W-1:0] slots_used;
  input err_tex_read;
  input err_smp_read;
  input err_tex_bad;
  input err_smp_bad;
  input err_fill;

  localparam AR_LEN_W = 8;
  localparam AR_LINE_OFFSET_W = ADDR_W - LINE_ADDR_W;
  localparam [AR_LEN_W-1:0] AR_LEN_LINE = 8'd1;
  localparam [AR_LEN_W-1:0] AR_LEN_TEX = 8'd1;
  localparam [AR_LEN_W-1:0] AR_LEN_SMP = 8'd0;
  localparam [2:0] AR_SIZE_32B = 3'b101;
  localparam [1:0] AR_BURST_INCR = 2'b01;
  localparam [3:0] AR_CACHE_MODIFIABLE = 4'b0010;
  localparam [2:0] AR_PROT_DATA = 3'b000;
  localparam IDS = 1 << ID_W;
  localparam DESC_ID_PAD_W = ID_W - DESC_SLOT_W;

  // request arbitration, descriptor reads first
  reg ar_open_q;
  reg ar_desc_valid_q;
  reg ar_skid_valid_q;

  assign dr_ready = ar_open_q && !ar_desc_valid_q;
  assign fr_ready = ar_open_q && !ar_desc_valid_q && !ar_skid_valid_q && !dr_valid;

  wire ar_take_desc = dr_valid && dr_ready;
  wire ar_take_fill = fr_valid && fr_ready;
  wire ar_take = ar_take_desc || ar_take_fill;

  wire [ID_W-1:0] desc_id = (dr_kind ? DESC_ID_SMP : DESC_ID_TEX) |
      {{DESC_ID_PAD_W{1'b0}}, dr_slot};
  wire [AR_LEN_W-1:0] desc_len = dr_kind ? AR_LEN_SMP : AR_LEN_TEX;
  wire [ADDR_W-1:0] fill_addr = {fr_line, {AR_LINE_OFFSET_W{1'b0}}};

  // ar output stage with a descriptor hold entry and a fill skid entry, which keep
  // m_axi_arready out of the ready paths into cpt_desc and cpt_tag. the hold entry loads
  // first, so a descriptor read passes every fill that is not yet on ar
  reg ar_valid_q;
  reg [ID_W-1:0] ar_id_q;
  reg [ADDR_W-1:0] ar_addr_q;
  reg [AR_LEN_W-1:0] ar_len_q;
  reg [ID_W-1:0] ar_desc_id_q;
  reg [ADDR_W-1:0] ar_desc_addr_q;
  reg [AR_LEN_W-1:0] ar_desc_len_q;
  reg [ID_W-1:0] ar_skid_id_q;
  reg [ADDR_W-1:0] ar_skid_addr_q;

  wire ar_handshake = ar_valid_q && m_axi_arready;
  wire ar_out_free = !ar_valid_q || m_axi_arready;
  wire ar_load_desc = ar_out_free && ar_desc_valid_q;
  wire ar_load_skid = ar_out_free && ar_skid_valid_q && !ar_desc_valid_q && !ar_take_desc;
  wire ar_load_new = ar_out_free && ar_take;
  wire ar_park_desc = ar_take_desc && !ar_out_free;
  wire ar_park_fill = ar_take_fill && !ar_out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_open_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_desc_valid_q <= 1'b0;
      ar_skid_valid_q <= 1'b0;
      ar_id_q <= {ID_W{1'b0}};
      ar_len_q <= {AR_LEN_W{1'b0}};
      ar_desc_id_q <= {ID_W{1'b0}};
      ar_desc_len_q <= {AR_LEN_W{1'b0}};
      ar_skid_id_q <= {ID_W{1'b0}};
    end else begin
      ar_open_q <= 1'b1;

      if (ar_out_free) begin
        ar_valid_q <= ar_desc_valid_q || ar_skid_valid_q || ar_take;
      end
      if (ar_load_desc) begin
        ar_id_q  <= ar_desc_id_q;
        ar_len_q <= ar_desc_len_q;
      end else if (ar_load_skid) begin
        ar_id_q  <= ar_skid_id_q;
        ar_len_q <= AR_LEN_LINE;
      end else if (ar_load_new && ar_take_desc) begin
        ar_id_q  <= desc_id;
        ar_len_q <= desc_len;
      end else if (ar_load_new) begin
        ar_id_q  <= fr_id;
        ar_len_q <= AR_LEN_LINE;
      end

      if (ar_park_desc) begin
        ar_desc_valid_q <= 1'b1;
        ar_desc_id_q <= desc_id;
        ar_desc_len_q <= desc_len;
      end else if (ar_load_desc) begin
        ar_desc_valid_q <= 1'b0;
      end

      if (ar_park_fill) begin
        ar_skid_valid_q <= 1'b1;
        ar_skid_id_q <= fr_id;
      end else if (ar_load_skid) begin
        ar_skid_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load_desc) begin
      ar_addr_q <= ar_desc_addr_q;
    end else if (ar_load_skid) begin
      ar_addr_q <= ar_skid_addr_q;
    end else if (ar_load_new && ar_take_desc) begin
      ar_addr_q <= dr_addr;
    end else if (ar_load_new) begin
      ar_addr_q <= fill_addr;
    end
    if (ar_park_desc) begin
      ar_desc_addr_q <= dr_addr;
    end
    if (ar_park_fill) begin
      ar_skid_addr_q <= fill_addr;
    end
  end

  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = AR_SIZE_32B;
  assign m_axi_arburst = AR_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AR_CACHE_MODIFIABLE;
  assign m_axi_arprot = AR_PROT_DATA;
  assign m_axi_arvalid = ar_valid_q;

  // read beat register
  reg r_ready_q;
  reg r_valid_q;
  reg [ID_W-1:0] r_id_q;
  reg r_err_q;
  reg r_last_q;
  reg [DATA_W-1:0] r_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q <= {ID_W{1'b0}};
      r_err_q <= 1'b0;
      r_last_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= m_axi_rvalid && r_ready_q;
      if (m_axi_rvalid && r_ready_q) begin
        r_id_q   <= m_axi_rid;
        r_err_q  <= m_axi_rresp[1];
        r_last_q <= m_axi_rlast;
      end
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && r_ready_q) begin
      r_data_q <= m_axi_rdata;
    end
  end

  assign m_axi_rready = r_ready_q;

  // outstanding ids
  reg [IDS-1:0] id_busy_q;
  wire r_known = id_busy_q[r_id_q];
  wire r_accept = r_valid_q && r_known;
  wire r_to_desc = (r_id_q >= DESC_ID_TEX);
  wire r_to_fill = (r_id_q < FILL_IDS);
  wire [IDS-1:0] id_set = ar_handshake ? ({{(IDS - 1) {1'b0}}, 1'b1} << ar_id_q) : {IDS{1'b0}};
  wire [IDS-1:0] id_clear = (r_accept && r_last_q) ? ({{(IDS - 1) {1'b0}}, 1'b1} << r_id_q) :
      {IDS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= {IDS{1'b0}};
    end else begin
      id_busy_q <= (id_busy_q & ~id_clear) | id_set;
    end
  end

  // beat routing by id
  assign fb_valid = r_accept && r_to_fill;
  assign fb_id = r_id_q;
  assign fb_data = r_data_q;
  assign fb_err = r_err_q;
  assign fb_last = r_last_q;

  assign dd_valid = r_accept && r_to_desc;
  assign dd_kind = (r_id_q >= DESC_ID_SMP);
  assign dd_slot = r_id_q[DESC_SLOT_W-1:0];
  assign dd_data = r_data_q;
  assign dd_last = r_last_q;
  assign dd_err = r_err_q;

  // register block
  cpt_apb_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .reg_tex_base(reg_tex_base),
      .reg_smp_base(reg_smp_base),
      .inv_tex(inv_tex),
      .inv_smp(inv_smp),
      .inv_texel(inv_texel),
      .reg_param(reg_param),
      .slots_used(slots_used),
      .err_tex_read(err_tex_read),
      .err_smp_read(err_smp_read),
      .err_tex_bad(err_tex_bad),
      .err_smp_bad(err_smp_bad),
      .err_fill(err_fill)
  );

endmodule
