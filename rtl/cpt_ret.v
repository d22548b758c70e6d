module cpt_ret (
    clk,
    rst_n,
    rs_valid,
    rs_data,
    ret_credit,
    // response port
    resp_valid,
    resp_ready,
    resp_data,
    resp_tag,
    resp_error,
    // slot table
    tag_rd_slot,
    tag_rd_data,
    slot_free,
    slot_head
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam RESP_DATA_W = CPT_RESP_DATA_W;

  input clk;
  input rst_n;
  input rs_valid;
  input [RS_W-1:0] rs_data;
  output ret_credit;
  // response port
  output resp_valid;
  input resp_ready;
  output [CPT_RESP_DATA_W-1:0] resp_data;
  output [CPT_TAG_W-1:0] resp_tag;
  output resp_error;
  // slot table
  output [CPT_SLOT_W-1:0] tag_rd_slot;
  input [CPT_TAG_W-1:0] tag_rd_data;
  output slot_free;
  // read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  input [CPT_SLOT_W-1:0] slot_head;
  // verilator lint_on UNUSEDSIGNAL

  // return queue, bypassed when empty
  wire retq_valid;
  wire [RS_W-1:0] retq_data;
  wire [$clog2(CPT_RETQ_DEPTH+3)-1:0] retq_count;
  wire retq_empty = (retq_count == 0);
  wire ret_out_free;
  wire ret_bypass = rs_valid && retq_empty && ret_out_free;
  wire ret_pop = retq_valid && ret_out_free;

  // full is checked by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire retq_full;
  // verilator lint_on UNUSEDSIGNAL

  cpt_fifo_ram #(
      .DEPTH(CPT_RETQ_DEPTH),
      .WIDTH(RS_W)
  ) u_retq (
      .clk(clk),
      .rst_n(rst_n),
      .push(rs_valid && !ret_bypass),
      .push_data(rs_data),
      .pop(ret_pop),
      .out_valid(retq_valid),
      .out_data(retq_data),
      .full(retq_full),
      .count(retq_count)
  );

  // quad entering the output register
  wire ret_load = ret_bypass || ret_pop;
  wire [RS_W-1:0] ret_load_data = retq_empty ? rs_data : retq_data;
  wire [CPT_SLOT_W-1:0] ret_load_slot = ret_load_data[RS_SLOT_LSB+:CPT_SLOT_W];
  wire ret_load_err = ret_load_data[RS_ERR_BIT];
  wire [RESP_DATA_W-1:0] ret_load_quad = ret_load_data[RS_DATA_LSB+:RESP_DATA_W];

  assign tag_rd_slot = ret_load_slot;

  // output register
  reg resp_valid_q;
  reg resp_error_q;
  reg [CPT_TAG_W-1:0] resp_tag_q;
  reg [RESP_DATA_W-1:0] resp_data_q;

  wire ret_handshake = resp_valid_q && resp_ready;
  assign ret_out_free = !resp_valid_q || resp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      resp_error_q <= 1'b0;
      resp_tag_q   <= {CPT_TAG_W{1'b0}};
    end else begin
      if (ret_load) begin
        resp_valid_q <= 1'b1;
        resp_error_q <= ret_load_err;
        resp_tag_q   <= tag_rd_data;
      end else if (resp_ready) begin
        resp_valid_q <= 1'b0;
      end
    end
  end

  // error quads leave with zero data whatever the record holds
  always @(posedge clk) begin
    if (ret_load) begin
      resp_data_q <= ret_load_err ? {RESP_DATA_W{1'b0}} : ret_load_quad;
    end
  end

  assign resp_valid = resp_valid_q;
  assign resp_data  = resp_data_q;
  assign resp_tag   = resp_tag_q;
  assign resp_error = resp_error_q;

  // slot release and credit return
  assign slot_free  = ret_handshake;
  assign ret_credit = ret_handshake;

endmodule
