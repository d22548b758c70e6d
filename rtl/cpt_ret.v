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

  input clk;
  input rst_n;
  input rs_valid;
  input [RS_W-1:0] rs_data;
  output ret_credit;
  // response port
  output resp_valid;
  input resp_ready;
  output [255:0] resp_data;
  output [11:0] resp_tag;
  output resp_error;
  // slot table
  output [7:0] tag_rd_slot;
  input [11:0] tag_rd_data;
  output slot_free;
  input [7:0] slot_head;

  assign ret_credit = 0;
  assign resp_valid = 0;
  assign resp_data = 0;
  assign resp_tag = 0;
  assign resp_error = 0;
  assign tag_rd_slot = 0;
  assign slot_free = 0;

endmodule
