module cpt_addr_split (
    clk,
    rst_n,
    push,
    push_slot,
    push_err,
    push_first,
    push_last,
    push_last_pass,
    push_wide,
    push_sb,
    push_en,
    push_pass,
    push_line,
    push_set,
    push_tbank,
    push_bank,
    push_pos,
    credit,
    ps_valid,
    ps_data,
    ps_ready
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TEXELS = CPT_LANES * CPT_TEXELS;
  localparam PASS_W = 2;
  localparam LINE_W = CPT_LINE_ADDR_W;
  localparam SET_W = CPT_SET_W;
  localparam TBANK_W = 3;
  localparam BANK_W = 4;

  // pass queue entry
  localparam PE_SLOT_LSB = 0;
  localparam PE_ERR_BIT = PE_SLOT_LSB + CPT_SLOT_W;
  localparam PE_FIRST_BIT = PE_ERR_BIT + 1;
  localparam PE_LAST_BIT = PE_FIRST_BIT + 1;
  localparam PE_LPASS_LSB = PE_LAST_BIT + 1;
  localparam PE_WIDE_BIT = PE_LPASS_LSB + PASS_W;
  localparam PE_SB_LSB = PE_WIDE_BIT + 1;
  localparam PE_EN_LSB = PE_SB_LSB + SB_W;
  localparam PE_PASS_LSB = PE_EN_LSB + TEXELS;
  localparam PE_LINE_LSB = PE_PASS_LSB + TEXELS * PASS_W;
  localparam PE_SET_LSB = PE_LINE_LSB + TEXELS * LINE_W;
  localparam PE_TBANK_LSB = PE_SET_LSB + TEXELS * SET_W;
  localparam PE_BANK_LSB = PE_TBANK_LSB + TEXELS * TBANK_W;
  localparam PE_POS_LSB = PE_BANK_LSB + TEXELS * BANK_W;
  localparam PE_W = PE_POS_LSB + TEXELS;

  input clk;
  input rst_n;
  input push;
  input [CPT_SLOT_W-1:0] push_slot;
  input push_err;
  input push_first;
  input push_last;
  input [PASS_W-1:0] push_last_pass;
  input push_wide;
  input [SB_W-1:0] push_sb;
  input [TEXELS-1:0] push_en;
  input [TEXELS*PASS_W-1:0] push_pass;
  input [TEXELS*LINE_W-1:0] push_line;
  input [TEXELS*SET_W-1:0] push_set;
  input [TEXELS*TBANK_W-1:0] push_tbank;
  input [TEXELS*BANK_W-1:0] push_bank;
  input [TEXELS-1:0] push_pos;
  output credit;
  output ps_valid;
  output [PS_W-1:0] ps_data;
  input ps_ready;

  // queue
  wire [PE_W-1:0] push_entry = {
    push_pos,
    push_bank,
    push_tbank,
    push_set,
    push_line,
    push_pass,
    push_en,
    push_sb,
    push_wide,
    push_last_pass,
    push_last,
    push_first,
    push_err,
    push_slot
  };

  wire head_valid;
  wire [PE_W-1:0] head;
  // full is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  wire [$clog2(CPT_PQ_DEPTH+3)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_pop;

  cpt_fifo_ram #(
      .DEPTH(CPT_PQ_DEPTH),
      .WIDTH(PE_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_entry),
      .pop(head_pop),
      .out_valid(head_valid),
      .out_data(head),
      .full(queue_full),
      .count(queue_count)
  );

  // head fields
  wire [TEXELS-1:0] head_en = head[PE_EN_LSB+:TEXELS];
  wire [TEXELS*PASS_W-1:0] head_pass = head[PE_PASS_LSB+:TEXELS*PASS_W];
  wire [TEXELS*LINE_W-1:0] head_line = head[PE_LINE_LSB+:TEXELS*LINE_W];
  wire [TEXELS*SET_W-1:0] head_set = head[PE_SET_LSB+:TEXELS*SET_W];
  wire [TEXELS*TBANK_W-1:0] head_tbank = head[PE_TBANK_LSB+:TEXELS*TBANK_W];
  wire [TEXELS*BANK_W-1:0] head_bank = head[PE_BANK_LSB+:TEXELS*BANK_W];
  wire [TEXELS-1:0] head_pos = head[PE_POS_LSB+:TEXELS];
  wire head_wide = head[PE_WIDE_BIT];
  wire [PASS_W-1:0] head_last_pass = head[PE_LPASS_LSB+:PASS_W];

  // pass sequencing at the head
  reg [PASS_W-1:0] pass_index_q;
  wire pass_last = (pass_index_q == head_last_pass);
  wire pass_leave = ps_valid && ps_ready;
  assign head_pop = pass_leave && pass_last;
  assign credit   = head_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_index_q <= {PASS_W{1'b0}};
    end else if (head_pop) begin
      pass_index_q <= {PASS_W{1'b0}};
    end else if (pass_leave) begin
      pass_index_q <= pass_index_q + 1'b1;
    end
  end

  // texels served by this pass
  reg [TEXELS-1:0] in_pass;
  integer t;
  always @(*) begin
    for (t = 0; t < TEXELS; t = t + 1) begin
      in_pass[t] = head_en[t] && (head_pass[t*PASS_W+:PASS_W] == pass_index_q);
    end
  end

  // pass record
  reg [PS_W-1:0] pass_data;
  reg [LE_W-1:0] line_entry;
  reg [BE_W-1:0] bank_entry;
  reg [BANK_W-1:0] bank;
  reg bank_hit;
  integer lane;
  integer slot;
  integer k;
  always @(*) begin
    pass_data = {PS_W{1'b0}};
    pass_data[PS_SLOT_LSB+:CPT_SLOT_W] = head[PE_SLOT_LSB+:CPT_SLOT_W];
    pass_data[PS_ERR_BIT] = head[PE_ERR_BIT];
    pass_data[PS_QFIRST_BIT] = head[PE_FIRST_BIT] && (pass_index_q == {PASS_W{1'b0}});
    pass_data[PS_PLAST_BIT] = pass_last;
    pass_data[PS_QLAST_BIT] = head[PE_LAST_BIT] && pass_last;
    pass_data[PS_SB_LSB+:SB_W] = head[PE_SB_LSB+:SB_W];
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin
      // line entries
      for (slot = 0; slot < CPT_TBANKS; slot = slot + 1) begin
        line_entry = {LE_W{1'b0}};
        for (k = lane * CPT_TEXELS; k < (lane + 1) * CPT_TEXELS; k = k + 1) begin
          if (in_pass[k] && (head_tbank[k*TBANK_W+:TBANK_W] == slot[TBANK_W-1:0])) begin
            line_entry = line_entry | {head_set[k*SET_W+:SET_W], head_line[k*LINE_W+:LINE_W], 1'b1};
          end
        end
        pass_data[PS_LINE_LSB+(lane*CPT_TBANKS+slot)*LE_W+:LE_W] = line_entry;
      end
      // bank reads, a 16-byte element also reads the next bank
      for (slot = 0; slot < CPT_DBANKS; slot = slot + 1) begin
        bank_entry = {BE_W{1'b0}};
        for (k = lane * CPT_TEXELS; k < (lane + 1) * CPT_TEXELS; k = k + 1) begin
          bank = head_bank[k*BANK_W+:BANK_W];
          bank_hit = (bank == slot[BANK_W-1:0]) ||
              (head_wide && ({bank[BANK_W-1:1], 1'b1} == slot[BANK_W-1:0]));
          if (in_pass[k] && bank_hit) begin
            bank_entry = bank_entry | {head_tbank[k*TBANK_W+:2], 1'b1};
          end
        end
        pass_data[PS_BANK_LSB+(lane*CPT_DBANKS+slot)*BE_W+:BE_W] = bank_entry;
      end
    end
    // texel map
    for (k = 0; k < TEXELS; k = k + 1) begin
      if (in_pass[k]) begin
        pass_data[PS_TMAP_LSB+k*TM_W+:TM_W] = {head_pos[k], head_bank[k*BANK_W+:BANK_W], 1'b1};
      end
    end
  end

  assign ps_valid = head_valid;
  assign ps_data  = pass_data;

endmodule
