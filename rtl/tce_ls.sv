// Least-squares pilot estimation
module tce_ls
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    // Streams are sized for the fixed limits, so no build field is needed
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0]                ctx_cfg,
    input logic     [NUM_CTX-1:0]                ctx_flush,
    // Aborted users stay in the estimation wherever their pilots are on chip
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [NUM_CTX-1:0][MAX_USERS-1:0] user_abort,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       meas_valid,
    input  meas_beat_t meas_beat,
    output logic       meas_est_valid,
    output meas_est_t  meas_est,

    input logic       sym_event_valid,
    input sym_event_t sym_event,

    input  logic        pilot_rsp_valid,
    output logic        pilot_rsp_ready,
    input  dma_rd_rsp_t pilot_rsp,
    output logic        pilot_done_valid,
    output pilot_done_t pilot_done,

    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output ring_rd_req_t                rd_req,
    input  logic                        rd_rsp_valid,
    output logic                        rd_rsp_ready,
    input  ring_rd_rsp_t                rd_rsp,
    output logic         [MAX_RING-1:0] rslot_release,

    output logic      ls_est_valid,
    input  logic      ls_est_ready,
    output ls_est_t   ls_est,
    output logic      stats_re_valid,
    input  logic      stats_re_ready,
    output stats_re_t stats_re,

    output logic                     abort_valid,
    output abort_req_t               abort_req,
    output logic                     rec_valid,
    input  logic                     rec_ready,
    output rec_event_t               rec_event,
    output logic                     sat_event,
    output logic       [NUM_CTX-1:0] busy
);

  logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] seq_ready;
  logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part;
  logic     [NUM_CTX-1:0]                                    store_busy;
  logic     [NUM_CTX-1:0]                                    meas_busy;
  logic     [NUM_CTX-1:0]                                    est_busy;
  logic                                                      meas_sat;
  logic                                                      est_sat;

  logic                                                      meas_rd_valid;
  ctx_t                                                      meas_rd_ctx;
  pidx_t                                                     meas_rd_pidx;
  word_t                                                     meas_rd_word;
  cplx16_t                                                   meas_rd_data;
  logic                                                      est_rd_valid;
  ctx_t                                                      est_rd_ctx;
  pidx_t                                                     est_rd_pidx;
  word_t                                                     est_rd_word;
  cplx16_t                                                   est_rd_data;

  // User geometry
  ctx_geo_t [NUM_CTX-1:0]                                    geo;
  sc_t      [NUM_CTX-1:0]                                    last_sc;
  logic     [NUM_CTX-1:0]                                    any_user;

  tce_ls_users u_users (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx_cfg (ctx_cfg),
      .geo     (geo),
      .last_sc (last_sc),
      .any_user(any_user)
  );

  // Pilot store
  tce_ls_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_cfg         (ctx_cfg),
      .pilot_rsp_valid (pilot_rsp_valid),
      .pilot_rsp_ready (pilot_rsp_ready),
      .pilot_rsp       (pilot_rsp),
      .pilot_done_valid(pilot_done_valid),
      .pilot_done      (pilot_done),
      .seq_ready       (seq_ready),
      .busy            (store_busy),
      .meas_rd_valid   (meas_rd_valid),
      .meas_rd_ctx     (meas_rd_ctx),
      .meas_rd_pidx    (meas_rd_pidx),
      .meas_rd_word    (meas_rd_word),
      .meas_rd_data    (meas_rd_data),
      .est_rd_valid    (est_rd_valid),
      .est_rd_ctx      (est_rd_ctx),
      .est_rd_pidx     (est_rd_pidx),
      .est_rd_word     (est_rd_word),
      .est_rd_data     (est_rd_data)
  );

  // Measurement pass
  tce_ls_meas u_meas (
      .clk           (clk),
      .rst_n         (rst_n),
      .geo           (geo),
      .ctx_flush     (ctx_flush),
      .seq_ready     (seq_ready),
      .meas_valid    (meas_valid),
      .meas_beat     (meas_beat),
      .meas_est_valid(meas_est_valid),
      .meas_est      (meas_est),
      .rd_valid      (meas_rd_valid),
      .rd_ctx        (meas_rd_ctx),
      .rd_pidx       (meas_rd_pidx),
      .rd_word       (meas_rd_word),
      .rd_data       (meas_rd_data),
      .take_part     (take_part),
      .sat_event     (meas_sat),
      .busy          (meas_busy)
  );

  // Estimation pass
  tce_ls_est u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .geo            (geo),
      .last_sc        (last_sc),
      .any_user       (any_user),
      .ctx_flush      (ctx_flush),
      .take_part      (take_part),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req         (rd_req),
      .rd_rsp_valid   (rd_rsp_valid),
      .rd_rsp_ready   (rd_rsp_ready),
      .rd_rsp         (rd_rsp),
      .rslot_release  (rslot_release),
      .pilot_rd_valid (est_rd_valid),
      .pilot_rd_ctx   (est_rd_ctx),
      .pilot_rd_pidx  (est_rd_pidx),
      .pilot_rd_word  (est_rd_word),
      .pilot_rd_data  (est_rd_data),
      .ls_est_valid   (ls_est_valid),
      .ls_est_ready   (ls_est_ready),
      .ls_est         (ls_est),
      .stats_re_valid (stats_re_valid),
      .stats_re_ready (stats_re_ready),
      .stats_re       (stats_re),
      .abort_valid    (abort_valid),
      .abort_req      (abort_req),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec_event      (rec_event),
      .sat_event      (est_sat),
      .busy           (est_busy)
  );

  assign sat_event = meas_sat || est_sat;
  assign busy = store_busy | meas_busy | est_busy;

endmodule
