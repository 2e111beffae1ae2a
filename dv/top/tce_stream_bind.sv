// Stream hold checks
// Tagged transfers may be dropped on a flush of their context, and tce_job
// withdraws its fetch requests during a soft reset. Every other stalled
// transfer must stay.

// Bind the streams between units
bind tce_top tce_stream_check #(
    .NAME  ("tce_top.est_rd_rsp"),
    .WIDTH ($bits(tce_pkg::ring_rd_rsp_t)),
    .TAGGED(1'b0)
) u_check_est_rd_rsp (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (est_rd_rsp_valid),
    .ready    (est_rd_rsp_ready),
    .payload  (est_rd_rsp),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.eq_rd_req"),
    .WIDTH ($bits(tce_pkg::ring_rd_req_t)),
    .TAGGED(1'b0)
) u_check_eq_rd_req (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (eq_rd_req_valid),
    .ready    (eq_rd_req_ready),
    .payload  (eq_rd_req),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.eq_rd_rsp"),
    .WIDTH ($bits(tce_pkg::ring_rd_rsp_t)),
    .TAGGED(1'b0)
) u_check_eq_rd_rsp (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (eq_rd_rsp_valid),
    .ready    (eq_rd_rsp_ready),
    .payload  (eq_rd_rsp),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.ls_est"),
    .WIDTH ($bits(tce_pkg::ls_est_t)),
    .TAGGED(1'b1)
) u_check_ls_est (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (ls_est_valid),
    .ready    (ls_est_ready),
    .payload  (ls_est),
    .ctx      (ls_est.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.stats_re"),
    .WIDTH ($bits(tce_pkg::stats_re_t)),
    .TAGGED(1'b1)
) u_check_stats_re (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (stats_re_valid),
    .ready    (stats_re_ready),
    .payload  (stats_re),
    .ctx      (stats_re.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.comb_seq"),
    .WIDTH ($bits(tce_pkg::comb_seq_t)),
    .TAGGED(1'b1)
) u_check_comb_seq (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (comb_seq_valid),
    .ready    (comb_seq_ready),
    .payload  (comb_seq),
    .ctx      (comb_seq.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.fs_pass"),
    .WIDTH ($bits(tce_pkg::fs_pass_t)),
    .TAGGED(1'b1)
) u_check_fs_pass (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (fs_pass_valid),
    .ready    (fs_pass_ready),
    .payload  (fs_pass),
    .ctx      (fs_pass.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.interp_est"),
    .WIDTH ($bits(tce_pkg::chan_est_t)),
    .TAGGED(1'b1)
) u_check_interp_est (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (interp_est_valid),
    .ready    (interp_est_ready),
    .payload  (interp_est),
    .ctx      (interp_est.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.smooth_est"),
    .WIDTH ($bits(tce_pkg::chan_pair_t)),
    .TAGGED(1'b1)
) u_check_smooth_est (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (smooth_est_valid),
    .ready    (smooth_est_ready),
    .payload  (smooth_est),
    .ctx      (smooth_est.est[0].ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.chan_est"),
    .WIDTH ($bits(tce_pkg::chan_pair_t)),
    .TAGGED(1'b1)
) u_check_chan_est (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (chan_est_valid),
    .ready    (chan_est_ready),
    .payload  (chan_est),
    .ctx      (chan_est.est[0].ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.seg_rec"),
    .WIDTH ($bits(tce_pkg::seg_rec_t)),
    .TAGGED(1'b1)
) u_check_seg_rec (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (seg_rec_valid),
    .ready    (seg_rec_ready),
    .payload  (seg_rec),
    .ctx      (seg_rec.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.wt_rec"),
    .WIDTH ($bits(tce_pkg::wt_rec_t)),
    .TAGGED(1'b1)
) u_check_wt_rec (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (wt_rec_valid),
    .ready    (wt_rec_ready),
    .payload  (wt_rec),
    .ctx      (wt_rec.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_job"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_job (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_JOB]),
    .ready    (rec_ready[REC_SRC_JOB]),
    .payload  (rec_event[REC_SRC_JOB]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_ingress"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_ingress (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_INGRESS]),
    .ready    (rec_ready[REC_SRC_INGRESS]),
    .payload  (rec_event[REC_SRC_INGRESS]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_ls"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_ls (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_LS]),
    .ready    (rec_ready[REC_SRC_LS]),
    .payload  (rec_event[REC_SRC_LS]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_solve"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_solve (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_SOLVE]),
    .ready    (rec_ready[REC_SRC_SOLVE]),
    .payload  (rec_event[REC_SRC_SOLVE]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_eq"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_eq (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_EQ]),
    .ready    (rec_ready[REC_SRC_EQ]),
    .payload  (rec_event[REC_SRC_EQ]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_finterp"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_finterp (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_FINTERP]),
    .ready    (rec_ready[REC_SRC_FINTERP]),
    .payload  (rec_event[REC_SRC_FINTERP]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.rec_report"),
    .WIDTH ($bits(tce_pkg::rec_event_t)),
    .TAGGED(1'b0)
) u_check_rec_report (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (rec_valid[REC_SRC_REPORT]),
    .ready    (rec_ready[REC_SRC_REPORT]),
    .payload  (rec_event[REC_SRC_REPORT]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_rd_req_bank"),
    .WIDTH ($bits(tce_pkg::dma_req_t)),
    .TAGGED(1'b0)
) u_check_dma_rd_req_bank (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_rd_req_valid[DMA_RD_BANK]),
    .ready    (dma_rd_req_ready[DMA_RD_BANK]),
    .payload  (dma_rd_req[DMA_RD_BANK]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_rd_rsp_desc"),
    .WIDTH ($bits(tce_pkg::dma_rd_rsp_t)),
    .TAGGED(1'b0)
) u_check_dma_rd_rsp_desc (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_rd_rsp_valid[DMA_RD_DESC]),
    .ready    (dma_rd_rsp_ready[DMA_RD_DESC]),
    .payload  (dma_rd_rsp[DMA_RD_DESC]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_rd_rsp_pilot"),
    .WIDTH ($bits(tce_pkg::dma_rd_rsp_t)),
    .TAGGED(1'b0)
) u_check_dma_rd_rsp_pilot (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_rd_rsp_valid[DMA_RD_PILOT]),
    .ready    (dma_rd_rsp_ready[DMA_RD_PILOT]),
    .payload  (dma_rd_rsp[DMA_RD_PILOT]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_rd_rsp_bank"),
    .WIDTH ($bits(tce_pkg::dma_rd_rsp_t)),
    .TAGGED(1'b0)
) u_check_dma_rd_rsp_bank (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_rd_rsp_valid[DMA_RD_BANK]),
    .ready    (dma_rd_rsp_ready[DMA_RD_BANK]),
    .payload  (dma_rd_rsp[DMA_RD_BANK]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_wr_req_record"),
    .WIDTH ($bits(tce_pkg::dma_req_t)),
    .TAGGED(1'b0)
) u_check_dma_wr_req_record (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_wr_req_valid[DMA_WR_RECORD]),
    .ready    (dma_wr_req_ready[DMA_WR_RECORD]),
    .payload  (dma_wr_req[DMA_WR_RECORD]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_wr_data_record"),
    .WIDTH ($bits(tce_pkg::dma_wr_data_t)),
    .TAGGED(1'b0)
) u_check_dma_wr_data_record (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_wr_data_valid[DMA_WR_RECORD]),
    .ready    (dma_wr_data_ready[DMA_WR_RECORD]),
    .payload  (dma_wr_data[DMA_WR_RECORD]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_wr_rsp_record"),
    .WIDTH ($bits(tce_pkg::dma_wr_rsp_t)),
    .TAGGED(1'b0)
) u_check_dma_wr_rsp_record (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_wr_rsp_valid[DMA_WR_RECORD]),
    .ready    (dma_wr_rsp_ready[DMA_WR_RECORD]),
    .payload  (dma_wr_rsp[DMA_WR_RECORD]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_wr_req_report"),
    .WIDTH ($bits(tce_pkg::dma_req_t)),
    .TAGGED(1'b0)
) u_check_dma_wr_req_report (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_wr_req_valid[DMA_WR_REPORT]),
    .ready    (dma_wr_req_ready[DMA_WR_REPORT]),
    .payload  (dma_wr_req[DMA_WR_REPORT]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_wr_data_report"),
    .WIDTH ($bits(tce_pkg::dma_wr_data_t)),
    .TAGGED(1'b0)
) u_check_dma_wr_data_report (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_wr_data_valid[DMA_WR_REPORT]),
    .ready    (dma_wr_data_ready[DMA_WR_REPORT]),
    .payload  (dma_wr_data[DMA_WR_REPORT]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_top tce_stream_check #(
    .NAME  ("tce_top.dma_wr_rsp_report"),
    .WIDTH ($bits(tce_pkg::dma_wr_rsp_t)),
    .TAGGED(1'b0)
) u_check_dma_wr_rsp_report (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .valid    (dma_wr_rsp_valid[DMA_WR_REPORT]),
    .ready    (dma_wr_rsp_ready[DMA_WR_REPORT]),
    .payload  (dma_wr_rsp[DMA_WR_REPORT]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

// Bind the fetch requests of tce_job
bind tce_job tce_stream_check #(
    .NAME  ("tce_job.desc_req"),
    .WIDTH ($bits(tce_pkg::dma_req_t)),
    .TAGGED(1'b0)
) u_check_desc_req (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (desc_req_valid),
    .ready    (desc_req_ready),
    .payload  (desc_req),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (abandon)
);

bind tce_job tce_stream_check #(
    .NAME  ("tce_job.pilot_req"),
    .WIDTH ($bits(tce_pkg::dma_req_t)),
    .TAGGED(1'b0)
) u_check_pilot_req (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (pilot_req_valid),
    .ready    (pilot_req_ready),
    .payload  (pilot_req),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (abandon)
);

// Bind the estimation reads at their issue point, where the context is known
bind tce_ls_join tce_stream_check #(
    .NAME  ("tce_ls_join.est_rd_req"),
    .WIDTH ($bits(tce_pkg::ring_rd_req_t)),
    .TAGGED(1'b1)
) u_check_est_rd_req (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (rd_req_valid),
    .ready    (rd_req_ready),
    .payload  (rd_req),
    .ctx      (head.walk.ctx),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

// Bind the transform engine streams
bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_in_0"),
    .WIDTH ($bits(tce_pkg::dft_in_t)),
    .TAGGED(1'b0)
) u_check_dft_in_0 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_in_valid[0]),
    .ready    (engine_in_ready[0]),
    .payload  (engine_in[0]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_out_0"),
    .WIDTH ($bits(tce_pkg::dft_out_t)),
    .TAGGED(1'b0)
) u_check_dft_out_0 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_out_valid[0]),
    .ready    (engine_out_ready[0]),
    .payload  (engine_out[0]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_in_1"),
    .WIDTH ($bits(tce_pkg::dft_in_t)),
    .TAGGED(1'b0)
) u_check_dft_in_1 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_in_valid[1]),
    .ready    (engine_in_ready[1]),
    .payload  (engine_in[1]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_out_1"),
    .WIDTH ($bits(tce_pkg::dft_out_t)),
    .TAGGED(1'b0)
) u_check_dft_out_1 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_out_valid[1]),
    .ready    (engine_out_ready[1]),
    .payload  (engine_out[1]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_in_2"),
    .WIDTH ($bits(tce_pkg::dft_in_t)),
    .TAGGED(1'b0)
) u_check_dft_in_2 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_in_valid[2]),
    .ready    (engine_in_ready[2]),
    .payload  (engine_in[2]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_out_2"),
    .WIDTH ($bits(tce_pkg::dft_out_t)),
    .TAGGED(1'b0)
) u_check_dft_out_2 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_out_valid[2]),
    .ready    (engine_out_ready[2]),
    .payload  (engine_out[2]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_in_3"),
    .WIDTH ($bits(tce_pkg::dft_in_t)),
    .TAGGED(1'b0)
) u_check_dft_in_3 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_in_valid[3]),
    .ready    (engine_in_ready[3]),
    .payload  (engine_in[3]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);

bind tce_fsmooth tce_stream_check #(
    .NAME  ("tce_fsmooth.dft_out_3"),
    .WIDTH ($bits(tce_pkg::dft_out_t)),
    .TAGGED(1'b0)
) u_check_dft_out_3 (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (engine_out_valid[3]),
    .ready    (engine_out_ready[3]),
    .payload  (engine_out[3]),
    .ctx      ('0),
    .ctx_flush(ctx_flush),
    .withdraw (1'b0)
);
