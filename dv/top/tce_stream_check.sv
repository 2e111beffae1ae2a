// Stream hold check
module tce_stream_check
  import tce_pkg::*;
#(
    parameter string       NAME   = "stream",
    parameter int unsigned WIDTH  = 1,
    parameter bit          TAGGED = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               valid,
    input logic               ready,
    input logic [  WIDTH-1:0] payload,
    input ctx_t               ctx,
    input logic [NUM_CTX-1:0] ctx_flush,
    input logic               withdraw
);

  ctx_t               ctx_q;
  logic [NUM_CTX-1:0] flush_q;
  logic               withdraw_q;
  logic               released;

  // Keep the stall cycle's context and flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q      <= '0;
      flush_q    <= '0;
      withdraw_q <= 1'b0;
    end else begin
      ctx_q      <= ctx;
      flush_q    <= ctx_flush;
      withdraw_q <= withdraw;
    end
  end

  // A tagged transfer may go when its context is flushed in the stall cycle
  // or the next one, and any transfer may go while withdraw is high
  assign released = withdraw_q || withdraw || (TAGGED && (flush_q[ctx_q] || ctx_flush[ctx_q]));

  hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> released || (valid && $stable(
      payload
  )))
  else $error("%s: valid or payload changed while stalled", NAME);

endmodule
