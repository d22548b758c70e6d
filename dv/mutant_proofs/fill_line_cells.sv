module fill_line_cells (
    clk,
    rst_n,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_beat,
    fw_eclass,
    line_tbank,
    line_setway,
    cells
);

  `include "cpt_defs.vh"

  localparam COLUMNS = 4;
  localparam PARITIES = 2;
  localparam CELLS = PARITIES * COLUMNS;

  input clk;
  input rst_n;
  input fw_valid;
  input [CPT_TBANK_W-1:0] fw_tbank;
  input [CPT_SETWAY_W-1:0] fw_setway;
  input fw_beat;
  input [CPT_ECLASS_W-1:0] fw_eclass;
  input [CPT_TBANK_W-1:0] line_tbank;
  input [CPT_SETWAY_W-1:0] line_setway;
  output [CELLS-1:0] cells;

  // cells of a beat, bit parity * 4 + column: a 4-byte beat carries one half of each row,
  // a wider beat one whole row
  wire wide = (fw_eclass != CPT_ELEM_4B);
  wire [COLUMNS-1:0] half = fw_beat ? 4'b1100 : 4'b0011;
  wire [CELLS-1:0] beat_cells = wide ? (fw_beat ? 8'hf0 : 8'h0f) : {half, half};
  wire hit = fw_valid && (fw_tbank == line_tbank) && (fw_setway == line_setway);

  // 64-bit cells of the line written on fw since the reset ended
  reg [CELLS-1:0] cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_q <= {CELLS{1'b0}};
    end else if (hit) begin
      cells_q <= cells_q | beat_cells;
    end
  end

  assign cells = cells_q;

endmodule
