module cpt_fmt (
    clk,
    rst_n,
    tx_valid,
    tx_data,
    fi_valid,
    fi_data
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  input clk;
  input rst_n;
  input tx_valid;
  input [TX_W-1:0] tx_data;
  output fi_valid;
  output [FI_W-1:0] fi_data;

  assign fi_valid = 0;
  assign fi_data = 0;

endmodule
