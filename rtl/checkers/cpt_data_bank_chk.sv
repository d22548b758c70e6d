module cpt_data_bank_chk (
    clk,
    rst_n,
    tbank,
    parity,
    head_tex,
    issue,
    read_setway,
    fw_valid,
    fw_tbank,
    fw_setway,
    fw_cols,
    fw_row,
    read_en,
    column_rd_en,
    column_rd_addr,
    column_wr_en,
    column_wr_addr,
    column_wr_data
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int TEX_W = CPT_LANES * CPT_TEXELS * TE_W;
  localparam int SETWAY_W = CPT_SETWAY_W;
  localparam int ROW_W = CPT_DROW_BITS;
  localparam int COLUMN_W = 64;
  localparam int COLUMNS = ROW_W / COLUMN_W;
  localparam int MACROS = CPT_LANES * COLUMNS;

  input logic clk;
  input logic rst_n;
  input logic [CPT_TBANK_W-1:0] tbank;
  input logic parity;
  input logic [TEX_W-1:0] head_tex;
  input logic issue;
  input logic [CPT_LANES*SETWAY_W-1:0] read_setway;
  input logic fw_valid;
  input logic [CPT_TBANK_W-1:0] fw_tbank;
  input logic [SETWAY_W-1:0] fw_setway;
  input logic [COLUMNS-1:0] fw_cols;
  input logic [ROW_W-1:0] fw_row;
  input logic [CPT_LANES-1:0] read_en;
  // column wrapper ports, copy by copy, at lane * COLUMNS + column
  input logic [MACROS-1:0] column_rd_en;
  input logic [MACROS*SETWAY_W-1:0] column_rd_addr;
  input logic [MACROS-1:0] column_wr_en;
  input logic [MACROS*SETWAY_W-1:0] column_wr_addr;
  input logic [MACROS*COLUMN_W-1:0] column_wr_data;

  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // low in reset and at the first edge after it
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!out_of_reset);

  // beat of the previous cycle, due in the macros at this edge
  logic beat_valid;
  logic [COLUMNS-1:0] beat_cols;
  logic [SETWAY_W-1:0] beat_setway;
  logic [ROW_W-1:0] beat_row;

  always_ff @(posedge clk) begin
    beat_valid  <= fw_valid && (fw_tbank == tbank);
    beat_cols   <= fw_cols;
    beat_setway <= fw_setway;
    beat_row    <= fw_row;
  end

  // an enabled texel of the lane names this tag bank and parity
  function automatic logic lane_names_bank(input logic [TEX_W-1:0] tex, input int copy);
    logic names = 1'b0;
    for (int texel = 0; texel < CPT_TEXELS; texel++) begin
      logic [TE_W-1:0] entry = tex[(copy*CPT_TEXELS+texel)*TE_W+:TE_W];
      if (entry[TE_EN_BIT] && (entry[TE_TB_LSB+:TE_TB_W] == tbank) &&
          (entry[TE_PAR_BIT] == parity)) begin
        names = 1'b1;
      end
    end
    return names;
  endfunction

  // a copy reads, in any column, a row that it writes, in any column, at the same edge
  function automatic logic copy_reads_written_row(input int copy, input logic same_row);
    logic meets = 1'b0;
    for (int read_column = 0; read_column < COLUMNS; read_column++) begin
      for (int write_column = 0; write_column < COLUMNS; write_column++) begin
        int read_macro = copy * COLUMNS + read_column;
        int write_macro = copy * COLUMNS + write_column;
        logic [SETWAY_W-1:0] read_row = column_rd_addr[read_macro*SETWAY_W+:SETWAY_W];
        logic [SETWAY_W-1:0] write_row = column_wr_addr[write_macro*SETWAY_W+:SETWAY_W];
        if (column_rd_en[read_macro] && column_wr_en[write_macro] &&
            ((read_row == write_row) == same_row)) begin
          meets = 1'b1;
        end
      end
    end
    return meets;
  endfunction

  // reset: no macro is read or written in reset or at the first edge after it
  a_quiet_in_reset :
  assert property (disable iff (!reset_seen)
                   !out_of_reset |-> column_wr_en == '0 && column_rd_en == '0 && read_en == '0)
  else $error("cpt_data_bank: macro access in reset or at the first edge after it");

  genvar lane;
  genvar column;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_copy
      wire [SETWAY_W-1:0] setway = read_setway[lane*SETWAY_W+:SETWAY_W];

      // read rule: a copy reads one row, in all four columns, exactly when the pass issues
      // and one of its lane's enabled texels names this bank
      a_read_decode :
      assert property (read_en[lane] == (issue && lane_names_bank(head_tex, lane)))
      else
        $error("cpt_data_bank: read enable of copy %0d differs from the texels of the pass", lane);

      // a read never meets the write of its own row, on any copy
      a_read_not_written :
      assert property (!copy_reads_written_row(lane, 1'b1))
      else $error("cpt_data_bank: copy %0d reads the row that its fill write stage writes", lane);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam int MACRO = lane * COLUMNS + column;
        wire wr_en = column_wr_en[MACRO];
        wire [SETWAY_W-1:0] wr_addr = column_wr_addr[MACRO*SETWAY_W+:SETWAY_W];
        wire [COLUMN_W-1:0] wr_data = column_wr_data[MACRO*COLUMN_W+:COLUMN_W];
        wire rd_en = column_rd_en[MACRO];
        wire [SETWAY_W-1:0] rd_addr = column_rd_addr[MACRO*SETWAY_W+:SETWAY_W];

        a_read_column :
        assert property (rd_en == read_en[lane]);
        a_read_row :
        assert property (rd_en |-> rd_addr == setway);

        // fill writes: each macro is written once per beat of this bank that names its column,
        // at the edge after the beat, with the beat's row and data held by the stage
        a_write_once :
        assert property (wr_en == (beat_valid && beat_cols[column]))
        else $error("cpt_data_bank: column %0d of copy %0d written without its beat", column, lane);
        a_write_from_stage :
        assert property (wr_en |-> wr_addr == beat_setway &&
                         wr_data == beat_row[column*COLUMN_W+:COLUMN_W])
        else $error("cpt_data_bank: column %0d of copy %0d written off its beat", column, lane);
      end
    end
  endgenerate

  // fill write beside a read of another row of the bank
  logic write_beside_read;

  always_comb begin
    write_beside_read = 1'b0;
    for (int copy = 0; copy < CPT_LANES; copy++) begin
      if (copy_reads_written_row(copy, 1'b0)) write_beside_read = 1'b1;
    end
  end

  cover property (write_beside_read);

endmodule

bind cpt_data_bank cpt_data_bank_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tbank(tbank),
    .parity(parity[0]),
    .head_tex(data_head_s0),
    .issue(data_issue_s0),
    .read_setway(data_setway_s0),
    .fw_valid(fw_valid),
    .fw_tbank(fw_tbank),
    .fw_setway(fw_setway),
    .fw_cols(fw_cols),
    .fw_row(fw_row),
    .read_en(data_read_en_s0),
    .column_rd_en({
      g_copy[3].g_column[3].u_column.rd_en,
      g_copy[3].g_column[2].u_column.rd_en,
      g_copy[3].g_column[1].u_column.rd_en,
      g_copy[3].g_column[0].u_column.rd_en,
      g_copy[2].g_column[3].u_column.rd_en,
      g_copy[2].g_column[2].u_column.rd_en,
      g_copy[2].g_column[1].u_column.rd_en,
      g_copy[2].g_column[0].u_column.rd_en,
      g_copy[1].g_column[3].u_column.rd_en,
      g_copy[1].g_column[2].u_column.rd_en,
      g_copy[1].g_column[1].u_column.rd_en,
      g_copy[1].g_column[0].u_column.rd_en,
      g_copy[0].g_column[3].u_column.rd_en,
      g_copy[0].g_column[2].u_column.rd_en,
      g_copy[0].g_column[1].u_column.rd_en,
      g_copy[0].g_column[0].u_column.rd_en
    }),
    .column_rd_addr({
      g_copy[3].g_column[3].u_column.rd_addr,
      g_copy[3].g_column[2].u_column.rd_addr,
      g_copy[3].g_column[1].u_column.rd_addr,
      g_copy[3].g_column[0].u_column.rd_addr,
      g_copy[2].g_column[3].u_column.rd_addr,
      g_copy[2].g_column[2].u_column.rd_addr,
      g_copy[2].g_column[1].u_column.rd_addr,
      g_copy[2].g_column[0].u_column.rd_addr,
      g_copy[1].g_column[3].u_column.rd_addr,
      g_copy[1].g_column[2].u_column.rd_addr,
      g_copy[1].g_column[1].u_column.rd_addr,
      g_copy[1].g_column[0].u_column.rd_addr,
      g_copy[0].g_column[3].u_column.rd_addr,
      g_copy[0].g_column[2].u_column.rd_addr,
      g_copy[0].g_column[1].u_column.rd_addr,
      g_copy[0].g_column[0].u_column.rd_addr
    }),
    .column_wr_en({
      g_copy[3].g_column[3].u_column.wr_en,
      g_copy[3].g_column[2].u_column.wr_en,
      g_copy[3].g_column[1].u_column.wr_en,
      g_copy[3].g_column[0].u_column.wr_en,
      g_copy[2].g_column[3].u_column.wr_en,
      g_copy[2].g_column[2].u_column.wr_en,
      g_copy[2].g_column[1].u_column.wr_en,
      g_copy[2].g_column[0].u_column.wr_en,
      g_copy[1].g_column[3].u_column.wr_en,
      g_copy[1].g_column[2].u_column.wr_en,
      g_copy[1].g_column[1].u_column.wr_en,
      g_copy[1].g_column[0].u_column.wr_en,
      g_copy[0].g_column[3].u_column.wr_en,
      g_copy[0].g_column[2].u_column.wr_en,
      g_copy[0].g_column[1].u_column.wr_en,
      g_copy[0].g_column[0].u_column.wr_en
    }),
    .column_wr_addr({
      g_copy[3].g_column[3].u_column.wr_addr,
      g_copy[3].g_column[2].u_column.wr_addr,
      g_copy[3].g_column[1].u_column.wr_addr,
      g_copy[3].g_column[0].u_column.wr_addr,
      g_copy[2].g_column[3].u_column.wr_addr,
      g_copy[2].g_column[2].u_column.wr_addr,
      g_copy[2].g_column[1].u_column.wr_addr,
      g_copy[2].g_column[0].u_column.wr_addr,
      g_copy[1].g_column[3].u_column.wr_addr,
      g_copy[1].g_column[2].u_column.wr_addr,
      g_copy[1].g_column[1].u_column.wr_addr,
      g_copy[1].g_column[0].u_column.wr_addr,
      g_copy[0].g_column[3].u_column.wr_addr,
      g_copy[0].g_column[2].u_column.wr_addr,
      g_copy[0].g_column[1].u_column.wr_addr,
      g_copy[0].g_column[0].u_column.wr_addr
    }),
    .column_wr_data({
      g_copy[3].g_column[3].u_column.wr_data,
      g_copy[3].g_column[2].u_column.wr_data,
      g_copy[3].g_column[1].u_column.wr_data,
      g_copy[3].g_column[0].u_column.wr_data,
      g_copy[2].g_column[3].u_column.wr_data,
      g_copy[2].g_column[2].u_column.wr_data,
      g_copy[2].g_column[1].u_column.wr_data,
      g_copy[2].g_column[0].u_column.wr_data,
      g_copy[1].g_column[3].u_column.wr_data,
      g_copy[1].g_column[2].u_column.wr_data,
      g_copy[1].g_column[1].u_column.wr_data,
      g_copy[1].g_column[0].u_column.wr_data,
      g_copy[0].g_column[3].u_column.wr_data,
      g_copy[0].g_column[2].u_column.wr_data,
      g_copy[0].g_column[1].u_column.wr_data,
      g_copy[0].g_column[0].u_column.wr_data
    })
);
