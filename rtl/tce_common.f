rtl/tce_est_rule_pkg.sv
rtl/tce_pkg.sv
rtl/tce_eq_pkg.sv
rtl/tce_ingress_pkg.sv
rtl/tce_job_pkg.sv
rtl/tce_ls_pkg.sv
rtl/tce_solve_pkg.sv
rtl/tce_stats_pkg.sv
rtl/tce_dft_pkg.sv
rtl/tce_dft_rom_pkg.sv
rtl/tce_fsmooth_table_pkg.sv
rtl/tce_fsmooth_pkg.sv
rtl/tce_fifo.sv
rtl/tce_skid.sv
rtl/tce_flush_generation.sv
rtl/tce_ram_sp_macro.sv
rtl/tce_ram_sp_tile.sv
rtl/tce_ram_sp.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/tce_ram_1r1w.sv
rtl/tce_secded_enc.sv
rtl/tce_secded_dec.sv
rtl/tce_reset_sync.sv
rtl/tce_dma_rd_chan.sv
rtl/tce_dma_wr_chan.sv
rtl/tce_eq_ctx.sv
rtl/tce_eq_flush.sv
rtl/tce_eq_interp.sv
rtl/tce_eq_issue.sv
rtl/tce_eq_mac.sv
rtl/tce_eq_outq.sv
rtl/tce_eq_pack.sv
rtl/tce_eq_rec.sv
rtl/tce_eq_sched.sv
rtl/tce_eq_sine.sv
rtl/tce_phase_trig.sv
rtl/tce_eq_wstore.sv
rtl/tce_ingress_events.sv
rtl/tce_ingress_jobq.sv
rtl/tce_ingress_rec.sv
rtl/tce_ingress_timer.sv
rtl/tce_ingress_users.sv
rtl/tce_ingress_rslots.sv
rtl/tce_ingress_track.sv
rtl/tce_job_check.sv
rtl/tce_job_own.sv
rtl/tce_job_pair.sv
rtl/tce_job_pilot.sv
rtl/tce_job_regs.sv
rtl/tce_job_seg.sv
rtl/tce_ls_calc.sv
rtl/tce_ls_rot.sv
rtl/tce_ls_emit.sv
rtl/tce_ls_seq.sv
rtl/tce_ls_walk.sv
rtl/tce_ls_join.sv
rtl/tce_ls_est.sv
rtl/tce_ls_shared.sv
rtl/tce_ls_fetch.sv
rtl/tce_ls_lanes.sv
rtl/tce_ls_meas.sv
rtl/tce_ls_merge.sv
rtl/tce_ls_store.sv
rtl/tce_ls_users.sv
rtl/tce_ras_queue.sv
rtl/tce_ring_addr.sv
rtl/tce_ring_mirror.sv
rtl/tce_ring_port.sv
rtl/tce_solve_rsq.sv
rtl/tce_solve_prog.sv
rtl/tce_solve_operand.sv
rtl/tce_solve_round.sv
rtl/tce_solve_mac.sv
rtl/tce_solve_result.sv
rtl/tce_solve_alu.sv
rtl/tce_solve_engine.sv
rtl/tce_solve_front.sv
rtl/tce_stats_chan.sv
rtl/tce_stats_seen.sv
rtl/tce_stats_cov.sv
rtl/tce_stats_doppler.sv
rtl/tce_stats_cordic_mag.sv
rtl/tce_stats_cordic_vec.sv
rtl/tce_stats_noise.sv
rtl/tce_stats_finish.sv
rtl/tce_stats_quality.sv
rtl/tce_stats_meas.sv
rtl/tce_stats_lane.sv
rtl/tce_stats_resid.sv
rtl/tce_stats_timing.sv
rtl/tce_stats_turn.sv
rtl/tce_job.sv
rtl/tce_dma.sv
rtl/tce_ras.sv
rtl/tce_ingress.sv
rtl/tce_ring.sv
rtl/tce_ls.sv
rtl/tce_finterp_pkg.sv
rtl/tce_finterp_state.sv
rtl/tce_finterp_open.sv
rtl/tce_finterp_output.sv
rtl/tce_finterp_avg.sv
rtl/tce_finterp_select.sv
rtl/tce_finterp_mac.sv
rtl/tce_finterp_lmmse.sv
rtl/tce_finterp_load.sv
rtl/tce_finterp_lin.sv
rtl/tce_finterp.sv
rtl/tce_stats.sv
rtl/tce_report.sv
rtl/tce_solve.sv
rtl/tce_eq.sv
rtl/tce_dft_twiddle.sv
rtl/tce_dft_rotate.sv
rtl/tce_dft_butterfly.sv
rtl/tce_dft_input.sv
rtl/tce_dft_space.sv
rtl/tce_dft_stage.sv
rtl/tce_dft_lane.sv
rtl/tce_dft_reorder.sv
rtl/tce_dft.sv
rtl/tce_fsmooth_in.sv
rtl/tce_fsmooth_ext.sv
rtl/tce_fsmooth_read.sv
rtl/tce_fsmooth_feed.sv
rtl/tce_fsmooth_rotate.sv
rtl/tce_fsmooth_collect.sv
rtl/tce_fsmooth_out.sv
rtl/tce_fsmooth.sv
rtl/tce_fsmooth_merge.sv
rtl/tce_top.sv
