// Frequency interpolation and estimator choice
module tce_finterp
  import tce_pkg::*;
#(
    // Streams are sized for the fixed limits, so no build field is needed
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input  logic    ls_est_valid,
    output logic    ls_est_ready,
    input  ls_est_t ls_est,

    output logic      chan_est_valid,
    input  logic      chan_est_ready,
    output chan_est_t chan_est,

    output logic               sat_event,
    output logic [NUM_CTX-1:0] busy
);

  logic                  average;
  logic                  point_valid;
  logic                  point_ready;
  ls_est_t               point;
  logic    [NUM_CTX-1:0] avg_busy;
  logic    [NUM_CTX-1:0] lin_busy;

  // Pick the estimator of the stream
  assign average = ctx_cfg[ls_est.ctx].users[ls_est.user].est_policy == EST_AVERAGING;

  tce_finterp_avg u_avg (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_flush (ctx_flush),
      .in_valid  (ls_est_valid),
      .in_ready  (ls_est_ready),
      .in_item   (ls_est),
      .in_average(average),
      .out_valid (point_valid),
      .out_ready (point_ready),
      .out_item  (point),
      .busy      (avg_busy)
  );

  tce_finterp_lin u_lin (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .ls_est_valid  (point_valid),
      .ls_est_ready  (point_ready),
      .ls_est        (point),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .sat_event     (sat_event),
      .busy          (lin_busy)
  );

  assign busy = avg_busy | lin_busy;

endmodule
