module cpt_addr_chk (
    clk,
    rst_n,
    pc_valid,
    pc_data,
    pq_credit,
    ps_valid,
    ps_data,
    ps_ready,
    queue_push,
    queue_full,
    valid_s5,
    tex_en_s5,
    tex_line_s5,
    tex_row_s5,
    tex_bank_s5,
    tex_lxy_s5,
    tex_face_s5,
    bflag_s5,
    corner_s5,
    pass_s5,
    fixed_s1,
    depth_s1,
    valid_s3,
    fold_s3,
    recip_s3,
    u_low_s4,
    u_high_s4,
    u_size_s4,
    v_low_s4,
    v_high_s4,
    v_size_s4,
    cube_s4,
    probe_face_s4,
    u_index_s4,
    v_index_s4,
    valid_s4,
    texel_x_s4,
    texel_y_s4,
    texel_face_s4
);

  // verilator lint_off UNUSEDPARAM
  `include "cpt_defs.vh"
  `include "cpt_rec.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int TEXELS = CPT_LANES * CPT_TEXELS;
  localparam int LEVELS = 2;
  localparam int CORNERS = CPT_TBANKS_PER_GROUP;
  localparam int LINE_W = CPT_LINE_ADDR_W;
  localparam int SIZE_W = 15;
  localparam int COORD_W = 14;
  localparam int AXES = CPT_LANES * LEVELS;
  localparam int COUNT_W = 5;
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_PTR_W = 4;
  localparam int ORDER_W = CPT_SLOT_W + 3;
  localparam int INDEX_W = SIZE_W + 1;
  localparam int FACE_W = PC_FACE_W;
  localparam int FACES = 6;
  localparam int FIXED_W = 34;
  localparam int DEPTH_W = 33;
  localparam int RECIP_W = 25;
  localparam int RECIP_LAST = 5592405;

  input logic clk;
  input logic rst_n;
  input logic pc_valid;
  input logic [PC_W-1:0] pc_data;
  input logic pq_credit;
  input logic ps_valid;
  input logic [PS_W-1:0] ps_data;
  input logic ps_ready;
  input logic queue_push;
  input logic queue_full;
  input logic valid_s5;
  input logic [TEXELS-1:0] tex_en_s5;
  input logic [TEXELS*LINE_W-1:0] tex_line_s5;
  input logic [TEXELS*2-1:0] tex_row_s5;
  input logic [TEXELS*2-1:0] tex_bank_s5;
  input logic [TEXELS*2*COORD_W-1:0] tex_lxy_s5;
  input logic [TEXELS*FACE_W-1:0] tex_face_s5;
  input logic [TEXELS-1:0] bflag_s5;
  input logic [CPT_LANES*LEVELS-1:0] corner_s5;
  input logic [PS_W-1:0] pass_s5;
  input logic [CPT_LANES*2*FIXED_W-1:0] fixed_s1;
  input logic [CPT_LANES*2*DEPTH_W-1:0] depth_s1;
  input logic valid_s3;
  input logic [CPT_LANES-1:0] fold_s3;
  input logic [CPT_LANES*RECIP_W-1:0] recip_s3;
  input logic [AXES*COORD_W-1:0] u_low_s4;
  input logic [AXES*COORD_W-1:0] u_high_s4;
  input logic [AXES*SIZE_W-1:0] u_size_s4;
  input logic [AXES*COORD_W-1:0] v_low_s4;
  input logic [AXES*COORD_W-1:0] v_high_s4;
  input logic [AXES*SIZE_W-1:0] v_size_s4;
  input logic cube_s4;
  input logic [CPT_LANES*FACE_W-1:0] probe_face_s4;
  input logic [AXES*INDEX_W-1:0] u_index_s4;
  input logic [AXES*INDEX_W-1:0] v_index_s4;
  input logic valid_s4;
  input logic [TEXELS*COORD_W-1:0] texel_x_s4;
  input logic [TEXELS*COORD_W-1:0] texel_y_s4;
  input logic [TEXELS*FACE_W-1:0] texel_face_s4;

  default clocking cb @(posedge clk);
  endclocking
  // flops come up random in simulation, so nothing is checked before the first reset
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  default disable iff (!rst_n || !reset_seen);

  wire pass_leave = ps_valid && ps_ready;

  // queue
  a_push_not_full :
  assert property (queue_push |-> !queue_full)
  else $error("cpt_addr: push into a full pass queue");

  a_push_per_probe :
  assert property (queue_push == valid_s5)
  else $error("cpt_addr: probe cycle without exactly one pass");

  // credits
  logic [COUNT_W-1:0] in_unit_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_unit_q <= '0;
    end else begin
      in_unit_q <= in_unit_q + COUNT_W'(pc_valid) - COUNT_W'(pq_credit);
    end
  end

  a_credit_per_pass :
  assert property (pq_credit == pass_leave)
  else $error("cpt_addr: credit not returned with its pass");

  a_credit_once :
  assert property (pq_credit |-> (in_unit_q != '0))
  else $error("cpt_addr: credit returned without a probe cycle in the unit");

  a_probe_has_credit :
  assert property (pc_valid |-> (in_unit_q < COUNT_W'(CPT_PQ_DEPTH)))
  else $error("cpt_addr: probe cycle sent without a pass queue credit");

  // one pass per probe cycle, in order
  logic [ORDER_W-1:0] order_q[ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] order_wr_q;
  logic [ORDER_PTR_W-1:0] order_rd_q;
  wire [ORDER_W-1:0] pc_order = {
    pc_data[PC_LAST_BIT],
    pc_data[PC_FIRST_BIT],
    pc_data[PC_ERR_BIT],
    pc_data[PC_SLOT_LSB+:CPT_SLOT_W]
  };
  wire [ORDER_W-1:0] ps_order = {
    ps_data[PS_QLAST_BIT],
    ps_data[PS_QFIRST_BIT],
    ps_data[PS_ERR_BIT],
    ps_data[PS_SLOT_LSB+:CPT_SLOT_W]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (pc_valid) begin
        order_q[order_wr_q] <= pc_order;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (pass_leave) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  a_pass_in_order :
  assert property (pass_leave |-> (in_unit_q != '0) && (ps_order == order_q[order_rd_q]))
  else $error("cpt_addr: pass does not match the next probe cycle");

  // the pass leaves the queue exactly as stage 5 formed it
  logic [PS_W-1:0] record_q[ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] record_wr_q;
  logic [ORDER_PTR_W-1:0] record_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wr_q <= '0;
      record_rd_q <= '0;
    end else begin
      if (queue_push) begin
        record_q[record_wr_q] <= pass_s5;
        record_wr_q <= record_wr_q + 1'b1;
      end
      if (pass_leave) begin
        record_rd_q <= record_rd_q + 1'b1;
      end
    end
  end

  a_pass_unchanged :
  assert property (pass_leave |-> (record_wr_q != record_rd_q) && (ps_data == record_q[record_rd_q]))
  else $error("cpt_addr: pass record changed in the pass queue");

  // handshake
  a_ps_hold :
  assert property (ps_valid && !ps_ready |=> ps_valid && $stable(ps_data))
  else $error("cpt_addr: pass changed while stalled");

  a_ps_known :
  assert property (ps_valid |-> !$isunknown(ps_data[PS_LINE_LSB-1:0]))
  else $error("cpt_addr: pass control bits unknown");

  // record fields
  function automatic logic [TE_W-1:0] tex_entry(input logic [PS_W-1:0] pass, input int texel);
    return pass[PS_TEX_LSB+texel*TE_W+:TE_W];
  endfunction

  function automatic logic [LE_W-1:0] line_entry(input logic [PS_W-1:0] pass, input int lane,
                                                 input int tbank);
    return pass[PS_LINE_LSB+(lane*CPT_TBANKS+tbank)*LE_W+:LE_W];
  endfunction

  // texel entries name valid line entries, and every valid line entry serves a texel
  function automatic logic entries_consistent(input logic [PS_W-1:0] pass);
    logic ok = 1'b1;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      logic [CPT_TBANKS-1:0] used = '0;
      for (int k = 0; k < CPT_TEXELS; k++) begin
        logic [TE_W-1:0] entry = tex_entry(pass, lane * CPT_TEXELS + k);
        if (entry[TE_EN_BIT]) begin
          used[entry[TE_TB_LSB+:TE_TB_W]] = 1'b1;
          if (pass[PS_SB_LSB+SB_BFLAG_LSB+lane*CPT_TEXELS+k]) ok = 1'b0;
        end
      end
      for (int tbank = 0; tbank < CPT_TBANKS; tbank++) begin
        if (line_entry(pass, lane, tbank) [LE_VALID_BIT] != used[tbank]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // the texels of one level share a group, and the two levels use opposite groups
  function automatic logic groups_consistent(input logic [PS_W-1:0] pass);
    logic ok = 1'b1;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      logic [LEVELS-1:0] seen = '0;
      logic [LEVELS-1:0] group = '0;
      for (int k = 0; k < CPT_TEXELS; k++) begin
        logic [TE_W-1:0] entry = tex_entry(pass, lane * CPT_TEXELS + k);
        logic level = 1'(k / CORNERS);
        logic entry_group = entry[TE_TB_LSB+TE_TB_W-1];
        if (entry[TE_EN_BIT]) begin
          if (seen[level] && (group[level] != entry_group)) ok = 1'b0;
          seen[level]  = 1'b1;
          group[level] = entry_group;
        end
      end
      if ((seen == 2'b11) && (group[0] == group[1])) ok = 1'b0;
    end
    return ok;
  endfunction

  // masked lanes and error probe cycles read nothing and flag no border texel
  function automatic logic [CPT_LANES-1:0] lane_activity(input logic [PS_W-1:0] pass);
    logic [CPT_LANES-1:0] active = '0;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      for (int tbank = 0; tbank < CPT_TBANKS; tbank++) begin
        active[lane] |= line_entry(pass, lane, tbank) [LE_VALID_BIT];
      end
      for (int k = 0; k < CPT_TEXELS; k++) begin
        active[lane] |= tex_entry(pass, lane * CPT_TEXELS + k) [TE_EN_BIT];
        active[lane] |= pass[PS_SB_LSB+SB_BFLAG_LSB+lane*CPT_TEXELS+k];
      end
    end
    return active;
  endfunction

  wire [CPT_LANES-1:0] head_activity = lane_activity(ps_data);

  a_entries_consistent :
  assert property (ps_valid |-> entries_consistent(ps_data))
  else $error("cpt_addr: texel and line entries of the pass disagree");

  a_groups_consistent :
  assert property (ps_valid |-> groups_consistent(ps_data))
  else $error("cpt_addr: texels of one level in two groups, or both levels in one group");

  a_masked_lane_quiet :
  assert property (ps_valid |-> ((head_activity & ~ps_data[PS_SB_LSB+SB_LMASK_LSB+:CPT_LANES]) == '0))
  else $error("cpt_addr: masked lane reads texels");

  a_error_quiet :
  assert property (ps_valid && ps_data[PS_ERR_BIT] |-> (head_activity == '0))
  else $error("cpt_addr: error probe cycle reads texels");

  // placement at stage 5, from the texels' own lines, faces and rows
  function automatic logic [CPT_LANES*LEVELS-1:0] corner_rule(
      input logic [TEXELS-1:0] en, input logic [TEXELS*2-1:0] row,
      input logic [TEXELS*2*COORD_W-1:0] lxy, input logic [TEXELS*FACE_W-1:0] face);
    logic [CPT_LANES*LEVELS-1:0] corner = '0;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      for (int level = 0; level < LEVELS; level++) begin
        for (int a = 0; a < CORNERS; a++) begin
          for (int b = a + 1; b < CORNERS; b++) begin
            automatic int ta = lane * CPT_TEXELS + level * CORNERS + a;
            automatic int tb = lane * CPT_TEXELS + level * CORNERS + b;
            automatic logic [2*COORD_W-1:0] lxy_a = lxy[ta*2*COORD_W+:2*COORD_W];
            automatic logic [2*COORD_W-1:0] lxy_b = lxy[tb*2*COORD_W+:2*COORD_W];
            automatic logic [1:0] natural_a = {lxy_a[COORD_W], lxy_a[0]};
            automatic logic [1:0] natural_b = {lxy_b[COORD_W], lxy_b[0]};
            automatic logic [1:0] row_a = row[ta*2+:2];
            automatic logic [1:0] row_b = row[tb*2+:2];
            automatic
            logic
            same_line = (lxy_a == lxy_b) && (face[ta*FACE_W+:FACE_W] == face[tb*FACE_W+:FACE_W]);
            if (en[ta] && en[tb]) begin
              if (!same_line && (natural_a == natural_b)) corner[lane*LEVELS+level] = 1'b1;
              if (same_line && (row_a != row_b) && (row_a[0] == row_b[0])) begin
                corner[lane*LEVELS+level] = 1'b1;
              end
            end
          end
        end
      end
    end
    return corner;
  endfunction

  // two texels in one tag bank come from one line, and from opposite parities when their rows differ
  function automatic logic banks_clean(input logic [TEXELS-1:0] en,
                                       input logic [TEXELS*LINE_W-1:0] line,
                                       input logic [TEXELS*2-1:0] row, input logic [PS_W-1:0] pass);
    logic ok = 1'b1;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      for (int a = 0; a < CPT_TEXELS; a++) begin
        automatic int ta = lane * CPT_TEXELS + a;
        automatic logic [TE_W-1:0] entry_a = tex_entry(pass, ta);
        automatic logic [TE_TB_W-1:0] tbank_a = entry_a[TE_TB_LSB+:TE_TB_W];
        automatic int slot = PS_LINE_LSB + (lane * CPT_TBANKS + int'(tbank_a)) * LE_W;
        if (en[ta]) begin
          if (pass[slot+LE_ADDR_LSB+:LINE_W] != line[ta*LINE_W+:LINE_W]) ok = 1'b0;
          if (entry_a[TE_PAR_BIT] != row[ta*2]) ok = 1'b0;
        end
        for (int b = a + 1; b < CPT_TEXELS; b++) begin
          automatic int tb = lane * CPT_TEXELS + b;
          automatic logic [TE_TB_W-1:0] tbank_b = pass[PS_TEX_LSB+tb*TE_W+TE_TB_LSB+:TE_TB_W];
          if (en[ta] && en[tb] && (tbank_a == tbank_b)) begin
            if (line[ta*LINE_W+:LINE_W] != line[tb*LINE_W+:LINE_W]) ok = 1'b0;
            if ((row[ta*2+:2] != row[tb*2+:2]) && (row[ta*2] == row[tb*2])) ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // natural tag bank, or the corner under corner placement
  function automatic logic placement_followed(
      input logic [TEXELS-1:0] en, input logic [TEXELS*2-1:0] bank,
      input logic [TEXELS*2*COORD_W-1:0] lxy, input logic [CPT_LANES*LEVELS-1:0] corner);
    logic ok = 1'b1;
    for (int t = 0; t < TEXELS; t++) begin
      automatic int lane = t / CPT_TEXELS;
      automatic int level = (t % CPT_TEXELS) / CORNERS;
      automatic logic [2*COORD_W-1:0] lxy_t = lxy[t*2*COORD_W+:2*COORD_W];
      automatic
      logic [1:0]
      expected = corner[lane*LEVELS+level] ? 2'(t % CORNERS) : {lxy_t[COORD_W], lxy_t[0]};
      if (en[t] && (bank[t*2+:2] != expected)) ok = 1'b0;
    end
    return ok;
  endfunction

  a_corner_rule :
  assert property (valid_s5 |-> corner_s5 == corner_rule(
      tex_en_s5, tex_row_s5, tex_lxy_s5, tex_face_s5
  ))
  else $error("cpt_addr: corner placement chosen against the collision rule");

  a_placement :
  assert property (valid_s5 |-> placement_followed(tex_en_s5, tex_bank_s5, tex_lxy_s5, corner_s5))
  else $error("cpt_addr: texel placed in the wrong tag bank");

  a_banks_clean :
  assert property (valid_s5 |-> banks_clean(tex_en_s5, tex_line_s5, tex_row_s5, pass_s5))
  else $error("cpt_addr: two lines, or two rows of one parity, in one tag bank of a lane");

  // texel coordinates inside their level
  logic coord_outside;
  always_comb begin
    coord_outside = 1'b0;
    for (int a = 0; a < AXES; a++) begin
      if ((SIZE_W'(u_low_s4[a*COORD_W+:COORD_W]) >= u_size_s4[a*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(u_high_s4[a*COORD_W+:COORD_W]) >= u_size_s4[a*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(v_low_s4[a*COORD_W+:COORD_W]) >= v_size_s4[a*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(v_high_s4[a*COORD_W+:COORD_W]) >= v_size_s4[a*SIZE_W+:SIZE_W])) begin
        coord_outside = 1'b1;
      end
    end
  end

  a_coord_inside_level :
  assert property (valid_s4 |-> !coord_outside)
  else $error("cpt_addr: texel coordinate outside its level");

  // every texel, folded or clamped, lies inside its level
  logic cube_s5;
  logic [CPT_LANES-1:0] active_s2;
  logic [CPT_LANES-1:0] active_s3;
  logic [CPT_LANES-1:0] active_s4;
  always_ff @(posedge clk) begin
    active_s2 <= pc_data[PC_LMASK_LSB+:CPT_LANES] & {CPT_LANES{!pc_data[PC_ERR_BIT]}};
    active_s3 <= active_s2;
    active_s4 <= active_s3;
    cube_s5 <= cube_s4;
  end

  logic texel_outside;
  always_comb begin
    texel_outside = 1'b0;
    for (int t = 0; t < TEXELS; t++) begin
      automatic int axis = t / CORNERS;
      if ((SIZE_W'(texel_x_s4[t*COORD_W+:COORD_W]) >= u_size_s4[axis*SIZE_W+:SIZE_W]) ||
          (SIZE_W'(texel_y_s4[t*COORD_W+:COORD_W]) >= v_size_s4[axis*SIZE_W+:SIZE_W])) begin
        texel_outside = 1'b1;
      end
    end
  end

  a_texel_inside_level :
  assert property (valid_s4 |-> !texel_outside)
  else $error("cpt_addr: texel outside its level");

  // cube faces: a folded probe lies on its face, a texel lies on the probe's face or on one
  // of its four neighbours, and nothing is a border texel
  logic probe_outside;
  always_comb begin
    probe_outside = 1'b0;
    for (int a = 0; a < AXES; a++) begin
      if ((u_index_s4[a*INDEX_W+:INDEX_W] > INDEX_W'(u_size_s4[a*SIZE_W+:SIZE_W])) ||
          (v_index_s4[a*INDEX_W+:INDEX_W] > INDEX_W'(v_size_s4[a*SIZE_W+:SIZE_W]))) begin
        probe_outside = 1'b1;
      end
    end
  end

  logic face_wrong;
  logic face_folded;
  always_comb begin
    face_wrong  = 1'b0;
    face_folded = 1'b0;
    for (int t = 0; t < TEXELS; t++) begin
      automatic int lane = t / CPT_TEXELS;
      automatic logic [FACE_W-1:0] probe = probe_face_s4[lane*FACE_W+:FACE_W];
      automatic logic [FACE_W-1:0] face = texel_face_s4[t*FACE_W+:FACE_W];
      if (active_s4[lane]) begin
        if ((face >= FACE_W'(FACES)) || (face == (probe ^ FACE_W'(1)))) face_wrong = 1'b1;
        if (face != probe) face_folded = 1'b1;
      end
    end
  end

  wire  cube_s1 = (pc_data[PC_TCTX_LSB+TC_TYPE_LSB+:TC_TYPE_W] == CPT_TYPE_CUBE);
  logic sent_face_wrong;
  always_comb begin
    sent_face_wrong = 1'b0;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      if (pc_data[PC_LMASK_LSB+lane] &&
          (pc_data[PC_FACE_LSB+lane*FACE_W+:FACE_W] >= FACE_W'(FACES))) begin
        sent_face_wrong = 1'b1;
      end
    end
  end

  a_cube_face_sent :
  assert property (pc_valid && cube_s1 && !pc_data[PC_ERR_BIT] |-> !sent_face_wrong)
  else $error("cpt_addr: cube lane sent with a face number above 5");

  a_cube_probe_on_face :
  assert property (valid_s4 && cube_s4 |-> !probe_outside)
  else $error("cpt_addr: folded cube probe outside its face");

  a_cube_texel_face :
  assert property (valid_s4 && cube_s4 |-> !face_wrong)
  else $error("cpt_addr: cube texel on the opposite face or on no face");

  a_cube_no_border :
  assert property (valid_s5 && cube_s5 |-> (bflag_s5 == '0))
  else $error("cpt_addr: border texel in a cube map");

  // probe fold: the depth of each axis agrees with its fixed coordinate U + 2^32, and the
  // reciprocal stays within the table's range
  logic depth_wrong;
  always_comb begin
    depth_wrong = 1'b0;
    for (int a = 0; a < 2 * CPT_LANES; a++) begin
      automatic logic [FIXED_W-1:0] fixed = fixed_s1[a*FIXED_W+:FIXED_W];
      automatic logic [FIXED_W-1:0] depth = FIXED_W'(depth_s1[a*DEPTH_W+:DEPTH_W]);
      automatic logic [FIXED_W-1:0] want;
      if (fixed < (FIXED_W'(1) << 32)) want = (FIXED_W'(1) << 32) - fixed;
      else if (fixed > (FIXED_W'(1) << 33)) want = fixed - (FIXED_W'(1) << 33);
      else want = '0;
      if (depth != want) depth_wrong = 1'b1;
    end
  end

  a_fold_depth :
  assert property (pc_valid && cube_s1 |-> !depth_wrong)
  else $error("cpt_addr: cube depth disagrees with the fixed-point coordinate");

  logic recip_wrong;
  always_comb begin
    recip_wrong = 1'b0;
    for (int lane = 0; lane < CPT_LANES; lane++) begin
      automatic logic [RECIP_W-1:0] recip = recip_s3[lane*RECIP_W+:RECIP_W];
      if (fold_s3[lane] && ((recip < RECIP_W'(RECIP_LAST)) || (recip > (RECIP_W'(1) << 24)))) begin
        recip_wrong = 1'b1;
      end
    end
  end

  a_fold_recip_range :
  assert property (valid_s3 |-> !recip_wrong)
  else $error("cpt_addr: fold reciprocal outside [R[1024], 2^24]");

  // coverage
  c_cube_fold_deep :
  cover property (valid_s3 && (fold_s3 != '0) && (recip_s3[0+:RECIP_W] == RECIP_W'(RECIP_LAST)));
  c_corner :
  cover property (valid_s5 && (corner_s5 != '0));
  c_cube_fold :
  cover property (valid_s4 && cube_s4 && face_folded);
  c_cube_corner :
  cover property (valid_s5 && cube_s5 && (corner_s5 != '0));
  c_border :
  cover property (ps_valid && (ps_data[PS_SB_LSB+SB_BFLAG_LSB+:TEXELS] != '0));
  c_border_and_texture :
  cover property (ps_valid && (ps_data[PS_SB_LSB+SB_BFLAG_LSB+:CPT_TEXELS] != '0) && tex_entry(
      ps_data, 0
  ) [TE_EN_BIT]);
  c_stall :
  cover property (ps_valid && !ps_ready);

endmodule

bind cpt_addr cpt_addr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pc_valid(pc_valid),
    .pc_data(pc_data),
    .pq_credit(pq_credit),
    .ps_valid(ps_valid),
    .ps_data(ps_data),
    .ps_ready(ps_ready),
    .queue_push(addr_valid_s5),
    .queue_full(addr_queue_full),
    .valid_s5(addr_valid_s5),
    .tex_en_s5({
      g_lane[3].u_lane.tex_en,
      g_lane[2].u_lane.tex_en,
      g_lane[1].u_lane.tex_en,
      g_lane[0].u_lane.tex_en
    }),
    .tex_line_s5({
      g_lane[3].u_lane.tex_line,
      g_lane[2].u_lane.tex_line,
      g_lane[1].u_lane.tex_line,
      g_lane[0].u_lane.tex_line
    }),
    .tex_row_s5({
      g_lane[3].u_lane.tex_row,
      g_lane[2].u_lane.tex_row,
      g_lane[1].u_lane.tex_row,
      g_lane[0].u_lane.tex_row
    }),
    .tex_bank_s5({
      g_lane[3].u_lane.tex_bank,
      g_lane[2].u_lane.tex_bank,
      g_lane[1].u_lane.tex_bank,
      g_lane[0].u_lane.tex_bank
    }),
    .tex_lxy_s5({
      g_lane[3].u_lane.tex_lxy,
      g_lane[2].u_lane.tex_lxy,
      g_lane[1].u_lane.tex_lxy,
      g_lane[0].u_lane.tex_lxy
    }),
    .tex_face_s5({
      g_lane[3].u_lane.tex_face,
      g_lane[2].u_lane.tex_face,
      g_lane[1].u_lane.tex_face,
      g_lane[0].u_lane.tex_face
    }),
    .bflag_s5(addr_bflag_s5),
    .corner_s5({
      g_lane[3].u_lane.corner_s5,
      g_lane[2].u_lane.corner_s5,
      g_lane[1].u_lane.corner_s5,
      g_lane[0].u_lane.corner_s5
    }),
    .pass_s5(addr_pass_s5),
    .fixed_s1({
      g_lane[3].u_lane.u_coord.v_fixed_s1,
      g_lane[3].u_lane.u_coord.u_fixed_s1,
      g_lane[2].u_lane.u_coord.v_fixed_s1,
      g_lane[2].u_lane.u_coord.u_fixed_s1,
      g_lane[1].u_lane.u_coord.v_fixed_s1,
      g_lane[1].u_lane.u_coord.u_fixed_s1,
      g_lane[0].u_lane.u_coord.v_fixed_s1,
      g_lane[0].u_lane.u_coord.u_fixed_s1
    }),
    .depth_s1({
      g_lane[3].u_lane.u_coord.v_depth_s1,
      g_lane[3].u_lane.u_coord.u_depth_s1,
      g_lane[2].u_lane.u_coord.v_depth_s1,
      g_lane[2].u_lane.u_coord.u_depth_s1,
      g_lane[1].u_lane.u_coord.v_depth_s1,
      g_lane[1].u_lane.u_coord.u_depth_s1,
      g_lane[0].u_lane.u_coord.v_depth_s1,
      g_lane[0].u_lane.u_coord.u_depth_s1
    }),
    .valid_s3(addr_valid_s3),
    .fold_s3({
      g_lane[3].u_lane.u_coord.fold_s3,
      g_lane[2].u_lane.u_coord.fold_s3,
      g_lane[1].u_lane.u_coord.fold_s3,
      g_lane[0].u_lane.u_coord.fold_s3
    }),
    .recip_s3({
      g_lane[3].u_lane.u_coord.u_probe_fold.recip_s3,
      g_lane[2].u_lane.u_coord.u_probe_fold.recip_s3,
      g_lane[1].u_lane.u_coord.u_probe_fold.recip_s3,
      g_lane[0].u_lane.u_coord.u_probe_fold.recip_s3
    }),
    .u_low_s4({
      g_lane[3].u_lane.u_coord.x0_s4,
      g_lane[2].u_lane.u_coord.x0_s4,
      g_lane[1].u_lane.u_coord.x0_s4,
      g_lane[0].u_lane.u_coord.x0_s4
    }),
    .u_high_s4({
      g_lane[3].u_lane.u_coord.x1_s4,
      g_lane[2].u_lane.u_coord.x1_s4,
      g_lane[1].u_lane.u_coord.x1_s4,
      g_lane[0].u_lane.u_coord.x1_s4
    }),
    .u_size_s4({
      g_lane[3].u_lane.u_coord.u_size_s4,
      g_lane[2].u_lane.u_coord.u_size_s4,
      g_lane[1].u_lane.u_coord.u_size_s4,
      g_lane[0].u_lane.u_coord.u_size_s4
    }),
    .v_low_s4({
      g_lane[3].u_lane.u_coord.y0_s4,
      g_lane[2].u_lane.u_coord.y0_s4,
      g_lane[1].u_lane.u_coord.y0_s4,
      g_lane[0].u_lane.u_coord.y0_s4
    }),
    .v_high_s4({
      g_lane[3].u_lane.u_coord.y1_s4,
      g_lane[2].u_lane.u_coord.y1_s4,
      g_lane[1].u_lane.u_coord.y1_s4,
      g_lane[0].u_lane.u_coord.y1_s4
    }),
    .v_size_s4({
      g_lane[3].u_lane.u_coord.v_size_s4,
      g_lane[2].u_lane.u_coord.v_size_s4,
      g_lane[1].u_lane.u_coord.v_size_s4,
      g_lane[0].u_lane.u_coord.v_size_s4
    }),
    .cube_s4(g_lane[0].u_lane.u_coord.cube_s4),
    .probe_face_s4({
      g_lane[3].u_lane.u_coord.probe_face_s4,
      g_lane[2].u_lane.u_coord.probe_face_s4,
      g_lane[1].u_lane.u_coord.probe_face_s4,
      g_lane[0].u_lane.u_coord.probe_face_s4
    }),
    .u_index_s4({
      g_lane[3].u_lane.u_coord.u_axis_u.index_s4[1],
      g_lane[3].u_lane.u_coord.u_axis_u.index_s4[0],
      g_lane[2].u_lane.u_coord.u_axis_u.index_s4[1],
      g_lane[2].u_lane.u_coord.u_axis_u.index_s4[0],
      g_lane[1].u_lane.u_coord.u_axis_u.index_s4[1],
      g_lane[1].u_lane.u_coord.u_axis_u.index_s4[0],
      g_lane[0].u_lane.u_coord.u_axis_u.index_s4[1],
      g_lane[0].u_lane.u_coord.u_axis_u.index_s4[0]
    }),
    .v_index_s4({
      g_lane[3].u_lane.u_coord.u_axis_v.index_s4[1],
      g_lane[3].u_lane.u_coord.u_axis_v.index_s4[0],
      g_lane[2].u_lane.u_coord.u_axis_v.index_s4[1],
      g_lane[2].u_lane.u_coord.u_axis_v.index_s4[0],
      g_lane[1].u_lane.u_coord.u_axis_v.index_s4[1],
      g_lane[1].u_lane.u_coord.u_axis_v.index_s4[0],
      g_lane[0].u_lane.u_coord.u_axis_v.index_s4[1],
      g_lane[0].u_lane.u_coord.u_axis_v.index_s4[0]
    }),
    .valid_s4(addr_valid_s4),
    .texel_x_s4({
      g_lane[3].u_lane.x_s4, g_lane[2].u_lane.x_s4, g_lane[1].u_lane.x_s4, g_lane[0].u_lane.x_s4
    }),
    .texel_y_s4({
      g_lane[3].u_lane.y_s4, g_lane[2].u_lane.y_s4, g_lane[1].u_lane.y_s4, g_lane[0].u_lane.y_s4
    }),
    .texel_face_s4({
      g_lane[3].u_lane.face_s4,
      g_lane[2].u_lane.face_s4,
      g_lane[1].u_lane.face_s4,
      g_lane[0].u_lane.face_s4
    })
);
