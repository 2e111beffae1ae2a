// Tornio-CE top level
module tce_top
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG        = TCE_CFG,
    parameter type      axi_req_t  = tce_pkg::axi_req_t,
    parameter type      axi_rsp_t  = tce_pkg::axi_rsp_t,
    parameter type      axil_req_t = tce_pkg::axil_req_t,
    parameter type      axil_rsp_t = tce_pkg::axil_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic slot_tick,

    input  logic         s_axis_iq_tvalid,
    output logic         s_axis_iq_tready,
    input  logic [127:0] s_axis_iq_tdata,
    input  logic [ 15:0] s_axis_iq_tuser,
    input  logic         s_axis_iq_tlast,

    output logic         m_axis_eq_tvalid,
    input  logic         m_axis_eq_tready,
    output logic [127:0] m_axis_eq_tdata,
    output logic [ 15:0] m_axis_eq_tkeep,
    output logic [  3:0] m_axis_eq_tid,
    output logic [ 63:0] m_axis_eq_tuser,
    output logic         m_axis_eq_tlast,

    output axi_req_t m_axi_req,
    input  axi_rsp_t m_axi_rsp,

    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,

    output logic irq
);

  // Reset synchronizer
  logic rst_sync_n;

  tce_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Shared control
  // --------------------------------------------------------------------------
  ctx_cfg_t        [    NUM_CTX-1:0]                                    ctx_cfg;
  logic            [    NUM_CTX-1:0]                                    ctx_flush;
  logic            [    NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort;
  logic            [    NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready;
  logic            [   NUM_BUSY-1:0][       NUM_CTX-1:0]                unit_busy;
  tce_ctrl_t                                                            ctrl;
  tce_stat_t                                                            stat;
  tce_stat_t                                                            ras_stat;
  logic            [           31:0]                                    cnt_reports;
  logic            [           31:0]                                    cnt_report_drop;

  // Symbol events from ingress
  logic                                                                 sym_event_valid;
  sym_event_t                                                           sym_event;

  // Ring slot release
  logic            [   MAX_RING-1:0]                                    rslot_release_ls;
  logic            [   MAX_RING-1:0]                                    rslot_release_eq;

  // Abort requests
  logic                                                                 abort_ingress_valid;
  abort_req_t                                                           abort_ingress;
  logic                                                                 abort_ls_valid;
  abort_req_t                                                           abort_ls;

  // Flush requests from the watchdog
  logic                                                                 flush_req_valid;
  ctx_t                                                                 flush_req_ctx;
  logic                                                                 flush_oldest;

  // Ring full indication
  logic                                                                 ring_full;

  // Segment table read ports
  logic                                                                 seg_rd_stats_valid;
  seg_rd_req_t                                                          seg_rd_stats_req;
  seg_entry_t                                                           seg_rd_stats_entry;
  logic                                                                 seg_rd_eq_valid;
  seg_rd_req_t                                                          seg_rd_eq_req;
  seg_entry_t                                                           seg_rd_eq_entry;

  // Record events
  logic            [NUM_REC_SRC-1:0]                                    rec_valid;
  logic            [NUM_REC_SRC-1:0]                                    rec_ready;
  rec_event_t      [NUM_REC_SRC-1:0]                                    rec_event;

  // Counter events
  logic            [NUM_SAT_SRC-1:0]                                    sat_event;
  logic            [            3:0]                                    ecc_corr_inc;
  logic            [            3:0]                                    ecc_uncorr_inc;
  logic                                                                 mirror_miss_inc;
  logic            [            2:0]                                    idle_inc;
  logic            [            2:0]                                    drop_inc;
  logic                                                                 ingress_rec_lost;
  logic                                                                 dma_error_event;

  // DMA read clients
  logic            [ DMA_NUM_RD-1:0]                                    dma_rd_req_valid;
  logic            [ DMA_NUM_RD-1:0]                                    dma_rd_req_ready;
  dma_req_t        [ DMA_NUM_RD-1:0]                                    dma_rd_req;
  logic            [ DMA_NUM_RD-1:0]                                    dma_rd_rsp_valid;
  logic            [ DMA_NUM_RD-1:0]                                    dma_rd_rsp_ready;
  dma_rd_rsp_t     [ DMA_NUM_RD-1:0]                                    dma_rd_rsp;

  // DMA write clients
  logic            [ DMA_NUM_WR-1:0]                                    dma_wr_req_valid;
  logic            [ DMA_NUM_WR-1:0]                                    dma_wr_req_ready;
  dma_req_t        [ DMA_NUM_WR-1:0]                                    dma_wr_req;
  logic            [ DMA_NUM_WR-1:0]                                    dma_wr_data_valid;
  logic            [ DMA_NUM_WR-1:0]                                    dma_wr_data_ready;
  dma_wr_data_t    [ DMA_NUM_WR-1:0]                                    dma_wr_data;
  logic            [ DMA_NUM_WR-1:0]                                    dma_wr_rsp_valid;
  logic            [ DMA_NUM_WR-1:0]                                    dma_wr_rsp_ready;
  dma_wr_rsp_t     [ DMA_NUM_WR-1:0]                                    dma_wr_rsp;
  logic                                                                 dma_quiesce;
  logic                                                                 dma_idle;

  // Pilot fetch completion
  logic                                                                 pilot_done_valid;
  pilot_done_t                                                          pilot_done;

  // Sample path streams
  logic                                                                 ring_wr_valid;
  ring_wr_t                                                             ring_wr;
  logic                                                                 meas_valid;
  meas_beat_t                                                           meas_beat;
  logic                                                                 meas_est_valid;
  meas_est_t                                                            meas_est;

  logic                                                                 est_rd_req_valid;
  logic                                                                 est_rd_req_ready;
  ring_rd_req_t                                                         est_rd_req;
  logic                                                                 est_rd_req_silent;
  logic                                                                 est_rd_rsp_valid;
  logic                                                                 est_rd_rsp_ready;
  ring_rd_rsp_t                                                         est_rd_rsp;

  logic                                                                 eq_rd_req_valid;
  logic                                                                 eq_rd_req_ready;
  ring_rd_req_t                                                         eq_rd_req;
  logic                                                                 eq_rd_rsp_valid;
  logic                                                                 eq_rd_rsp_ready;
  ring_rd_rsp_t                                                         eq_rd_rsp;

  logic                                                                 ls_est_valid;
  logic                                                                 ls_est_ready;
  ls_est_t                                                              ls_est;
  logic                                                                 stats_re_valid;
  logic                                                                 stats_re_ready;
  stats_re_t                                                            stats_re;
  logic                                                                 chan_est_valid;
  logic                                                                 chan_est_ready;
  chan_pair_t                                                           chan_est;
  logic                                                                 interp_est_valid;
  logic                                                                 interp_est_ready;
  chan_est_t                                                            interp_est;
  logic                                                                 smooth_est_valid;
  logic                                                                 smooth_est_ready;
  chan_pair_t                                                           smooth_est;
  logic                                                                 comb_seq_valid;
  logic                                                                 comb_seq_ready;
  comb_seq_t                                                            comb_seq;
  logic                                                                 fs_pass_valid;
  logic                                                                 fs_pass_ready;
  fs_pass_t                                                             fs_pass;

  // Estimator selection
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the report writer, which a build without sounding reports leaves out
  est_choice_tab_t                                                      est_choice;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_status_t                                                         bank_status;

  logic                                                                 seg_rec_valid;
  logic                                                                 seg_rec_ready;
  seg_rec_t                                                             seg_rec;
  logic                                                                 wt_rec_valid;
  logic                                                                 wt_rec_ready;
  wt_rec_t                                                              wt_rec;
  logic                                                                 eq_wt_valid;
  logic                                                                 eq_wt_ready;
  logic                                                                 report_wt_ready;

  // --------------------------------------------------------------------------
  // Control units
  // --------------------------------------------------------------------------
  tce_job #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_job (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_req         (s_axil_req),
      .s_axil_rsp         (s_axil_rsp),
      .irq                (irq),
      .ctrl               (ctrl),
      .stat               (stat),
      .desc_req_valid     (dma_rd_req_valid[DMA_RD_DESC]),
      .desc_req_ready     (dma_rd_req_ready[DMA_RD_DESC]),
      .desc_req           (dma_rd_req[DMA_RD_DESC]),
      .desc_rsp_valid     (dma_rd_rsp_valid[DMA_RD_DESC]),
      .desc_rsp_ready     (dma_rd_rsp_ready[DMA_RD_DESC]),
      .desc_rsp           (dma_rd_rsp[DMA_RD_DESC]),
      .pilot_req_valid    (dma_rd_req_valid[DMA_RD_PILOT]),
      .pilot_req_ready    (dma_rd_req_ready[DMA_RD_PILOT]),
      .pilot_req          (dma_rd_req[DMA_RD_PILOT]),
      .pilot_done_valid   (pilot_done_valid),
      .pilot_done         (pilot_done),
      .ctx_cfg            (ctx_cfg),
      .ctx_flush          (ctx_flush),
      .user_abort         (user_abort),
      .pilot_ready        (pilot_ready),
      .unit_busy          (unit_busy),
      .slot_tick          (slot_tick),
      .sym_event_valid    (sym_event_valid),
      .sym_event          (sym_event),
      .abort_ingress_valid(abort_ingress_valid),
      .abort_ingress      (abort_ingress),
      .abort_ls_valid     (abort_ls_valid),
      .abort_ls           (abort_ls),
      .flush_req_valid    (flush_req_valid),
      .flush_req_ctx      (flush_req_ctx),
      .flush_oldest       (flush_oldest),
      .seg_rd_a_valid     (seg_rd_stats_valid),
      .seg_rd_a_req       (seg_rd_stats_req),
      .seg_rd_a_entry     (seg_rd_stats_entry),
      .seg_rd_b_valid     (seg_rd_eq_valid),
      .seg_rd_b_req       (seg_rd_eq_req),
      .seg_rd_b_entry     (seg_rd_eq_entry),
      .rec_valid          (rec_valid[REC_SRC_JOB]),
      .rec_ready          (rec_ready[REC_SRC_JOB]),
      .rec_event          (rec_event[REC_SRC_JOB]),
      .dma_quiesce        (dma_quiesce),
      .dma_idle           (dma_idle)
  );

  tce_dma #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .ctrl         (ctrl),
      .rd_req_valid (dma_rd_req_valid),
      .rd_req_ready (dma_rd_req_ready),
      .rd_req       (dma_rd_req),
      .rd_rsp_valid (dma_rd_rsp_valid),
      .rd_rsp_ready (dma_rd_rsp_ready),
      .rd_rsp       (dma_rd_rsp),
      .wr_req_valid (dma_wr_req_valid),
      .wr_req_ready (dma_wr_req_ready),
      .wr_req       (dma_wr_req),
      .wr_data_valid(dma_wr_data_valid),
      .wr_data_ready(dma_wr_data_ready),
      .wr_data      (dma_wr_data),
      .wr_rsp_valid (dma_wr_rsp_valid),
      .wr_rsp_ready (dma_wr_rsp_ready),
      .wr_rsp       (dma_wr_rsp),
      .quiesce      (dma_quiesce),
      .idle         (dma_idle),
      .busy         (unit_busy[BUSY_DMA]),
      .error_event  (dma_error_event)
  );

  tce_ras #(
      .CFG(CFG)
  ) u_ras (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ctrl            (ctrl),
      .stat            (ras_stat),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_event       (rec_event),
      .sat_event       (sat_event),
      .ecc_corr_inc    (ecc_corr_inc),
      .ecc_uncorr_inc  (ecc_uncorr_inc),
      .mirror_miss_inc (mirror_miss_inc),
      .idle_inc        (idle_inc),
      .drop_inc        (drop_inc),
      .ingress_rec_lost(ingress_rec_lost),
      .dma_error_event (dma_error_event),
      .ring_full       (ring_full),
      .flush_req_valid (flush_req_valid),
      .flush_req_ctx   (flush_req_ctx),
      .flush_oldest    (flush_oldest),
      .wr_req_valid    (dma_wr_req_valid[DMA_WR_RECORD]),
      .wr_req_ready    (dma_wr_req_ready[DMA_WR_RECORD]),
      .wr_req          (dma_wr_req[DMA_WR_RECORD]),
      .wr_data_valid   (dma_wr_data_valid[DMA_WR_RECORD]),
      .wr_data_ready   (dma_wr_data_ready[DMA_WR_RECORD]),
      .wr_data         (dma_wr_data[DMA_WR_RECORD]),
      .wr_rsp_valid    (dma_wr_rsp_valid[DMA_WR_RECORD]),
      .wr_rsp_ready    (dma_wr_rsp_ready[DMA_WR_RECORD]),
      .wr_rsp          (dma_wr_rsp[DMA_WR_RECORD])
  );

  // --------------------------------------------------------------------------
  // Sample path
  // --------------------------------------------------------------------------
  tce_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .slot_tick       (slot_tick),
      .s_axis_iq_tvalid(s_axis_iq_tvalid),
      .s_axis_iq_tready(s_axis_iq_tready),
      .s_axis_iq_tdata (s_axis_iq_tdata),
      .s_axis_iq_tuser (s_axis_iq_tuser),
      .s_axis_iq_tlast (s_axis_iq_tlast),
      .ctrl            (ctrl),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      (user_abort),
      .pilot_ready     (pilot_ready),
      .ring_wr_valid   (ring_wr_valid),
      .ring_wr         (ring_wr),
      .rslot_release_ls(rslot_release_ls),
      .rslot_release_eq(rslot_release_eq),
      .meas_valid      (meas_valid),
      .meas_beat       (meas_beat),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .abort_valid     (abort_ingress_valid),
      .abort_req       (abort_ingress),
      .rec_valid       (rec_valid[REC_SRC_INGRESS]),
      .rec_ready       (rec_ready[REC_SRC_INGRESS]),
      .rec_event       (rec_event[REC_SRC_INGRESS]),
      .idle_inc        (idle_inc),
      .drop_inc        (drop_inc),
      .rec_lost        (ingress_rec_lost),
      .ring_full       (ring_full),
      .busy            (unit_busy[BUSY_INGRESS])
  );

  tce_ring #(
      .CFG(CFG)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctrl           (ctrl),
      .wr_valid       (ring_wr_valid),
      .wr             (ring_wr),
      .meas_valid     (meas_valid),
      .meas_beat      (meas_beat),
      .rslot_release  (rslot_release_ls),
      .ctx_flush      (ctx_flush),
      .est_req_valid  (est_rd_req_valid),
      .est_req_ready  (est_rd_req_ready),
      .est_req        (est_rd_req),
      .est_req_silent (est_rd_req_silent),
      .est_rsp_valid  (est_rd_rsp_valid),
      .est_rsp_ready  (est_rd_rsp_ready),
      .est_rsp        (est_rd_rsp),
      .eq_req_valid   (eq_rd_req_valid),
      .eq_req_ready   (eq_rd_req_ready),
      .eq_req         (eq_rd_req),
      .eq_rsp_valid   (eq_rd_rsp_valid),
      .eq_rsp_ready   (eq_rd_rsp_ready),
      .eq_rsp         (eq_rd_rsp),
      .ecc_corr_inc   (ecc_corr_inc),
      .ecc_uncorr_inc (ecc_uncorr_inc),
      .mirror_miss_inc(mirror_miss_inc)
  );

  // Per-port timing ramps and per-user measurements from the statistics
  port_timing_tab_t             port_timing;

  // Estimator selection in tce_finterp reads est_meas, and the sounding report the others
  /* verilator lint_off UNUSEDSIGNAL */
  est_meas_tab_t                est_meas;
  logic                         port_quality_valid;
  tce_stats_pkg::port_quality_t port_quality;
  logic                         doppler_valid;
  tce_stats_pkg::doppler_t      doppler;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_ls #(
      .CFG(CFG)
  ) u_ls (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      (user_abort),
      .port_timing     (port_timing),
      .est_choice      (est_choice),
      .meas_valid      (meas_valid),
      .meas_beat       (meas_beat),
      .meas_est_valid  (meas_est_valid),
      .meas_est        (meas_est),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .pilot_rsp_valid (dma_rd_rsp_valid[DMA_RD_PILOT]),
      .pilot_rsp_ready (dma_rd_rsp_ready[DMA_RD_PILOT]),
      .pilot_rsp       (dma_rd_rsp[DMA_RD_PILOT]),
      .pilot_done_valid(pilot_done_valid),
      .pilot_done      (pilot_done),
      .rd_req_valid    (est_rd_req_valid),
      .rd_req_ready    (est_rd_req_ready),
      .rd_req          (est_rd_req),
      .rd_req_silent   (est_rd_req_silent),
      .rd_rsp_valid    (est_rd_rsp_valid),
      .rd_rsp_ready    (est_rd_rsp_ready),
      .rd_rsp          (est_rd_rsp),
      .rslot_release   (rslot_release_ls),
      .ls_est_valid    (ls_est_valid),
      .ls_est_ready    (ls_est_ready),
      .ls_est          (ls_est),
      .stats_re_valid  (stats_re_valid),
      .stats_re_ready  (stats_re_ready),
      .stats_re        (stats_re),
      .comb_seq_valid  (comb_seq_valid),
      .comb_seq_ready  (comb_seq_ready),
      .comb_seq        (comb_seq),
      .fs_pass_valid   (fs_pass_valid),
      .fs_pass_ready   (fs_pass_ready),
      .fs_pass         (fs_pass),
      .abort_valid     (abort_ls_valid),
      .abort_req       (abort_ls),
      .rec_valid       (rec_valid[REC_SRC_LS]),
      .rec_ready       (rec_ready[REC_SRC_LS]),
      .rec_event       (rec_event[REC_SRC_LS]),
      .sat_event       (sat_event[SAT_SRC_LS]),
      .busy            (unit_busy[BUSY_LS])
  );

  tce_finterp #(
      .CFG         (CFG),
      .DFT_SUPPORT (1'b1),
      .MEAS_SUPPORT(1'b1)
  ) u_finterp (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .ls_est_valid  (ls_est_valid),
      .ls_est_ready  (ls_est_ready),
      .ls_est        (ls_est),
      .chan_est_valid(interp_est_valid),
      .chan_est_ready(interp_est_ready),
      .chan_est      (interp_est),
      .est_meas      (est_meas),
      .ctrl          (ctrl),
      .est_choice    (est_choice),
      .bank_status   (bank_status),
      .bank_req_valid(dma_rd_req_valid[DMA_RD_BANK]),
      .bank_req_ready(dma_rd_req_ready[DMA_RD_BANK]),
      .bank_req      (dma_rd_req[DMA_RD_BANK]),
      .bank_rsp_valid(dma_rd_rsp_valid[DMA_RD_BANK]),
      .bank_rsp_ready(dma_rd_rsp_ready[DMA_RD_BANK]),
      .bank_rsp      (dma_rd_rsp[DMA_RD_BANK]),
      .rec_valid     (rec_valid[REC_SRC_FINTERP]),
      .rec_ready     (rec_ready[REC_SRC_FINTERP]),
      .rec_event     (rec_event[REC_SRC_FINTERP]),
      .sat_event     (sat_event[SAT_SRC_FINTERP]),
      .busy          (unit_busy[BUSY_FINTERP])
  );

  // Add the bank load status to the register view
  always_comb begin
    stat                 = ras_stat;
    stat.bank_status     = bank_status;
    stat.cnt_reports     = cnt_reports;
    stat.cnt_report_drop = cnt_report_drop;
  end

  // DFT smoothing and the merge of the two estimate streams
  logic              [NUM_CTX-1:0] fsmooth_busy;
  logic              [NUM_CTX-1:0] merge_busy;

  // tce_ls leaves groups without a sub-band plan out of its pre-read, so the
  // fallback report never fires here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            fsmooth_fallback_valid;
  fsmooth_fallback_t               fsmooth_fallback;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_fsmooth #(
      .CFG(CFG)
  ) u_fsmooth (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .port_timing   (port_timing),
      .window_len    (ctrl.fsmooth_window),
      .seq_valid     (comb_seq_valid),
      .seq_ready     (comb_seq_ready),
      .seq           (comb_seq),
      .chan_est_valid(smooth_est_valid),
      .chan_est_ready(smooth_est_ready),
      .chan_est      (smooth_est),
      .fallback_valid(fsmooth_fallback_valid),
      .fallback      (fsmooth_fallback),
      .sat_event     (sat_event[SAT_SRC_FSMOOTH]),
      .busy          (fsmooth_busy)
  );

  tce_fsmooth_merge u_merge (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .fs_pass_valid (fs_pass_valid),
      .fs_pass_ready (fs_pass_ready),
      .fs_pass       (fs_pass),
      .interp_valid  (interp_est_valid),
      .interp_ready  (interp_est_ready),
      .interp        (interp_est),
      .smooth_valid  (smooth_est_valid),
      .smooth_ready  (smooth_est_ready),
      .smooth        (smooth_est),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .busy          (merge_busy)
  );

  assign unit_busy[BUSY_FSMOOTH] = fsmooth_busy | merge_busy;

  tce_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctx_cfg           (ctx_cfg),
      .ctx_flush         (ctx_flush),
      .meas_est_valid    (meas_est_valid),
      .meas_est          (meas_est),
      .sym_event_valid   (sym_event_valid),
      .sym_event         (sym_event),
      .stats_re_valid    (stats_re_valid),
      .stats_re_ready    (stats_re_ready),
      .stats_re          (stats_re),
      .chan_est_valid    (chan_est_valid),
      .chan_est_ready    (chan_est_ready),
      .chan_est          (chan_est),
      .seg_rd_valid      (seg_rd_stats_valid),
      .seg_rd_req        (seg_rd_stats_req),
      .seg_rd_entry      (seg_rd_stats_entry),
      .seg_rec_valid     (seg_rec_valid),
      .seg_rec_ready     (seg_rec_ready),
      .seg_rec           (seg_rec),
      .port_timing       (port_timing),
      .est_meas          (est_meas),
      .port_quality_valid(port_quality_valid),
      .port_quality      (port_quality),
      .doppler_valid     (doppler_valid),
      .doppler           (doppler),
      .sat_event         (sat_event[SAT_SRC_STATS]),
      .busy              (unit_busy[BUSY_STATS])
  );

  tce_solve #(
      .CFG(CFG)
  ) u_solve (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .ctx_flush    (ctx_flush),
      .seg_rec_valid(seg_rec_valid),
      .seg_rec_ready(seg_rec_ready),
      .seg_rec      (seg_rec),
      .wt_rec_valid (wt_rec_valid),
      .wt_rec_ready (wt_rec_ready),
      .wt_rec       (wt_rec),
      .ctx_cfg      (ctx_cfg),
      .rec_valid    (rec_valid[REC_SRC_SOLVE]),
      .rec_ready    (rec_ready[REC_SRC_SOLVE]),
      .rec_event    (rec_event[REC_SRC_SOLVE]),
      .sat_event    (sat_event[SAT_SRC_SOLVE]),
      .busy         (unit_busy[BUSY_SOLVE])
  );

  tce_eq #(
      .CFG(CFG)
  ) u_eq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .user_abort      (user_abort),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .wt_rec_valid    (eq_wt_valid),
      .wt_rec_ready    (eq_wt_ready),
      .wt_rec          (wt_rec),
      .seg_rd_valid    (seg_rd_eq_valid),
      .seg_rd_req      (seg_rd_eq_req),
      .seg_rd_entry    (seg_rd_eq_entry),
      .rd_req_valid    (eq_rd_req_valid),
      .rd_req_ready    (eq_rd_req_ready),
      .rd_req          (eq_rd_req),
      .rd_rsp_valid    (eq_rd_rsp_valid),
      .rd_rsp_ready    (eq_rd_rsp_ready),
      .rd_rsp          (eq_rd_rsp),
      .rslot_release   (rslot_release_eq),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata (m_axis_eq_tdata),
      .m_axis_eq_tkeep (m_axis_eq_tkeep),
      .m_axis_eq_tid   (m_axis_eq_tid),
      .m_axis_eq_tuser (m_axis_eq_tuser),
      .m_axis_eq_tlast (m_axis_eq_tlast),
      .rec_valid       (rec_valid[REC_SRC_EQ]),
      .rec_ready       (rec_ready[REC_SRC_EQ]),
      .rec_event       (rec_event[REC_SRC_EQ]),
      .sat_event       (sat_event[SAT_SRC_EQ]),
      .busy            (unit_busy[BUSY_EQ])
  );

  // Weight records leave the solver when the equalizer and the report writer both take them
  assign eq_wt_valid  = wt_rec_valid && report_wt_ready;
  assign wt_rec_ready = eq_wt_ready && report_wt_ready;

  // Sounding reports
  if (CFG.en_sounding) begin : g_report

    tce_report #(
        .CFG(CFG)
    ) u_report (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .ctx_cfg        (ctx_cfg),
        .ctx_flush      (ctx_flush),
        .user_abort     (user_abort),
        .report_enable  (ctrl.report_enable),
        .port_timing    (port_timing),
        .est_choice     (est_choice),
        .quality_valid  (port_quality_valid),
        .quality        (port_quality),
        .doppler_valid  (doppler_valid),
        .doppler        (doppler),
        .wt_valid       (wt_rec_valid && eq_wt_ready),
        .wt_ready       (report_wt_ready),
        .wt_rec         (wt_rec),
        .wr_req_valid   (dma_wr_req_valid[DMA_WR_REPORT]),
        .wr_req_ready   (dma_wr_req_ready[DMA_WR_REPORT]),
        .wr_req         (dma_wr_req[DMA_WR_REPORT]),
        .wr_data_valid  (dma_wr_data_valid[DMA_WR_REPORT]),
        .wr_data_ready  (dma_wr_data_ready[DMA_WR_REPORT]),
        .wr_data        (dma_wr_data[DMA_WR_REPORT]),
        .wr_rsp_valid   (dma_wr_rsp_valid[DMA_WR_REPORT]),
        .wr_rsp_ready   (dma_wr_rsp_ready[DMA_WR_REPORT]),
        .wr_rsp         (dma_wr_rsp[DMA_WR_REPORT]),
        .rec_valid      (rec_valid[REC_SRC_REPORT]),
        .rec_ready      (rec_ready[REC_SRC_REPORT]),
        .rec_event      (rec_event[REC_SRC_REPORT]),
        .cnt_reports    (cnt_reports),
        .cnt_report_drop(cnt_report_drop),
        .busy           (unit_busy[BUSY_REPORT])
    );

  end else begin : g_no_report

    assign report_wt_ready                  = 1'b1;
    assign dma_wr_req_valid[DMA_WR_REPORT]  = 1'b0;
    assign dma_wr_req[DMA_WR_REPORT]        = '0;
    assign dma_wr_data_valid[DMA_WR_REPORT] = 1'b0;
    assign dma_wr_data[DMA_WR_REPORT]       = '0;
    assign dma_wr_rsp_ready[DMA_WR_REPORT]  = 1'b1;
    assign rec_valid[REC_SRC_REPORT]        = 1'b0;
    assign rec_event[REC_SRC_REPORT]        = '0;
    assign cnt_reports                      = '0;
    assign cnt_report_drop                  = '0;
    assign unit_busy[BUSY_REPORT]           = '0;

  end

endmodule
