module cpt_filt_lzc (
    value,
    zeros,
    empty
);

  parameter COUNT_W = 6;

  localparam WIDTH = 1 << COUNT_W;

  input [WIDTH-1:0] value;
  output [COUNT_W-1:0] zeros;
  output empty;

  genvar level;
  genvar group;

  // pairs of groups merge level by level, each keeping a valid bit and the zero
  // count above its leading one
  generate
    for (level = 1; level <= COUNT_W; level = level + 1) begin : g_level
      localparam GROUPS = WIDTH >> level;

      wire [GROUPS-1:0] valid;
      wire [GROUPS*level-1:0] count;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        if (level == 1) begin : g_pair
          assign valid[group] = value[2*group+1] | value[2*group];
          assign count[group] = ~value[2*group+1];
        end else begin : g_merge
          wire high_valid = g_level[level-1].valid[2*group+1];
          wire [level-2:0] high_count = g_level[level-1].count[(2*group+1)*(level-1)+:level-1];
          wire [level-2:0] low_count = g_level[level-1].count[(2*group)*(level-1)+:level-1];

          assign valid[group] = high_valid | g_level[level-1].valid[2*group];
          assign count[group*level+:level] = high_valid ? {1'b0, high_count} : {1'b1, low_count};
        end
      end
    end
  endgenerate

  assign zeros = g_level[COUNT_W].count;
  assign empty = ~g_level[COUNT_W].valid[0];

endmodule
