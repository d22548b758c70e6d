module cpt_addr_formal (
    clk,
    rst_n,
    pc_valid,
    pc_data,
    ps_ready,
    pick
);

  `include "cpt_defs.vh"
  `include "cpt_rec.vh"

  localparam CREDITS = CPT_PQ_DEPTH;
  localparam LATENCY = 5;
  localparam HELD_W = 5;
  localparam AGE_W = 3;
  localparam ENTRY_W = CPT_SLOT_W + 3;

  input clk;
  input rst_n;
  input pc_valid;
  input [PC_W-1:0] pc_data;
  input ps_ready;
  input pick;

  wire pq_credit;
  wire ps_valid;
  wire [PS_W-1:0] ps_data;

  cpt_addr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pc_valid(pc_valid),
      .pc_data(pc_data),
      .pq_credit(pq_credit),
      .ps_valid(ps_valid),
      .ps_data(ps_data),
      .ps_ready(ps_ready)
  );

  // start in reset
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // cpt_probe sends a probe cycle only with a pass queue credit, taken a cycle earlier
  reg [HELD_W-1:0] credits_q;
  always @(*) begin
    if (rst_n && pc_valid) begin
      assume (credits_q != {HELD_W{1'b0}});
    end
  end

  // passes taken on pc and not yet taken on ps
  reg [HELD_W-1:0] held_q;
  wire pop = ps_valid && ps_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDITS;
      held_q <= {HELD_W{1'b0}};
    end else begin
      credits_q <= credits_q - pc_valid + pq_credit;
      held_q <= held_q + pc_valid - pop;
    end
  end

  // one tracked pass, picked at any probe cycle, with the passes ahead of it and its age
  reg track_in_q;
  reg track_done_q;
  reg [ENTRY_W-1:0] track_entry_q;
  reg [HELD_W-1:0] track_ahead_q;
  reg [AGE_W-1:0] track_age_q;

  wire track_take = pc_valid && pick && !track_in_q && !track_done_q;
  wire track_out = pop && track_in_q && (track_ahead_q == {HELD_W{1'b0}});
  wire track_head = ps_valid && track_in_q && (track_ahead_q == {HELD_W{1'b0}});
  wire [ENTRY_W-1:0] pc_entry = {
    pc_data[PC_LAST_BIT], pc_data[PC_FIRST_BIT], pc_data[PC_ERR_BIT], pc_data[PC_SLOT_LSB+:CPT_SLOT_W]
  };
  wire [ENTRY_W-1:0] ps_entry = {
    ps_data[PS_QLAST_BIT], ps_data[PS_QFIRST_BIT], ps_data[PS_ERR_BIT], ps_data[PS_SLOT_LSB+:CPT_SLOT_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_in_q <= 1'b0;
      track_done_q <= 1'b0;
      track_ahead_q <= {HELD_W{1'b0}};
      track_age_q <= {AGE_W{1'b0}};
    end else begin
      if (track_take) begin
        track_in_q <= 1'b1;
        track_ahead_q <= held_q - pop;
        track_age_q <= 3'd1;
      end else if (track_out) begin
        track_in_q <= 1'b0;
        track_done_q <= 1'b1;
      end else if (track_in_q) begin
        if (pop) begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
        if (track_age_q != LATENCY) begin
          track_age_q <= track_age_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (track_take) begin
      track_entry_q <= pc_entry;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // passes leave in probe cycle order, each once, with their slot and flags
      assert (!ps_valid || (held_q != {HELD_W{1'b0}}));
      if (track_head) begin
        assert (ps_entry == track_entry_q);
      end

      // progress: a pass is offered five cycles after its probe cycle, or as soon as the
      // passes ahead of it have been taken, and held until it is taken
      if (track_in_q && (track_ahead_q == {HELD_W{1'b0}}) && (track_age_q == LATENCY)) begin
        assert (ps_valid);
      end
      if (track_head) begin
        assert (track_age_q == LATENCY);
      end

      // one pass queue credit per pass taken
      assert (pq_credit == pop);

      cover (track_out && (held_q >= 5'd4));
    end
  end

endmodule
