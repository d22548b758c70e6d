module cpt_filt (
    clk,
    rst_n,
    fi_valid,
    fi_data,
    rs_valid,
    rs_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input fi_valid;
  input [FI_W-1:0] fi_data;
  output rs_valid;
  output [RS_W-1:0] rs_data;

  assign rs_valid = 0;
  assign rs_data = 0;

endmodule
