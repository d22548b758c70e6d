module cpt_addr_lane (
    clk,
    u_s1,
    v_s1,
    wrap_u_s1,
    wrap_v_s1,
    width_m1_s1,
    height_m1_s1,
    level_s1,
    layer_s1,
    stride_s1,
    offsets_s1,
    base_s2,
    block_s2,
    elem_s2,
    point_s2,
    point_s3,
    repeat_u_s3,
    repeat_v_s3,
    border_u_s3,
    border_v_s3,
    block_s3,
    elem_s4,
    block_s4,
    active_s4,
    gauss_s4,
    blend_s4,
    weight_s4,
    line_s4,
    tex_s4,
    bflag_s4,
    sub_s4,
    fx_s4,
    fy_s4
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FP_W = 32;
  localparam LEVELS = 2;
  localparam LEVEL_W = 5;
  localparam SIZE_W = 15;
  localparam COORD_W = 14;
  localparam TPR_W = 13;
  localparam LINES_W = TPR_W + 2;
  localparam ROW_W = 12;
  localparam BASE_W = 32;
  localparam LINE_W = CPT_LINE_ADDR_W;
  localparam FRAC_W = CPT_FRAC_W;
  localparam TEXELS = CPT_TEXELS;
  localparam CORNERS = CPT_TBANKS_PER_GROUP;
  localparam BANK_W = 2;
  localparam EROW_W = 2;
  localparam SET_W = CPT_SET_W;
  localparam SUB_W = SB_SUB_W;
  localparam LAST_OFFSET = 14;
  localparam [SIZE_W:0] ROUND_UP = 3;
  localparam [SIZE_W-1:0] SIZE_ONE = 1;

  input clk;
  input [FP_W-1:0] u_s1;
  input [FP_W-1:0] v_s1;
  input [SC_WRAP_W-1:0] wrap_u_s1;
  input [SC_WRAP_W-1:0] wrap_v_s1;
  input [TC_WM1_W-1:0] width_m1_s1;
  input [TC_HM1_W-1:0] height_m1_s1;
  input [PC_LEVEL_W-1:0] level_s1;
  input [PC_LAYER_W-1:0] layer_s1;
  input [TC_STRIDE_W-1:0] stride_s1;
  input [LAST_OFFSET*TC_LOFF_W-1:0] offsets_s1;
  input [TC_BASE_W-1:0] base_s2;
  input block_s2;
  input [CPT_ECLASS_W-1:0] elem_s2;
  input point_s2;
  input point_s3;
  input repeat_u_s3;
  input repeat_v_s3;
  input border_u_s3;
  input border_v_s3;
  input block_s3;
  input [CPT_ECLASS_W-1:0] elem_s4;
  input block_s4;
  input active_s4;
  input gauss_s4;
  input blend_s4;
  input weight_s4;
  output [CPT_TBANKS*LE_W-1:0] line_s4;
  output [TEXELS*TE_W-1:0] tex_s4;
  output [TEXELS-1:0] bflag_s4;
  output [TEXELS*SUB_W-1:0] sub_s4;
  output [LEVELS*FRAC_W-1:0] fx_s4;
  output [LEVELS*FRAC_W-1:0] fy_s4;

  // level sizes and offsets
  wire [SIZE_W-1:0] width_s1 = {1'b0, width_m1_s1} + 1'b1;
  wire [SIZE_W-1:0] height_s1 = {1'b0, height_m1_s1} + 1'b1;
  wire [BASE_W-1:0] layer_offset_s1 = {{(BASE_W - PC_LAYER_W) {1'b0}}, layer_s1} * stride_s1;

  reg [LEVELS*SIZE_W-1:0] width_s2;
  reg [LEVELS*SIZE_W-1:0] height_s2;
  reg [LEVEL_W-1:0] level_s2[0:LEVELS-1];
  reg [TC_LOFF_W-1:0] offset_s2[0:LEVELS-1];
  reg [BASE_W-1:0] layer_offset_s2;
  reg [3:0] layer_s2;

  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_size
      localparam [LEVEL_W-1:0] STEP = j;
      wire [LEVEL_W-1:0] level = {1'b0, level_s1} + STEP;
      wire [SIZE_W-1:0] width = width_s1 >> level;
      wire [SIZE_W-1:0] height = height_s1 >> level;
      reg [TC_LOFF_W-1:0] offset;
      integer n;
      always @(*) begin
        offset = {TC_LOFF_W{1'b0}};
        for (n = 1; n <= LAST_OFFSET; n = n + 1) begin
          if (level == n[LEVEL_W-1:0]) begin
            offset = offsets_s1[(n-1)*TC_LOFF_W+:TC_LOFF_W];
          end
        end
      end

      always @(posedge clk) begin
        width_s2[j*SIZE_W+:SIZE_W] <= (width == {SIZE_W{1'b0}}) ? SIZE_ONE : width;
        height_s2[j*SIZE_W+:SIZE_W] <= (height == {SIZE_W{1'b0}}) ? SIZE_ONE : height;
        level_s2[j] <= level;
        offset_s2[j] <= offset;
      end
    end
  endgenerate

  always @(posedge clk) begin
    layer_offset_s2 <= layer_offset_s1;
    layer_s2 <= layer_s1[3:0];
  end

  // coordinates
  wire [LEVELS*COORD_W-1:0] x0_s3;
  wire [LEVELS*COORD_W-1:0] x1_s3;
  wire [LEVELS*COORD_W-1:0] y0_s3;
  wire [LEVELS*COORD_W-1:0] y1_s3;
  wire [LEVELS-1:0] x0_out_s3;
  wire [LEVELS-1:0] x1_out_s3;
  wire [LEVELS-1:0] y0_out_s3;
  wire [LEVELS-1:0] y1_out_s3;
  wire [LEVELS*FRAC_W-1:0] fx_s3;
  wire [LEVELS*FRAC_W-1:0] fy_s3;

  cpt_addr_axis u_axis_u (
      .clk(clk),
      .coord_s1(u_s1),
      .wrap_s1(wrap_u_s1),
      .point_s2(point_s2),
      .point_s3(point_s3),
      .repeat_s3(repeat_u_s3),
      .border_s3(border_u_s3),
      .size_s2(width_s2),
      .low_s3(x0_s3),
      .high_s3(x1_s3),
      .low_out_s3(x0_out_s3),
      .high_out_s3(x1_out_s3),
      .frac_s3(fx_s3)
  );

  cpt_addr_axis u_axis_v (
      .clk(clk),
      .coord_s1(v_s1),
      .wrap_s1(wrap_v_s1),
      .point_s2(point_s2),
      .point_s3(point_s3),
      .repeat_s3(repeat_v_s3),
      .border_s3(border_v_s3),
      .size_s2(height_s2),
      .low_s3(y0_s3),
      .high_s3(y1_s3),
      .low_out_s3(y0_out_s3),
      .high_out_s3(y1_out_s3),
      .frac_s3(fy_s3)
  );

  // level base and lines per tile row
  reg [LINES_W-1:0] row_lines_s3[0:LEVELS-1];
  reg [BASE_W-1:0] level_base_s3[0:LEVELS-1];
  reg [3:0] level_s3[0:LEVELS-1];
  reg [3:0] layer_s3;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_base
      wire [SIZE_W-1:0] width = width_s2[j*SIZE_W+:SIZE_W];
      // verilator lint_off UNUSEDSIGNAL
      wire [SIZE_W:0] width_up = {1'b0, width} + ROUND_UP;
      wire [SIZE_W-1:0] elems = block_s2 ? {1'b0, width_up[SIZE_W:2]} : width;
      wire [SIZE_W:0] elems_up = {1'b0, elems} + ROUND_UP;
      // verilator lint_on UNUSEDSIGNAL
      wire [TPR_W-1:0] tiles = elems_up[TPR_W+1:2];
      wire [BASE_W-1:0] offset = {{(BASE_W - TC_LOFF_W) {1'b0}}, offset_s2[j]};
      reg [LINES_W-1:0] row_lines;
      always @(*) begin
        case (elem_s2)
          CPT_ELEM_8B: row_lines = {1'b0, tiles, 1'b0};
          CPT_ELEM_16B: row_lines = {tiles, 2'b00};
          default: row_lines = {2'b00, tiles};
        endcase
      end

      always @(posedge clk) begin
        row_lines_s3[j] <= row_lines;
        level_base_s3[j] <= base_s2 + layer_offset_s2 + offset;
        level_s3[j] <= level_s2[j][3:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    layer_s3 <= layer_s2;
  end

  // first line of each tile row
  reg [COORD_W-1:0] x0_s4[0:LEVELS-1];
  reg [COORD_W-1:0] x1_s4[0:LEVELS-1];
  reg [COORD_W-1:0] y0_s4[0:LEVELS-1];
  reg [COORD_W-1:0] y1_s4[0:LEVELS-1];
  reg [LEVELS-1:0] x0_out_s4;
  reg [LEVELS-1:0] x1_out_s4;
  reg [LEVELS-1:0] y0_out_s4;
  reg [LEVELS-1:0] y1_out_s4;
  reg [LINE_W-1:0] row0_s4[0:LEVELS-1];
  reg [LINE_W-1:0] row1_s4[0:LEVELS-1];
  reg [3:0] level_s4[0:LEVELS-1];
  reg [3:0] layer_s4;
  reg [LEVELS*FRAC_W-1:0] frac_x_s4;
  reg [LEVELS*FRAC_W-1:0] frac_y_s4;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_row
      wire [COORD_W-1:0] y0 = y0_s3[j*COORD_W+:COORD_W];
      wire [COORD_W-1:0] y1 = y1_s3[j*COORD_W+:COORD_W];
      wire [  ROW_W-1:0] row0 = block_s3 ? {2'b00, y0[COORD_W-1:4]} : y0[COORD_W-1:2];
      wire [  ROW_W-1:0] row1 = block_s3 ? {2'b00, y1[COORD_W-1:4]} : y1[COORD_W-1:2];
      wire [ LINE_W-1:0] level_line = {level_base_s3[j], 2'b00};
      wire [ LINE_W-1:0] lines = {{(LINE_W - LINES_W) {1'b0}}, row_lines_s3[j]};

      always @(posedge clk) begin
        x0_s4[j] <= x0_s3[j*COORD_W+:COORD_W];
        x1_s4[j] <= x1_s3[j*COORD_W+:COORD_W];
        y0_s4[j] <= y0;
        y1_s4[j] <= y1;
        row0_s4[j] <= level_line + {{(LINE_W - ROW_W) {1'b0}}, row0} * lines;
        row1_s4[j] <= level_line + {{(LINE_W - ROW_W) {1'b0}}, row1} * lines;
        level_s4[j] <= level_s3[j];
      end
    end
  endgenerate

  always @(posedge clk) begin
    layer_s4  <= layer_s3;
    frac_x_s4 <= fx_s3;
    frac_y_s4 <= fy_s3;
    x0_out_s4 <= x0_out_s3;
    x1_out_s4 <= x1_out_s3;
    y0_out_s4 <= y0_out_s3;
    y1_out_s4 <= y1_out_s3;
  end

  assign fx_s4 = frac_x_s4;
  assign fy_s4 = frac_y_s4;

  // texels: line, natural tag bank, element row and column
  wire [TEXELS-1:0] tex_en;
  wire [TEXELS*LINE_W-1:0] tex_line;
  wire [TEXELS*SET_W-1:0] tex_set;
  wire [TEXELS*BANK_W-1:0] tex_natural;
  wire [TEXELS*EROW_W-1:0] tex_row;
  wire [TEXELS*TE_COL_W-1:0] tex_col;
  // the checker reads every texel's line coordinates, the placement only some
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TEXELS*2*COORD_W-1:0] tex_lxy;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar k;
  generate
    for (k = 0; k < TEXELS; k = k + 1) begin : g_texel
      localparam LV = k / 4;
      localparam COL = k % 2;
      localparam ROW = (k / 2) % 2;

      wire [COORD_W-1:0] x = (COL == 1) ? x1_s4[LV] : x0_s4[LV];
      wire [COORD_W-1:0] y = (ROW == 1) ? y1_s4[LV] : y0_s4[LV];
      wire outside = ((COL == 1) ? x1_out_s4[LV] : x0_out_s4[LV]) ||
          ((ROW == 1) ? y1_out_s4[LV] : y0_out_s4[LV]);
      wire [LINE_W-1:0] row_line = (ROW == 1) ? row1_s4[LV] : row0_s4[LV];
      wire [COORD_W-1:0] ex = block_s4 ? {2'b00, x[COORD_W-1:2]} : x;
      wire [COORD_W-1:0] ey = block_s4 ? {2'b00, y[COORD_W-1:2]} : y;
      wire [FRAC_W-1:0] fx = frac_x_s4[LV*FRAC_W+:FRAC_W];
      wire [FRAC_W-1:0] fy = frac_y_s4[LV*FRAC_W+:FRAC_W];

      // line = first line of the tile row + tile column * lines per tile + line in tile
      reg [COORD_W-1:0] lx;
      reg [COORD_W-1:0] ly;
      reg [EROW_W-1:0] row;
      reg [TE_COL_W-1:0] column;
      reg [COORD_W-1:0] column_part;
      always @(*) begin
        case (elem_s4)
          CPT_ELEM_8B: begin
            lx = ex >> 2;
            ly = ey >> 1;
            row = {1'b0, ey[0]};
            column = {ex[1:0], 1'b0};
            column_part = {1'b0, ex[COORD_W-1:2], ey[1]};
          end
          CPT_ELEM_16B: begin
            lx = ex >> 1;
            ly = ey >> 1;
            row = {1'b0, ey[0]};
            column = {ex[0], 2'b00};
            column_part = {ex[COORD_W-1:2], ey[1], ex[1]};
          end
          default: begin
            lx = ex >> 2;
            ly = ey >> 2;
            row = ey[1:0];
            column = {ey[1], ex[1:0]};
            column_part = {2'b00, ex[COORD_W-1:2]};
          end
        endcase
      end

      assign tex_line[k*LINE_W+:LINE_W] = row_line + {{(LINE_W - COORD_W) {1'b0}}, column_part};
      assign tex_natural[k*BANK_W+:BANK_W] = {ly[0], lx[0]};
      assign tex_row[k*EROW_W+:EROW_W] = row;
      assign tex_col[k*TE_COL_W+:TE_COL_W] = column;
      assign tex_set[k*SET_W+:SET_W] = lx[4:1] ^ {ly[2:1], ly[4:3]} ^ level_s4[LV] ^ layer_s4;
      assign tex_lxy[k*2*COORD_W+:2*COORD_W] = {ly, lx};
      assign sub_s4[k*SUB_W+:SUB_W] = block_s4 ? {y[1:0], x[1:0]} : {SUB_W{1'b0}};

      // a zero factor in the weight product drops the texel, and a border texel reads nothing;
      // the gaussian axis weights are never zero
      wire x_used = (COL == 0) || (fx != {FRAC_W{1'b0}}) || gauss_s4;
      wire y_used = (ROW == 0) || (fy != {FRAC_W{1'b0}}) || gauss_s4;
      wire level_used = (LV == 0) || blend_s4;
      wire weighted = active_s4 && weight_s4 && x_used && y_used && level_used;
      assign tex_en[k]   = weighted && !outside;
      assign bflag_s4[k] = weighted && outside;
    end
  endgenerate

  // placement per level, by line or by corner
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVELS-1:0] corner_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TEXELS*BANK_W-1:0] tex_bank;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_place
      localparam T = j * CORNERS;
      wire [CORNERS-1:0] en = tex_en[T+:CORNERS];

      // columns share y and rows share x, so three comparisons cover the footprint
      wire [COORD_W-1:0] lx0 = tex_lxy[T*2*COORD_W+:COORD_W];
      wire [COORD_W-1:0] lx1 = tex_lxy[(T+1)*2*COORD_W+:COORD_W];
      wire [COORD_W-1:0] ly0 = tex_lxy[T*2*COORD_W+COORD_W+:COORD_W];
      wire [COORD_W-1:0] ly1 = tex_lxy[(T+2)*2*COORD_W+COORD_W+:COORD_W];
      wire [EROW_W-1:0] row0 = tex_row[T*EROW_W+:EROW_W];
      wire [EROW_W-1:0] row1 = tex_row[(T+2)*EROW_W+:EROW_W];
      wire x_lines = (lx0 != lx1);
      wire y_lines = (ly0 != ly1);
      wire x_bank_same = (lx0[0] == lx1[0]);
      wire y_bank_same = (ly0[0] == ly1[0]);
      wire row_clash = (row0 != row1) && (row0[0] == row1[0]);

      wire across_clash = x_lines && x_bank_same;
      wire down_clash = y_lines ? y_bank_same : row_clash;
      wire diagonal_clash = (x_lines || y_lines) ? (x_bank_same && y_bank_same) : row_clash;

      wire clash = (en[0] && en[1] && across_clash) || (en[2] && en[3] && across_clash) ||
          (en[0] && en[2] && down_clash) || (en[1] && en[3] && down_clash) ||
          (en[0] && en[3] && diagonal_clash) || (en[1] && en[2] && diagonal_clash);

      assign corner_s4[j] = clash;

      genvar c;
      for (c = 0; c < CORNERS; c = c + 1) begin : g_corner
        localparam [BANK_W-1:0] CORNER = c;
        assign tex_bank[(T+c)*BANK_W+:BANK_W] = clash ? CORNER : tex_natural[(T+c)*BANK_W+:BANK_W];
      end
    end
  endgenerate

  // texel entries
  generate
    for (k = 0; k < TEXELS; k = k + 1) begin : g_entry
      localparam LV = k / 4;
      wire [TE_W-1:0] entry;
      assign entry[TE_EN_BIT] = 1'b1;
      assign entry[TE_TB_LSB+:TE_TB_W] = {level_s4[LV][0], tex_bank[k*BANK_W+:BANK_W]};
      assign entry[TE_PAR_BIT] = tex_row[k*EROW_W];
      assign entry[TE_COL_LSB+:TE_COL_W] = tex_col[k*TE_COL_W+:TE_COL_W];
      assign tex_s4[k*TE_W+:TE_W] = tex_en[k] ? entry : {TE_W{1'b0}};
    end
  endgenerate

  // line entries, one per tag bank; the two levels use opposite groups
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_line_level
      genvar b;
      for (b = 0; b < CORNERS; b = b + 1) begin : g_line
        reg [LE_W-1:0] entry;
        integer t;
        always @(*) begin
          entry = {LE_W{1'b0}};
          for (t = j * CORNERS; t < (j + 1) * CORNERS; t = t + 1) begin
            if (tex_en[t] && (tex_bank[t*BANK_W+:BANK_W] == b[BANK_W-1:0])) begin
              entry = entry | {tex_set[t*SET_W+:SET_W], tex_line[t*LINE_W+:LINE_W], 1'b1};
            end
          end
        end
      end
    end

    for (j = 0; j < CPT_GROUPS; j = j + 1) begin : g_group
      genvar b;
      for (b = 0; b < CORNERS; b = b + 1) begin : g_slot
        wire from_fine = (level_s4[0][0] == j[0]);
        assign line_s4[(j*CORNERS+b)*LE_W+:LE_W] = from_fine ? g_line_level[0].g_line[b].entry :
            g_line_level[1].g_line[b].entry;
      end
    end
  endgenerate

endmodule
