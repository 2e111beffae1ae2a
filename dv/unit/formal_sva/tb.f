rtl/tce_est_rule_pkg.sv
rtl/tce_pkg.sv
rtl/tce_stats_pkg.sv
rtl/tce_ingress_pkg.sv
rtl/tce_job_pkg.sv
rtl/tce_ingress_jobq.sv
rtl/tce_ingress_rec.sv
rtl/tce_ingress_timer.sv
rtl/tce_ingress_users.sv
rtl/tce_ingress_rslots.sv
rtl/tce_ingress_track.sv
rtl/tce_ingress_events.sv
rtl/tce_ingress.sv
rtl/tce_fifo.sv
rtl/tce_ram_1r1w.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/tce_job_regs.sv
rtl/tce_job_check.sv
rtl/tce_job_own.sv
rtl/tce_job_pair.sv
rtl/tce_job_pilot.sv
rtl/tce_job_seg.sv
rtl/tce_job.sv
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
formal/tce_ingress_formal.sv
formal/tce_job_formal.sv
formal/tce_finterp_formal.sv
dv/unit/formal_sva/tb_formal_sva.sv
