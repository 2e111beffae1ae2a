// Reset synchronizer
module tce_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

`ifndef SYNTHESIS
  // Check invariants
  // Start one edge into reset, because flops that power up with rst_n already
  // low see no falling edge before the first clock
  held_in_reset_a :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !rst_sync_n);

  release_delay_a :
  assert property (@(posedge clk) !rst_sync_n ##1 rst_sync_n |-> $past(rst_n, 2) && $past(rst_n));
`endif

endmodule
