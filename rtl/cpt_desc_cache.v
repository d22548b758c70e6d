module cpt_desc_cache (
    clk,
    rst_n,
    // look-ahead
    a_index,
    b_load,
    b_commit,
    b_hit,
    b_can,
    b_entry,
    b_slot,
    inv,
    // head
    h_issue,
    h_hit,
    h_entry,
    h_slot,
    h_ready,
    desc,
    read_err,
    // descriptor reads
    rd_valid,
    rd_slot,
    rd_index,
    rd_take,
    beat_valid,
    beat_slot,
    beat_data,
    beat_last,
    beat_err,
    err_read
);

  `include "cpt_defs.vh"

  parameter DESC_W = 512;
  parameter BEATS = 2;
  parameter INDEX_W = CPT_TEXIDX_W;
  parameter ENTRIES = CPT_DESC_ENTRIES;
  parameter ENTRY_W = CPT_DESC_ENTRY_W;
  parameter SLOTS = CPT_DESC_SLOTS;
  parameter SLOT_W = CPT_DESC_SLOT_W;
  parameter BEAT_W = CPT_AXI_DATA_W;

  localparam ROWS = ENTRIES + SLOTS;
  localparam ROW_W = $clog2(ROWS);
  localparam COUNT_W = SLOT_W + 1;

  input clk;
  input rst_n;
  // look-ahead
  input [INDEX_W-1:0] a_index;
  input b_load;
  input b_commit;
  output b_hit;
  output b_can;
  output [ENTRY_W-1:0] b_entry;
  output [SLOT_W-1:0] b_slot;
  input inv;
  // head
  input h_issue;
  input h_hit;
  input [ENTRY_W-1:0] h_entry;
  input [SLOT_W-1:0] h_slot;
  output h_ready;
  output [DESC_W-1:0] desc;
  output read_err;
  // descriptor reads
  output rd_valid;
  output [SLOT_W-1:0] rd_slot;
  output [INDEX_W-1:0] rd_index;
  input rd_take;
  input beat_valid;
  input [SLOT_W-1:0] beat_slot;
  input [BEAT_W-1:0] beat_data;
  input beat_last;
  input beat_err;
  output err_read;

  // look-ahead tags
  reg [ENTRIES-1:0] la_valid_q;
  reg [ENTRIES-1:0] used_q;
  reg [INDEX_W-1:0] la_tag_q[0:ENTRIES-1];

  // stage b
  reg [ENTRIES-1:0] b_match_q;
  reg [INDEX_W-1:0] b_index_q;

  // read slots
  reg [SLOTS-1:0] slot_busy_q;
  reg [SLOTS-1:0] slot_done_q;
  reg [SLOTS-1:0] slot_bad_q;
  reg [SLOTS-1:0] slot_owns_q;
  reg [ENTRY_W-1:0] slot_entry_q[0:SLOTS-1];
  reg [INDEX_W-1:0] slot_index_q[0:SLOTS-1];
  reg [ROW_W-1:0] slot_row_q[0:SLOTS-1];

  // head side of the entries
  reg [ROW_W-1:0] entry_row_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_ok_q;

  // stage a compare
  localparam [ENTRIES-1:0] ENTRY_ONE = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  localparam [SLOTS-1:0] SLOT_ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};

  reg [ENTRIES-1:0] a_match;
  integer m;
  always @(*) begin
    for (m = 0; m < ENTRIES; m = m + 1) begin
      a_match[m] = la_valid_q[m] && (la_tag_q[m] == a_index);
    end
  end

  // victim, a free entry first, else one not used since the last sweep
  wire any_free = ~&la_valid_q;
  wire [ENTRIES-1:0] victim_pool = any_free ? ~la_valid_q : ~used_q;
  reg [ENTRIES-1:0] victim;
  reg [ENTRY_W-1:0] victim_num;
  integer v;
  always @(*) begin
    victim_num = {ENTRY_W{1'b0}};
    for (v = 0; v < ENTRIES; v = v + 1) begin
      victim[v] = victim_pool[v] && ((victim_pool & ((ENTRY_ONE << v) - ENTRY_ONE)) == {ENTRIES{1'b0}});
      if (victim[v]) begin
        victim_num = victim_num | v[ENTRY_W-1:0];
      end
    end
  end

  // free slot, lowest first
  wire [SLOTS-1:0] slot_free = ~slot_busy_q;
  reg [SLOTS-1:0] slot_pick;
  reg [SLOT_W-1:0] slot_num;
  integer p;
  always @(*) begin
    slot_num = {SLOT_W{1'b0}};
    for (p = 0; p < SLOTS; p = p + 1) begin
      slot_pick[p] = slot_free[p] && ((slot_free & ((SLOT_ONE << p) - SLOT_ONE)) == {SLOTS{1'b0}});
      if (slot_pick[p]) begin
        slot_num = slot_num | p[SLOT_W-1:0];
      end
    end
  end

  // hit entry of stage b
  reg [ENTRY_W-1:0] match_num;
  integer h;
  always @(*) begin
    match_num = {ENTRY_W{1'b0}};
    for (h = 0; h < ENTRIES; h = h + 1) begin
      if (b_match_q[h]) begin
        match_num = match_num | h[ENTRY_W-1:0];
      end
    end
  end

  assign b_hit   = |b_match_q;
  assign b_can   = b_hit || (|slot_free);
  assign b_entry = b_hit ? match_num : victim_num;
  assign b_slot  = slot_num;

  wire alloc = b_commit && !b_hit;
  wire [ENTRIES-1:0] alloc_mask = victim & {ENTRIES{alloc}};
  wire [ENTRIES-1:0] touched = b_hit ? b_match_q : victim;
  wire [ENTRIES-1:0] used_or = used_q | touched;

  // read completion and the look-ahead clear of a failed read
  wire beat_fail = beat_err || slot_bad_q[beat_slot];
  wire read_done = beat_valid && beat_last;
  wire read_fail = read_done && beat_fail;
  wire [ENTRY_W-1:0] fail_entry = slot_entry_q[beat_slot];
  wire fail_clear = read_fail && slot_owns_q[beat_slot];
  wire [ENTRIES-1:0] clear_mask = (ENTRY_ONE << fail_entry) & {ENTRIES{fail_clear}};
  wire [ENTRIES-1:0] clear_kept = clear_mask & ~alloc_mask;

  // a quad entering stage b was compared before this cycle's update
  wire same_index = (a_index == b_index_q);
  wire [ENTRIES-1:0] a_match_fixed = (a_match & ~clear_kept & ~alloc_mask) |
      (alloc_mask & {ENTRIES{same_index}});

  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_valid_q <= {ENTRIES{1'b0}};
      used_q <= {ENTRIES{1'b0}};
      b_match_q <= {ENTRIES{1'b0}};
      b_index_q <= {INDEX_W{1'b0}};
      for (t = 0; t < ENTRIES; t = t + 1) begin
        la_tag_q[t] <= {INDEX_W{1'b0}};
      end
    end else begin
      if (inv) begin
        la_valid_q <= {ENTRIES{1'b0}};
        used_q <= {ENTRIES{1'b0}};
      end else begin
        la_valid_q <= (la_valid_q & ~clear_kept) | alloc_mask;
        if (b_commit) begin
          used_q <= (&used_or ? touched : used_or) & ~clear_kept;
        end else begin
          used_q <= used_q & ~clear_kept;
        end
      end
      for (t = 0; t < ENTRIES; t = t + 1) begin
        if (alloc_mask[t]) begin
          la_tag_q[t] <= b_index_q;
        end
      end

      if (inv) begin
        b_match_q <= {ENTRIES{1'b0}};
      end else if (b_load) begin
        b_match_q <= a_match_fixed;
      end else begin
        b_match_q <= b_match_q & ~clear_kept;
      end
      if (b_load) begin
        b_index_q <= a_index;
      end
    end
  end

  // head
  wire h_bad = h_hit ? !entry_ok_q[h_entry] : slot_bad_q[h_slot];
  wire h_install = h_issue && !h_hit;
  wire h_read = h_issue && !h_bad;
  wire [ROW_W-1:0] h_row = h_hit ? entry_row_q[h_entry] : slot_row_q[h_slot];
  assign h_ready = h_hit || slot_done_q[h_slot];

  // slots and entries
  reg [SLOT_W-1:0] queue_q[0:SLOTS-1];
  reg [SLOT_W-1:0] queue_head_q;
  reg [SLOT_W-1:0] queue_tail_q;
  reg [COUNT_W-1:0] queue_count_q;

  integer s;
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= {SLOTS{1'b0}};
      slot_done_q <= {SLOTS{1'b0}};
      slot_bad_q  <= {SLOTS{1'b0}};
      slot_owns_q <= {SLOTS{1'b0}};
      entry_ok_q  <= {ENTRIES{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_entry_q[s] <= {ENTRY_W{1'b0}};
        slot_index_q[s] <= {INDEX_W{1'b0}};
        slot_row_q[s] <= ENTRIES[ROW_W-1:0] + s[ROW_W-1:0];
        queue_q[s] <= {SLOT_W{1'b0}};
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_row_q[e] <= e[ROW_W-1:0];
      end
      queue_head_q  <= {SLOT_W{1'b0}};
      queue_tail_q  <= {SLOT_W{1'b0}};
      queue_count_q <= {COUNT_W{1'b0}};
    end else begin
      // a later miss on the same entry takes the look-ahead tag from the slot
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (inv || (alloc && (slot_entry_q[s] == victim_num))) begin
          slot_owns_q[s] <= 1'b0;
        end
      end

      if (beat_valid) begin
        slot_bad_q[beat_slot] <= beat_fail;
        if (beat_last) begin
          slot_done_q[beat_slot] <= 1'b1;
        end
      end

      if (alloc) begin
        slot_busy_q[slot_num] <= 1'b1;
        slot_done_q[slot_num] <= 1'b0;
        slot_bad_q[slot_num] <= 1'b0;
        slot_owns_q[slot_num] <= !inv;
        slot_entry_q[slot_num] <= victim_num;
        slot_index_q[slot_num] <= b_index_q;
        queue_q[queue_tail_q] <= slot_num;
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (rd_take) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{(COUNT_W - 1) {1'b0}}, alloc} -
          {{(COUNT_W - 1) {1'b0}}, rd_take};

      // installs happen here, in queue order, by swapping rows
      if (h_install) begin
        slot_busy_q[h_slot] <= 1'b0;
        entry_ok_q[h_entry] <= !slot_bad_q[h_slot];
        if (!slot_bad_q[h_slot]) begin
          entry_row_q[h_entry] <= slot_row_q[h_slot];
          slot_row_q[h_slot]   <= entry_row_q[h_entry];
        end
      end
    end
  end

  assign rd_valid = (queue_count_q != {COUNT_W{1'b0}});
  assign rd_slot  = queue_q[queue_head_q];
  assign rd_index = slot_index_q[rd_slot];

  // descriptor rows, written a beat at a time
  wire [BEATS-1:0] beat_column;
  generate
    if (BEATS == 2) begin : g_two_beats
      assign beat_column = {beat_valid && beat_last, beat_valid && !beat_last};
    end else begin : g_one_beat
      assign beat_column = beat_valid;
    end
  endgenerate

  // one array per beat, so a beat's write enable drives only its own macros and no mask pins
  genvar b;
  generate
    for (b = 0; b < BEATS; b = b + 1) begin : g_beat
      cpt_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(BEAT_W)
      ) u_ram (
          .clk(clk),
          .rd_en(h_read),
          .rd_addr(h_row),
          .rd_data(desc[b*BEAT_W+:BEAT_W]),
          .wr_en(beat_column[b]),
          .wr_addr(slot_row_q[beat_slot]),
          .wr_data(beat_data)
      );
    end
  endgenerate

  reg read_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_err_q <= 1'b0;
    end else begin
      read_err_q <= h_issue && h_bad;
    end
  end

  assign read_err = read_err_q;
  assign err_read = read_fail;

endmodule
