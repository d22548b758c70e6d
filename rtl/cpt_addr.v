module cpt_addr (
    clk,
    rst_n,
    pc_valid,
    pc_data,
    pq_credit,
    // pass queue head
    ps_valid,
    ps_data,
    ps_ready
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  input clk;
  input rst_n;
  input pc_valid;
  input [PC_W-1:0] pc_data;
  output pq_credit;
  // pass queue head
  output ps_valid;
  output [PS_W-1:0] ps_data;
  input ps_ready;

  localparam FP_W = 32;
  localparam LEVELS = 2;
  localparam FRAC_W = CPT_FRAC_W;
  localparam TEXELS = CPT_LANES * CPT_TEXELS;
  localparam ELEM_W = CPT_ECLASS_W;
  localparam OFFSETS_W = 14 * TC_LOFF_W;
  localparam FACES = 6;

  // pc_data leaves a register in cpt_probe, so stage 1 decodes it directly
  wire [TC_FMT_W-1:0] addr_fmt_s1 = pc_data[PC_TCTX_LSB+TC_FMT_LSB+:TC_FMT_W];
  wire [TC_TYPE_W-1:0] addr_type_s1 = pc_data[PC_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W];
  wire [SC_FILTER_W-1:0] addr_filter_s1 = pc_data[PC_SCTX_LSB+SC_FILTER_LSB+:SC_FILTER_W];
  wire [SC_WRAP_W-1:0] addr_wrap_u_s1 = pc_data[PC_SCTX_LSB+SC_WRAPU_LSB+:SC_WRAP_W];
  wire [SC_WRAP_W-1:0] addr_wrap_v_s1 = pc_data[PC_SCTX_LSB+SC_WRAPV_LSB+:SC_WRAP_W];
  wire [TC_STRIDE_W-1:0] addr_stride_s1 = pc_data[PC_TCTX_LSB+TC_STRIDE_LSB+:TC_STRIDE_W];
  wire addr_cube_s1 = (addr_type_s1 == CPT_TYPE_CUBE);
  wire addr_point_s1 = (addr_filter_s1 == CPT_FILTER_POINT);
  wire addr_block_s1 = (addr_fmt_s1 == CPT_FMT_BC1) || (addr_fmt_s1 == CPT_FMT_BC3) ||
      (addr_fmt_s1 == CPT_FMT_BC4) || (addr_fmt_s1 == CPT_FMT_BC5);
  reg [ELEM_W-1:0] addr_elem_s1;
  always @(*) begin
    case (addr_fmt_s1)
      CPT_FMT_RGBA16F, CPT_FMT_BC1, CPT_FMT_BC4: addr_elem_s1 = CPT_ELEM_8B;
      CPT_FMT_BC3, CPT_FMT_BC5: addr_elem_s1 = CPT_ELEM_16B;
      default: addr_elem_s1 = CPT_ELEM_4B;
    endcase
  end

  // fields carried to the queue
  localparam CARRY_W = CPT_SLOT_W + 3 + CPT_LANES + CPT_LANES * PC_LFRAC_W + CPT_LANES * PC_PW_W +
      TC_FMT_W + 1 + SC_CMPF_W + FP_W * CPT_LANES + SC_BORDER_W + ELEM_W + 2;

  wire [CARRY_W-1:0] addr_carry_s1 = {
    pc_data[PC_SCTX_LSB+SC_PFILT_BIT] && !addr_point_s1,
    addr_elem_s1,
    addr_block_s1,
    pc_data[PC_SCTX_LSB+SC_BORDER_LSB+:SC_BORDER_W],
    pc_data[PC_REF_LSB+:FP_W*CPT_LANES],
    pc_data[PC_SCTX_LSB+SC_CMPF_LSB+:SC_CMPF_W],
    pc_data[PC_SCTX_LSB+SC_CMPEN_BIT],
    addr_fmt_s1,
    pc_data[PC_PW_LSB+:CPT_LANES*PC_PW_W],
    pc_data[PC_LFRAC_LSB+:CPT_LANES*PC_LFRAC_W],
    pc_data[PC_LMASK_LSB+:CPT_LANES],
    pc_data[PC_LAST_BIT],
    pc_data[PC_FIRST_BIT],
    pc_data[PC_ERR_BIT],
    pc_data[PC_SLOT_LSB+:CPT_SLOT_W]
  };

  reg addr_valid_s2;
  reg addr_valid_s3;
  reg addr_valid_s4;
  reg addr_valid_s5;
  reg [CARRY_W-1:0] addr_carry_s2;
  reg [CARRY_W-1:0] addr_carry_s3;
  reg [CARRY_W-1:0] addr_carry_s4;
  reg [CARRY_W-1:0] addr_carry_s5;
  reg [TC_BASE_W-1:0] addr_base_s2;
  reg [TC_STRIDE_W-1:0] addr_stride_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_s2 <= 1'b0;
      addr_valid_s3 <= 1'b0;
      addr_valid_s4 <= 1'b0;
      addr_valid_s5 <= 1'b0;
    end else begin
      addr_valid_s2 <= pc_valid;
      addr_valid_s3 <= addr_valid_s2;
      addr_valid_s4 <= addr_valid_s3;
      addr_valid_s5 <= addr_valid_s4;
    end
  end

  always @(posedge clk) begin
    addr_carry_s2  <= addr_carry_s1;
    addr_carry_s3  <= addr_carry_s2;
    addr_carry_s4  <= addr_carry_s3;
    addr_carry_s5  <= addr_carry_s4;
    addr_base_s2   <= pc_data[PC_TCTX_LSB+TC_BASE_LSB+:TC_BASE_W];
    addr_stride_s2 <= addr_stride_s1;
  end

  // cube face offsets, face * stride
  reg [TC_STRIDE_W-1:0] addr_stride_s3;
  reg [TC_STRIDE_W-1:0] addr_stride3_s3;
  reg [TC_STRIDE_W-1:0] addr_stride5_s3;
  reg [TC_STRIDE_W-1:0] addr_stride_s4;
  reg [TC_STRIDE_W-1:0] addr_stride3_s4;
  reg [TC_STRIDE_W-1:0] addr_stride5_s4;
  reg [TC_STRIDE_W-1:0] addr_stride_s5;
  reg [TC_STRIDE_W-1:0] addr_stride3_s5;
  reg [TC_STRIDE_W-1:0] addr_stride5_s5;

  always @(posedge clk) begin
    addr_stride_s3  <= addr_stride_s2;
    addr_stride3_s3 <= addr_stride_s2 + {addr_stride_s2[TC_STRIDE_W-2:0], 1'b0};
    addr_stride5_s3 <= addr_stride_s2 + {addr_stride_s2[TC_STRIDE_W-3:0], 2'b00};
    addr_stride_s4  <= addr_stride_s3;
    addr_stride3_s4 <= addr_stride3_s3;
    addr_stride5_s4 <= addr_stride5_s3;
    addr_stride_s5  <= addr_stride_s4;
    addr_stride3_s5 <= addr_stride3_s4;
    addr_stride5_s5 <= addr_stride5_s4;
  end

  wire [FACES*TC_STRIDE_W-1:0] addr_face_offsets_s5 = {
    addr_stride5_s5,
    addr_stride_s5[TC_STRIDE_W-3:0],
    2'b00,
    addr_stride3_s5,
    addr_stride_s5[TC_STRIDE_W-2:0],
    1'b0,
    addr_stride_s5,
    {TC_STRIDE_W{1'b0}}
  };

  // carried fields by stage
  localparam CA_SLOT_LSB = 0;
  localparam CA_ERR_BIT = CA_SLOT_LSB + CPT_SLOT_W;
  localparam CA_FIRST_BIT = CA_ERR_BIT + 1;
  localparam CA_LAST_BIT = CA_FIRST_BIT + 1;
  localparam CA_LMASK_LSB = CA_LAST_BIT + 1;
  localparam CA_LFRAC_LSB = CA_LMASK_LSB + CPT_LANES;
  localparam CA_PW_LSB = CA_LFRAC_LSB + CPT_LANES * PC_LFRAC_W;
  localparam CA_FMT_LSB = CA_PW_LSB + CPT_LANES * PC_PW_W;
  localparam CA_CMPEN_BIT = CA_FMT_LSB + TC_FMT_W;
  localparam CA_CMPF_LSB = CA_CMPEN_BIT + 1;
  localparam CA_REF_LSB = CA_CMPF_LSB + SC_CMPF_W;
  localparam CA_BCOL_LSB = CA_REF_LSB + FP_W * CPT_LANES;
  localparam CA_BLOCK_BIT = CA_BCOL_LSB + SC_BORDER_W;
  localparam CA_ELEM_LSB = CA_BLOCK_BIT + 1;
  localparam CA_PFILT_BIT = CA_ELEM_LSB + ELEM_W;

  wire addr_block_s2 = addr_carry_s2[CA_BLOCK_BIT];
  wire [ELEM_W-1:0] addr_elem_s2 = addr_carry_s2[CA_ELEM_LSB+:ELEM_W];
  wire addr_block_s4 = addr_carry_s4[CA_BLOCK_BIT];
  wire [ELEM_W-1:0] addr_elem_s4 = addr_carry_s4[CA_ELEM_LSB+:ELEM_W];
  wire addr_block_s5 = addr_carry_s5[CA_BLOCK_BIT];
  wire [ELEM_W-1:0] addr_elem_s5 = addr_carry_s5[CA_ELEM_LSB+:ELEM_W];
  wire addr_err_s5 = addr_carry_s5[CA_ERR_BIT];
  wire [CPT_LANES-1:0] addr_lmask_s5 = addr_carry_s5[CA_LMASK_LSB+:CPT_LANES];

  // lanes
  wire [CPT_PASS_LINES*LE_W-1:0] addr_line_s5;
  wire [TEXELS*TE_W-1:0] addr_tex_s5;
  wire [TEXELS-1:0] addr_bflag_s5;
  wire [TEXELS*SB_SUB_W-1:0] addr_sub_s5;
  wire [CPT_LANES*LEVELS*FRAC_W-1:0] addr_fx_s5;
  wire [CPT_LANES*LEVELS*FRAC_W-1:0] addr_fy_s5;
  wire [CPT_LANES-1:0] addr_fine_group_s5;

  genvar lane;
  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_lane
      wire [PC_LFRAC_W-1:0] blend = addr_carry_s5[CA_LFRAC_LSB+lane*PC_LFRAC_W+:PC_LFRAC_W];
      wire [PC_PW_W-1:0] weight = addr_carry_s5[CA_PW_LSB+lane*PC_PW_W+:PC_PW_W];

      cpt_addr_lane u_lane (
          .clk(clk),
          .u_s1(pc_data[PC_U_LSB+lane*FP_W+:FP_W]),
          .v_s1(pc_data[PC_V_LSB+lane*FP_W+:FP_W]),
          .wrap_u_s1(addr_wrap_u_s1),
          .wrap_v_s1(addr_wrap_v_s1),
          .cube_s1(addr_cube_s1),
          .face_s1(pc_data[PC_FACE_LSB+lane*PC_FACE_W+:PC_FACE_W]),
          .point_s1(addr_point_s1),
          .width_m1_s1(pc_data[PC_TCTX_LSB+TC_WM1_LSB+:TC_WM1_W]),
          .height_m1_s1(pc_data[PC_TCTX_LSB+TC_HM1_LSB+:TC_HM1_W]),
          .level_s1(pc_data[PC_LEVEL_LSB+lane*PC_LEVEL_W+:PC_LEVEL_W]),
          .layer_s1(pc_data[PC_LAYER_LSB+lane*PC_LAYER_W+:PC_LAYER_W]),
          .stride_s1(addr_stride_s1),
          .offsets_s1(pc_data[PC_TCTX_LSB+TC_LOFF_LSB+:OFFSETS_W]),
          .base_s2(addr_base_s2),
          .block_s2(addr_block_s2),
          .elem_s2(addr_elem_s2),
          .block_s4(addr_block_s4),
          .elem_s4(addr_elem_s4),
          .face_offsets_s5(addr_face_offsets_s5),
          .elem_s5(addr_elem_s5),
          .block_s5(addr_block_s5),
          .active_s5(addr_lmask_s5[lane] && !addr_err_s5),
          .gauss_s5(addr_carry_s5[CA_PFILT_BIT]),
          .blend_s5(blend != {PC_LFRAC_W{1'b0}}),
          .weight_s5(weight != {PC_PW_W{1'b0}}),
          .line_s5(addr_line_s5[lane*CPT_TBANKS*LE_W+:CPT_TBANKS*LE_W]),
          .tex_s5(addr_tex_s5[lane*CPT_TEXELS*TE_W+:CPT_TEXELS*TE_W]),
          .bflag_s5(addr_bflag_s5[lane*CPT_TEXELS+:CPT_TEXELS]),
          .sub_s5(addr_sub_s5[lane*CPT_TEXELS*SB_SUB_W+:CPT_TEXELS*SB_SUB_W]),
          .fx_s5(addr_fx_s5[lane*LEVELS*FRAC_W+:LEVELS*FRAC_W]),
          .fy_s5(addr_fy_s5[lane*LEVELS*FRAC_W+:LEVELS*FRAC_W]),
          .fine_group_s5(addr_fine_group_s5[lane])
      );
    end
  endgenerate

  // filter sideband
  wire [SB_W-1:0] addr_sb_s5 = {
    addr_carry_s5[CA_PFILT_BIT],
    addr_carry_s5[CA_BCOL_LSB+:SC_BORDER_W],
    addr_carry_s5[CA_REF_LSB+:FP_W*CPT_LANES],
    addr_carry_s5[CA_CMPF_LSB+:SC_CMPF_W],
    addr_carry_s5[CA_CMPEN_BIT],
    addr_carry_s5[CA_FMT_LSB+:TC_FMT_W],
    addr_bflag_s5,
    addr_sub_s5,
    addr_carry_s5[CA_PW_LSB+:CPT_LANES*PC_PW_W],
    addr_carry_s5[CA_LFRAC_LSB+:CPT_LANES*PC_LFRAC_W],
    addr_fy_s5,
    addr_fx_s5,
    addr_lmask_s5
  };

  // pass record; the queue keeps it in a shorter entry, and only the bound checker reads
  // it whole
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PS_W-1:0] addr_pass_s5 = {
    addr_sb_s5,
    addr_tex_s5,
    addr_line_s5,
    addr_elem_s5,
    addr_carry_s5[CA_LAST_BIT],
    addr_carry_s5[CA_FIRST_BIT],
    addr_err_s5,
    addr_carry_s5[CA_SLOT_LSB+:CPT_SLOT_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // queue entry: the pass without the fields that its texel entries and format give back
  // after the queue (line valid bits, texel groups, border flags, element class); a border
  // texel has no enable and keeps its flag in the parity bit
  localparam LINE_KEEP_W = LE_W - 1;
  localparam BANK_W = TE_TB_W - 1;
  localparam TEX_KEEP_W = TE_W - 1;
  localparam TK_EN_BIT = 0;
  localparam TK_BANK_LSB = TK_EN_BIT + 1;
  localparam TK_PAR_BIT = TK_BANK_LSB + BANK_W;
  localparam TK_COL_LSB = TK_PAR_BIT + 1;
  localparam SB_LOW_W = SB_BFLAG_LSB;
  localparam SB_HIGH_W = SB_W - SB_FMT_LSB;
  localparam HEAD_W = PS_ECLASS_LSB;
  localparam PQ_HEAD_LSB = 0;
  localparam PQ_GROUP_LSB = PQ_HEAD_LSB + HEAD_W;
  localparam PQ_LINE_LSB = PQ_GROUP_LSB + CPT_LANES;
  localparam PQ_TEX_LSB = PQ_LINE_LSB + CPT_PASS_LINES * LINE_KEEP_W;
  localparam PQ_SB_LSB = PQ_TEX_LSB + TEXELS * TEX_KEEP_W;
  localparam PQ_W = PQ_SB_LSB + SB_LOW_W + SB_HIGH_W;
  // 15 macros per slice of the pass queue
  localparam QUEUE_SLICES = 3;

  wire [PQ_W-1:0] addr_entry_s5;

  assign addr_entry_s5[PQ_HEAD_LSB+:HEAD_W] = addr_pass_s5[0+:HEAD_W];
  assign addr_entry_s5[PQ_GROUP_LSB+:CPT_LANES] = addr_fine_group_s5;
  assign addr_entry_s5[PQ_SB_LSB+:SB_LOW_W+SB_HIGH_W] = {
    addr_sb_s5[SB_FMT_LSB+:SB_HIGH_W], addr_sb_s5[0+:SB_LOW_W]
  };

  genvar line;
  genvar texel;
  genvar group;
  genvar bank;
  generate
    for (line = 0; line < CPT_PASS_LINES; line = line + 1) begin : g_line_pack
      assign addr_entry_s5[PQ_LINE_LSB+line*LINE_KEEP_W+:LINE_KEEP_W] =
          addr_line_s5[line*LE_W+LE_ADDR_LSB+:LINE_KEEP_W];
    end

    for (texel = 0; texel < TEXELS; texel = texel + 1) begin : g_tex_pack
      wire [TE_W-1:0] entry = addr_tex_s5[texel*TE_W+:TE_W];
      wire [TEX_KEEP_W-1:0] kept;
      assign kept[TK_EN_BIT] = entry[TE_EN_BIT];
      assign kept[TK_BANK_LSB+:BANK_W] = entry[TE_TB_LSB+:BANK_W];
      assign kept[TK_PAR_BIT] = entry[TE_PAR_BIT] | addr_bflag_s5[texel];
      assign kept[TK_COL_LSB+:TE_COL_W] = entry[TE_COL_LSB+:TE_COL_W];
      assign addr_entry_s5[PQ_TEX_LSB+texel*TEX_KEEP_W+:TEX_KEEP_W] = kept;
    end
  endgenerate

  // pass queue, one credit per pass
  wire addr_pop = ps_valid && ps_ready;
  wire [PQ_W-1:0] addr_entry_head;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire addr_queue_full;
  wire [$clog2(CPT_PQ_DEPTH+3)-1:0] addr_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cpt_fifo_sliced #(
      .DEPTH (CPT_PQ_DEPTH),
      .WIDTH (PQ_W),
      .SLICES(QUEUE_SLICES)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(addr_valid_s5),
      .push_data(addr_entry_s5),
      .pop(addr_pop),
      .out_valid(ps_valid),
      .out_data(addr_entry_head),
      .full(addr_queue_full),
      .count(addr_queue_count)
  );

  assign pq_credit = addr_pop;

  // pass record at the queue head
  wire [SB_HIGH_W-1:0] addr_sb_high_head = addr_entry_head[PQ_SB_LSB+SB_LOW_W+:SB_HIGH_W];
  wire [TC_FMT_W-1:0] addr_fmt_head = addr_sb_high_head[0+:TC_FMT_W];
  wire [TEXELS-1:0] addr_bflag_head;
  reg [ELEM_W-1:0] addr_elem_head;

  always @(*) begin
    case (addr_fmt_head)
      CPT_FMT_RGBA16F, CPT_FMT_BC1, CPT_FMT_BC4: addr_elem_head = CPT_ELEM_8B;
      CPT_FMT_BC3, CPT_FMT_BC5: addr_elem_head = CPT_ELEM_16B;
      default: addr_elem_head = CPT_ELEM_4B;
    endcase
  end

  assign ps_data[0+:HEAD_W] = addr_entry_head[PQ_HEAD_LSB+:HEAD_W];
  assign ps_data[PS_ECLASS_LSB+:ELEM_W] = addr_elem_head;
  assign ps_data[PS_SB_LSB+:SB_W] = {
    addr_sb_high_head, addr_bflag_head, addr_entry_head[PQ_SB_LSB+:SB_LOW_W]
  };

  generate
    for (lane = 0; lane < CPT_LANES; lane = lane + 1) begin : g_unpack_lane
      wire fine_group = addr_entry_head[PQ_GROUP_LSB+lane];
      wire [CPT_TEXELS-1:0] enables;
      wire [CPT_TEXELS*BANK_W-1:0] banks;

      for (texel = 0; texel < CPT_TEXELS; texel = texel + 1) begin : g_tex
        localparam TEXEL = lane * CPT_TEXELS + texel;
        localparam [0:0] COARSE = (texel >= CPT_TBANKS_PER_GROUP);
        wire [TEX_KEEP_W-1:0] kept = addr_entry_head[PQ_TEX_LSB+TEXEL*TEX_KEEP_W+:TEX_KEEP_W];
        wire [TE_W-1:0] entry;

        assign enables[texel] = kept[TK_EN_BIT];
        assign banks[texel*BANK_W+:BANK_W] = kept[TK_BANK_LSB+:BANK_W];
        assign entry[TE_EN_BIT] = 1'b1;
        assign entry[TE_TB_LSB+:TE_TB_W] = {fine_group ^ COARSE, kept[TK_BANK_LSB+:BANK_W]};
        assign entry[TE_PAR_BIT] = kept[TK_PAR_BIT];
        assign entry[TE_COL_LSB+:TE_COL_W] = kept[TK_COL_LSB+:TE_COL_W];
        assign ps_data[PS_TEX_LSB+TEXEL*TE_W+:TE_W] = kept[TK_EN_BIT] ? entry : {TE_W{1'b0}};
        assign addr_bflag_head[TEXEL] = !kept[TK_EN_BIT] && kept[TK_PAR_BIT];
      end

      // a line entry is valid when a texel of the level in its group reads it
      for (group = 0; group < CPT_GROUPS; group = group + 1) begin : g_group
        for (bank = 0; bank < CPT_TBANKS_PER_GROUP; bank = bank + 1) begin : g_line
          localparam LINE = lane * CPT_TBANKS + group * CPT_TBANKS_PER_GROUP + bank;
          localparam [BANK_W-1:0] BANK = bank;
          localparam [0:0] GROUP = group;
          reg used;
          integer t;

          always @(*) begin
            used = 1'b0;
            for (t = 0; t < CPT_TEXELS; t = t + 1) begin
              if (enables[t] && (banks[t*BANK_W+:BANK_W] == BANK) &&
                  ((fine_group ^ (t >= CPT_TBANKS_PER_GROUP)) == GROUP)) begin
                used = 1'b1;
              end
            end
          end

          assign ps_data[PS_LINE_LSB+LINE*LE_W+:LE_W] = {
            addr_entry_head[PQ_LINE_LSB+LINE*LINE_KEEP_W+:LINE_KEEP_W], used
          };
        end
      end
    end
  endgenerate

endmodule
