module cpt_rst_sync (
    input  clk,
    input  rst_n,
    output rst_sync_n
);

  localparam STAGES = 2;

  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
