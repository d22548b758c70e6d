module cpt_addr_lane (
    clk,
    u_s1,
    v_s1,
    wrap_u_s1,
    wrap_v_s1,
    cube_s1,
    face_s1,
    point_s1,
    width_m1_s1,
    height_m1_s1,
    level_s1,
    layer_s1,
    stride_s1,
    offsets_s1,
    base_s2,
    block_s2,
    elem_s2,
    block_s4,
    elem_s4,
    face_offsets_s5,
    elem_s5,
    block_s5,
    active_s5,
    gauss_s5,
    blend_s5,
    weight_s5,
    line_s5,
    tex_s5,
    bflag_s5,
    sub_s5,
    fx_s5,
    fy_s5,
    fine_group_s5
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
  localparam FACES = 6;
  localparam FACE_W = 3;
  localparam LAYER_SET_W = 4;
  localparam BANK_W = 2;
  localparam EROW_W = 2;
  localparam SET_W = CPT_SET_W;
  localparam SUB_W = SB_SUB_W;
  localparam KEY_W = FACE_W + 2 * COORD_W;
  localparam LAST_OFFSET = 14;
  localparam [SIZE_W:0] ROUND_UP = 3;
  localparam [SIZE_W-1:0] SIZE_ONE = 1;

  input clk;
  input [FP_W-1:0] u_s1;
  input [FP_W-1:0] v_s1;
  input [SC_WRAP_W-1:0] wrap_u_s1;
  input [SC_WRAP_W-1:0] wrap_v_s1;
  input cube_s1;
  input [PC_FACE_W-1:0] face_s1;
  input point_s1;
  input [TC_WM1_W-1:0] width_m1_s1;
  input [TC_HM1_W-1:0] height_m1_s1;
  input [PC_LEVEL_W-1:0] level_s1;
  input [PC_LAYER_W-1:0] layer_s1;
  input [TC_STRIDE_W-1:0] stride_s1;
  input [LAST_OFFSET*TC_LOFF_W-1:0] offsets_s1;
  input [TC_BASE_W-1:0] base_s2;
  input block_s2;
  input [CPT_ECLASS_W-1:0] elem_s2;
  input block_s4;
  input [CPT_ECLASS_W-1:0] elem_s4;
  input [FACES*BASE_W-1:0] face_offsets_s5;
  input [CPT_ECLASS_W-1:0] elem_s5;
  input block_s5;
  input active_s5;
  input gauss_s5;
  input blend_s5;
  input weight_s5;
  output [CPT_TBANKS*LE_W-1:0] line_s5;
  output [TEXELS*TE_W-1:0] tex_s5;
  output [TEXELS-1:0] bflag_s5;
  output [TEXELS*SUB_W-1:0] sub_s5;
  output [LEVELS*FRAC_W-1:0] fx_s5;
  output [LEVELS*FRAC_W-1:0] fy_s5;
  output fine_group_s5;

  // level sizes and offsets; a cube takes its layer offset per texel from the texel's face
  wire [SIZE_W-1:0] width_s1 = {1'b0, width_m1_s1} + 1'b1;
  wire [SIZE_W-1:0] height_s1 = {1'b0, height_m1_s1} + 1'b1;
  wire [PC_LAYER_W-1:0] array_layer_s1 = cube_s1 ? {PC_LAYER_W{1'b0}} : layer_s1;
  wire [BASE_W-1:0] layer_offset_s1 = {{(BASE_W - PC_LAYER_W) {1'b0}}, array_layer_s1} * stride_s1;

  reg [LEVELS*SIZE_W-1:0] width_s2;
  reg [LEVELS*SIZE_W-1:0] height_s2;
  reg [LEVEL_W-1:0] level_s2[0:LEVELS-1];
  reg [TC_LOFF_W-1:0] offset_s2[0:LEVELS-1];
  reg [BASE_W-1:0] layer_offset_s2;
  reg [LAYER_SET_W-1:0] layer_s2;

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
    layer_s2 <= array_layer_s1[LAYER_SET_W-1:0];
  end

  // coordinates, folded onto the faces of a cube
  wire [TEXELS*COORD_W-1:0] x_s4;
  wire [TEXELS*COORD_W-1:0] y_s4;
  wire [TEXELS*ROW_W-1:0] row_s4;
  wire [TEXELS*COORD_W-1:0] row_offset_s4;
  wire [TEXELS*FACE_W-1:0] face_s4;
  wire [TEXELS-1:0] border_s4;
  wire [LEVELS*FRAC_W-1:0] frac_x_s4;
  wire [LEVELS*FRAC_W-1:0] frac_y_s4;

  cpt_addr_coord u_coord (
      .clk(clk),
      .u_s1(u_s1),
      .v_s1(v_s1),
      .wrap_u_s1(wrap_u_s1),
      .wrap_v_s1(wrap_v_s1),
      .cube_s1(cube_s1),
      .face_s1(face_s1),
      .point_s1(point_s1),
      .width_s2(width_s2),
      .height_s2(height_s2),
      .block_s4(block_s4),
      .elem_s4(elem_s4),
      .x_s4(x_s4),
      .row_s4(row_s4),
      .row_offset_s4(row_offset_s4),
      .y_s4(y_s4),
      .face_s4(face_s4),
      .border_s4(border_s4),
      .fx_s4(frac_x_s4),
      .fy_s4(frac_y_s4)
  );

  // level base and lines per tile row
  reg [LINES_W-1:0] row_lines_s3[0:LEVELS-1];
  reg [BASE_W-1:0] level_base_s3[0:LEVELS-1];
  reg [3:0] level_s3[0:LEVELS-1];
  reg [LAYER_SET_W-1:0] layer_s3;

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

  reg [LINES_W-1:0] row_lines_s4[0:LEVELS-1];
  reg [BASE_W-1:0] level_base_s4[0:LEVELS-1];
  reg [3:0] level_s4[0:LEVELS-1];
  reg [LAYER_SET_W-1:0] layer_s4;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_level_s4
      always @(posedge clk) begin
        row_lines_s4[j] <= row_lines_s3[j];
        level_base_s4[j] <= level_base_s3[j];
        level_s4[j] <= level_s3[j];
      end
    end
  endgenerate

  always @(posedge clk) begin
    layer_s4 <= layer_s3;
  end

  // line of every texel within its level; the face offset of a cube texel is added in stage 5
  reg [LINE_W-1:0] level_line_s5[0:TEXELS-1];
  reg [COORD_W-1:0] x_s5[0:TEXELS-1];
  reg [COORD_W-1:0] y_s5[0:TEXELS-1];
  reg [FACE_W-1:0] face_s5[0:TEXELS-1];
  reg [TEXELS-1:0] border_s5;
  reg [3:0] level_s5[0:LEVELS-1];
  reg [LAYER_SET_W-1:0] layer_s5;
  reg [LEVELS*FRAC_W-1:0] frac_x_s5;
  reg [LEVELS*FRAC_W-1:0] frac_y_s5;

  genvar k;
  generate
    for (k = 0; k < TEXELS; k = k + 1) begin : g_row
      localparam LV = k / CORNERS;
      wire [  ROW_W-1:0] row = row_s4[k*ROW_W+:ROW_W];
      wire [COORD_W-1:0] row_offset = row_offset_s4[k*COORD_W+:COORD_W];
      wire [ LINE_W-1:0] lines = {{(LINE_W - LINES_W) {1'b0}}, row_lines_s4[LV]};
      wire [ LINE_W-1:0] level_line = {level_base_s4[LV], 2'b00};

      always @(posedge clk) begin
        level_line_s5[k] <= level_line + {{(LINE_W - ROW_W) {1'b0}}, row} * lines +
            {{(LINE_W - COORD_W) {1'b0}}, row_offset};
        x_s5[k] <= x_s4[k*COORD_W+:COORD_W];
        y_s5[k] <= y_s4[k*COORD_W+:COORD_W];
        face_s5[k] <= face_s4[k*FACE_W+:FACE_W];
        border_s5[k] <= border_s4[k];
      end
    end

    for (j = 0; j < LEVELS; j = j + 1) begin : g_level_s5
      always @(posedge clk) begin
        level_s5[j] <= level_s4[j];
      end
    end
  endgenerate

  always @(posedge clk) begin
    layer_s5  <= layer_s4;
    frac_x_s5 <= frac_x_s4;
    frac_y_s5 <= frac_y_s4;
  end

  assign fx_s5 = frac_x_s5;
  assign fy_s5 = frac_y_s5;
  assign fine_group_s5 = level_s5[0][0];

  // texels: line, natural tag bank, element row and column
  wire [TEXELS-1:0] tex_en;
  wire [TEXELS*LINE_W-1:0] tex_line;
  wire [TEXELS*SET_W-1:0] tex_set;
  wire [TEXELS*BANK_W-1:0] tex_natural;
  wire [TEXELS*EROW_W-1:0] tex_row;
  wire [TEXELS*TE_COL_W-1:0] tex_col;
  wire [TEXELS*KEY_W-1:0] tex_key;
  // the checker reads every texel's line coordinates and face
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TEXELS*2*COORD_W-1:0] tex_lxy;
  wire [TEXELS*FACE_W-1:0] tex_face;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (k = 0; k < TEXELS; k = k + 1) begin : g_texel
      localparam LV = k / CORNERS;
      localparam COL = k % 2;
      localparam ROW = (k / 2) % 2;

      wire [COORD_W-1:0] x = x_s5[k];
      wire [COORD_W-1:0] y = y_s5[k];
      wire [COORD_W-1:0] ex = block_s5 ? {2'b00, x[COORD_W-1:2]} : x;
      wire [COORD_W-1:0] ey = block_s5 ? {2'b00, y[COORD_W-1:2]} : y;
      wire [FRAC_W-1:0] fx = frac_x_s5[LV*FRAC_W+:FRAC_W];
      wire [FRAC_W-1:0] fy = frac_y_s5[LV*FRAC_W+:FRAC_W];
      wire [LAYER_SET_W-1:0] layer = layer_s5 ^ {1'b0, face_s5[k]};

      reg [COORD_W-1:0] lx;
      reg [COORD_W-1:0] ly;
      reg [EROW_W-1:0] row;
      reg [TE_COL_W-1:0] column;
      reg [BASE_W-1:0] face_offset;
      always @(*) begin
        case (elem_s5)
          CPT_ELEM_8B: begin
            lx = ex >> 2;
            ly = ey >> 1;
            row = {1'b0, ey[0]};
            column = {ex[1:0], 1'b0};
          end
          CPT_ELEM_16B: begin
            lx = ex >> 1;
            ly = ey >> 1;
            row = {1'b0, ey[0]};
            column = {ex[0], 2'b00};
          end
          default: begin
            lx = ex >> 2;
            ly = ey >> 2;
            row = ey[1:0];
            column = {ey[1], ex[1:0]};
          end
        endcase
      end

      always @(*) begin
        case (face_s5[k])
          3'd1: face_offset = face_offsets_s5[1*BASE_W+:BASE_W];
          3'd2: face_offset = face_offsets_s5[2*BASE_W+:BASE_W];
          3'd3: face_offset = face_offsets_s5[3*BASE_W+:BASE_W];
          3'd4: face_offset = face_offsets_s5[4*BASE_W+:BASE_W];
          3'd5: face_offset = face_offsets_s5[5*BASE_W+:BASE_W];
          default: face_offset = face_offsets_s5[0+:BASE_W];
        endcase
      end

      assign tex_line[k*LINE_W+:LINE_W] = level_line_s5[k] + {face_offset, 2'b00};
      assign tex_natural[k*BANK_W+:BANK_W] = {ly[0], lx[0]};
      assign tex_row[k*EROW_W+:EROW_W] = row;
      assign tex_col[k*TE_COL_W+:TE_COL_W] = column;
      assign tex_set[k*SET_W+:SET_W] = lx[4:1] ^ {ly[2:1], ly[4:3]} ^ level_s5[LV] ^ layer;
      assign tex_lxy[k*2*COORD_W+:2*COORD_W] = {ly, lx};
      assign tex_face[k*FACE_W+:FACE_W] = face_s5[k];
      assign tex_key[k*KEY_W+:KEY_W] = {face_s5[k], ly, lx};
      assign sub_s5[k*SUB_W+:SUB_W] = block_s5 ? {y[1:0], x[1:0]} : {SUB_W{1'b0}};

      // a zero factor in the weight product drops the texel, and a border texel reads nothing;
      // the gaussian axis weights are never zero
      wire x_used = (COL == 0) || (fx != {FRAC_W{1'b0}}) || gauss_s5;
      wire y_used = (ROW == 0) || (fy != {FRAC_W{1'b0}}) || gauss_s5;
      wire level_used = (LV == 0) || blend_s5;
      wire weighted = active_s5 && weight_s5 && x_used && y_used && level_used;
      assign tex_en[k]   = weighted && !border_s5[k];
      assign bflag_s5[k] = weighted && border_s5[k];
    end
  endgenerate

  // placement per level, by line or by corner
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVELS-1:0] corner_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TEXELS*BANK_W-1:0] tex_bank;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_place
      localparam T = j * CORNERS;

      // texels of a cube footprint can sit on three faces, so every pair is compared
      reg clash;
      integer a;
      integer b;
      always @(*) begin
        clash = 1'b0;
        for (a = 0; a < CORNERS; a = a + 1) begin
          for (b = a + 1; b < CORNERS; b = b + 1) begin
            if (tex_en[T+a] && tex_en[T+b]) begin
              if (tex_key[(T+a)*KEY_W+:KEY_W] == tex_key[(T+b)*KEY_W+:KEY_W]) begin
                if ((tex_row[(T+a)*EROW_W+:EROW_W] != tex_row[(T+b)*EROW_W+:EROW_W]) &&
                    (tex_row[(T+a)*EROW_W] == tex_row[(T+b)*EROW_W])) begin
                  clash = 1'b1;
                end
              end else if (tex_natural[(T+a)*BANK_W+:BANK_W] == tex_natural[(T+b)*BANK_W+:BANK_W]) begin
                clash = 1'b1;
              end
            end
          end
        end
      end

      assign corner_s5[j] = clash;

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
      localparam LV = k / CORNERS;
      wire [TE_W-1:0] entry;
      assign entry[TE_EN_BIT] = 1'b1;
      assign entry[TE_TB_LSB+:TE_TB_W] = {level_s5[LV][0], tex_bank[k*BANK_W+:BANK_W]};
      assign entry[TE_PAR_BIT] = tex_row[k*EROW_W];
      assign entry[TE_COL_LSB+:TE_COL_W] = tex_col[k*TE_COL_W+:TE_COL_W];
      assign tex_s5[k*TE_W+:TE_W] = tex_en[k] ? entry : {TE_W{1'b0}};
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
        wire from_fine = (level_s5[0][0] == j[0]);
        assign line_s5[(j*CORNERS+b)*LE_W+:LE_W] = from_fine ? g_line_level[0].g_line[b].entry :
            g_line_level[1].g_line[b].entry;
      end
    end
  endgenerate

endmodule
