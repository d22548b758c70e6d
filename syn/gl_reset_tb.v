`timescale 1ns / 1ps

module cpt_gl_reset_tb;

  localparam integer HALF_PERIOD = 1;
  localparam integer RESET_CYCLES = 4;
  localparam integer OPEN_EDGE = 3;
  localparam integer LAST_EDGE = 40;
  localparam integer MAX_REPORTS = 40;

  reg clk;
  reg rst_n;

  wire req_ready;
  wire resp_valid;
  wire [255:0] resp_data;
  wire [11:0] resp_tag;
  wire resp_error;
  wire [6:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  integer errors;
  integer edge_count;

  // the netlist starts from unknown state, and every input but the clock and the reset is idle
  cpt_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(1'b0),
      .req_ready(req_ready),
      .req_u(128'd0),
      .req_v(128'd0),
      .req_r(128'd0),
      .req_deriv_explicit(1'b0),
      .req_dudx(128'd0),
      .req_dvdx(128'd0),
      .req_drdx(128'd0),
      .req_dudy(128'd0),
      .req_dvdy(128'd0),
      .req_drdy(128'd0),
      .req_lod_explicit(1'b0),
      .req_lod(16'd0),
      .req_tex(8'd0),
      .req_smp(8'd0),
      .req_ref(128'd0),
      .req_tag(12'd0),
      .resp_valid(resp_valid),
      .resp_ready(1'b1),
      .resp_data(resp_data),
      .resp_tag(resp_tag),
      .resp_error(resp_error),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid(7'd0),
      .m_axi_rdata(256'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(12'd0),
      .s_apb_pwdata(32'd0),
      .s_apb_pstrb(4'd0),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  task check;
    input [8*24-1:0] name;
    input value;
    input expected;
    begin
      if (value !== expected) begin
        if (errors < MAX_REPORTS)
          $display(
              "gl reset: %0s is %b at edge %0d, expected %b", name, value, edge_count, expected
          );
        errors = errors + 1;
      end
    end
  endtask

  task check_known;
    input [8*24-1:0] name;
    input value;
    begin
      if (value === 1'bx) begin
        if (errors < MAX_REPORTS)
          $display("gl reset: %0s has an unknown bit at edge %0d", name, edge_count);
        errors = errors + 1;
      end
    end
  endtask

  // control outputs of every unit, seen at its instance whether it is rtl or netlist
  task check_units;
    begin
      check_known("u_rst_sync.rst_sync_n", ^u_dut.u_rst_sync.rst_sync_n);
      check_known("u_req.req_ready", ^u_dut.u_req.req_ready);
      check_known("u_req.rq_valid", ^u_dut.u_req.rq_valid);
      check_known("u_req.cr_valid", ^u_dut.u_req.cr_valid);
      check_known("u_req.slot_head", ^u_dut.u_req.slot_head);
      check_known("u_req.slots_used", ^u_dut.u_req.slots_used);
      check_known("u_cube.cube_valid", ^u_dut.u_cube.cube_valid);
      check_known("u_desc.rq_credit", ^u_dut.u_desc.rq_credit);
      check_known("u_desc.qd_valid", ^u_dut.u_desc.qd_valid);
      check_known("u_desc.dr_valid", ^u_dut.u_desc.dr_valid);
      check_known("u_desc.err_tex_read", ^u_dut.u_desc.err_tex_read);
      check_known("u_desc.err_smp_read", ^u_dut.u_desc.err_smp_read);
      check_known("u_desc.err_tex_bad", ^u_dut.u_desc.err_tex_bad);
      check_known("u_desc.err_smp_bad", ^u_dut.u_desc.err_smp_bad);
      check_known("u_aniso.cube_pop", ^u_dut.u_aniso.cube_pop);
      check_known("u_aniso.qa_valid", ^u_dut.u_aniso.qa_valid);
      check_known("u_probe.qq_credit", ^u_dut.u_probe.qq_credit);
      check_known("u_probe.pc_valid", ^u_dut.u_probe.pc_valid);
      check_known("u_addr.pq_credit", ^u_dut.u_addr.pq_credit);
      check_known("u_addr.ps_valid", ^u_dut.u_addr.ps_valid);
      check_known("u_tag.ps_ready", ^u_dut.u_tag.ps_ready);
      check_known("u_tag.pd_valid", ^u_dut.u_tag.pd_valid);
      check_known("u_tag.line_pend", ^u_dut.u_tag.line_pend);
      check_known("u_tag.line_err", ^u_dut.u_tag.line_err);
      check_known("u_tag.fr_valid", ^u_dut.u_tag.fr_valid);
      check_known("u_tag.fw_valid", ^u_dut.u_tag.fw_valid);
      check_known("u_tag.err_fill", ^u_dut.u_tag.err_fill);
      check_known("u_data.pd_credit", ^u_dut.u_data.pd_credit);
      check_known("u_data.rel_valid", ^u_dut.u_data.rel_valid);
      check_known("u_data.tx_valid", ^u_dut.u_data.tx_valid);
      check_known("u_fmt.fi_valid", ^u_dut.u_fmt.fi_valid);
      check_known("u_filt.rs_valid", ^u_dut.u_filt.rs_valid);
      check_known("u_ret.ret_credit", ^u_dut.u_ret.ret_credit);
      check_known("u_ret.resp_valid", ^u_dut.u_ret.resp_valid);
      check_known("u_ret.slot_free", ^u_dut.u_ret.slot_free);
      check_known("u_axi.m_axi_arvalid", ^u_dut.u_axi.m_axi_arvalid);
      check_known("u_axi.m_axi_rready", ^u_dut.u_axi.m_axi_rready);
      check_known("u_axi.s_apb_pready", ^u_dut.u_axi.s_apb_pready);
      check_known("u_axi.dr_ready", ^u_dut.u_axi.dr_ready);
      check_known("u_axi.dd_valid", ^u_dut.u_axi.dd_valid);
      check_known("u_axi.fr_ready", ^u_dut.u_axi.fr_ready);
      check_known("u_axi.fb_valid", ^u_dut.u_axi.fb_valid);
      check_known("u_axi.inv_tex", ^u_dut.u_axi.inv_tex);
      check_known("u_axi.inv_smp", ^u_dut.u_axi.inv_smp);
      check_known("u_axi.inv_texel", ^u_dut.u_axi.inv_texel);
      check_known("u_axi.reg_tex_base", ^u_dut.u_axi.reg_tex_base);
      check_known("u_axi.reg_smp_base", ^u_dut.u_axi.reg_smp_base);
      check_known("u_axi.reg_param", ^u_dut.u_axi.reg_param);
    end
  endtask

  // ports open at the spec's edge 3 and stay closed before it
  task check_ports;
    input open;
    begin
      check("req_ready", req_ready, open);
      check("m_axi_rready", m_axi_rready, open);
      check("s_apb_pready", s_apb_pready, open);
      check("resp_valid", resp_valid, 1'b0);
      check("m_axi_arvalid", m_axi_arvalid, 1'b0);
      if (open && (^s_apb_pslverr === 1'bx)) begin
        if (errors < MAX_REPORTS)
          $display(
              "gl reset: s_apb_pslverr is %b at edge %0d with s_apb_pready high",
              s_apb_pslverr,
              edge_count
          );
        errors = errors + 1;
      end
      check_units;
    end
  endtask

  always #HALF_PERIOD clk = ~clk;

  initial begin
    errors = 0;
    edge_count = -RESET_CYCLES;
    clk = 1'b0;
    rst_n = 1'bx;

    // asynchronous assertion from unknown state
    #(HALF_PERIOD / 2.0);
    rst_n = 1'b0;
    #(HALF_PERIOD / 4.0);
    check_ports(1'b0);
    // edges in reset count up to 0
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      edge_count = edge_count + 1;
      #(HALF_PERIOD / 2.0);
      check_ports(1'b0);
    end

    // release between edges, then count from the first edge with rst_n high
    @(negedge clk);
    rst_n = 1'b1;
    while (edge_count < LAST_EDGE) begin
      @(posedge clk);
      edge_count = edge_count + 1;
      #(HALF_PERIOD / 2.0);
      check_ports(edge_count >= OPEN_EDGE);
    end

    if (errors == 0) begin
      $display(
          "gl reset: pass, control outputs of the block and its units known from reset, ports open at edge %0d",
          OPEN_EDGE);
      $finish;
    end
    $display("gl reset: FAIL, %0d checks", errors);
    $fatal(1);
  end

endmodule
