module cpt_data_bank (
    clk,
    rst_n,
    tbank,
    parity,
    // head pass
    data_head_s0,
    data_issue_s0,
    data_setway_s0,
    // fill beat, decoded for this bank
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_cols,
    fw_row,
    // read copies
    data_read_en_s0,
    data_row_s1
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TEX_W = CPT_LANES * CPT_TEXELS * TE_W;
  localparam SETWAY_W = CPT_SETWAY_W;
  localparam ROW_W = CPT_DROW_BITS;
  localparam ROWS = CPT_SETS * CPT_WAYS;
  localparam PARITIES = 2;
  localparam PARITY_W = $clog2(PARITIES);
  localparam COLUMN_W = 64;
  localparam COLUMNS = ROW_W / COLUMN_W;

  input clk;
  input rst_n;
  // position of the bank, tied off by cpt_data. these are ports rather than parameters, so
  // that the 16 banks are one module and layout takes one part for all of them
  input [CPT_TBANK_W-1:0] tbank;
  input [PARITY_W-1:0] parity;
  // head pass, its texel entries at their bit positions in the pass record
  input [PD_TEX_LSB+TEX_W-1:PD_TEX_LSB] data_head_s0;
  input data_issue_s0;
  input [CPT_LANES*SETWAY_W-1:0] data_setway_s0;
  // fill beat, decoded for this bank
  input fw_valid;
  input [CPT_TBANK_W-1:0] fw_tbank;
  input [SETWAY_W-1:0] fw_setway;
  input [COLUMNS-1:0] fw_cols;
  input [ROW_W-1:0] fw_row;
  // read copies
  output [CPT_LANES-1:0] data_read_en_s0;
  output [CPT_LANES*ROW_W-1:0] data_row_s1;

  // fill write stage. each bank keeps its own copy, so that a flop drives the pins of one
  // bank's macros only. the stage loads only for a beat that writes the bank, which also keeps
  // synthesis from merging the row registers of the two parities
  wire fill_load = fw_valid & (fw_tbank == tbank) & (|fw_cols);
  reg [COLUMNS-1:0] fill_cols_q;
  reg [SETWAY_W-1:0] fill_setway_q;
  reg [ROW_W-1:0] fill_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_cols_q <= {COLUMNS{1'b0}};
    end else begin
      fill_cols_q <= fill_load ? fw_cols : {COLUMNS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (fill_load) begin
      fill_setway_q <= fw_setway;
      fill_row_q <= fw_row;
    end
  end

  // read copies, one per lane
  genvar lane;
  genvar column;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_copy
      wire [SETWAY_W-1:0] setway = data_setway_s0[lane*SETWAY_W+:SETWAY_W];
      reg used;
      integer t;
      always @(*) begin
        used = 1'b0;
        for (t = 0; t < CPT_TEXELS; t = t + 1) begin
          if (data_head_s0[PD_TEX_LSB+(lane*CPT_TEXELS+t)*TE_W+TE_EN_BIT] &&
              (data_head_s0[PD_TEX_LSB+(lane*CPT_TEXELS+t)*TE_W+TE_TB_LSB+:TE_TB_W] == tbank) &&
              (data_head_s0[PD_TEX_LSB+(lane*CPT_TEXELS+t)*TE_W+TE_PAR_BIT] == parity[0])) begin
            used = 1'b1;
          end
        end
      end
      wire read_en = data_issue_s0 & used;
      assign data_read_en_s0[lane] = read_en;

      // a wrapper per column drives the macro write enable and leaves its mask open, so no
      // flop reaches the 64 mask pins of a macro
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        cpt_ram_1r1w #(
            .DEPTH(ROWS),
            .WIDTH(COLUMN_W)
        ) u_column (
            .clk(clk),
            .rd_en(read_en),
            .rd_addr(setway),
            .rd_data(data_row_s1[lane*ROW_W+column*COLUMN_W+:COLUMN_W]),
            .wr_en(fill_cols_q[column]),
            .wr_addr(fill_setway_q),
            .wr_data(fill_row_q[column*COLUMN_W+:COLUMN_W])
        );
      end
    end
  endgenerate

endmodule
