// Estimate output register
module tce_finterp_output
  import tce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CTX-1:0] ctx_flush,

    input  logic      advance,
    input  logic      in_valid,
    input  chan_est_t in_est,
    input  logic      in_sat,
    output logic      held,

    output logic      out_valid,
    input  logic      out_ready,
    output chan_est_t out_est,
    output logic      sat_event
);

  chan_est_t out_q;
  logic      out_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= 1'b0;
      out_sat_q <= 1'b0;
    end else if (advance) begin
      held      <= in_valid && !ctx_flush[in_est.ctx];
      out_sat_q <= in_valid && in_sat;
    end else if (held && ctx_flush[out_q.ctx]) begin
      held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_q <= in_est;
    end
  end

  // A transfer of a context is withheld in its flush cycle
  assign out_valid = held && !ctx_flush[out_q.ctx];
  assign out_est   = out_q;

  // Count the saturation once, when the output leaves
  assign sat_event = out_valid && out_ready && out_sat_q;

`ifndef SYNTHESIS
  out_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> (out_valid && $stable(
      out_est
  )) || ctx_flush[out_est.ctx]);
`endif

endmodule
