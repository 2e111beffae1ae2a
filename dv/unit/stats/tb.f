rtl/tce_lint.vlt
rtl/tce_est_rule_pkg.sv
rtl/tce_pkg.sv
rtl/tce_stats_pkg.sv
rtl/tce_fifo.sv
rtl/tce_ram_1r1w.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/tce_eq_sine.sv
rtl/tce_phase_trig.sv
rtl/tce_stats_cordic_mag.sv
rtl/tce_stats_cordic_vec.sv
rtl/tce_stats_quality.sv
rtl/tce_stats_meas.sv
rtl/tce_stats_timing.sv
rtl/tce_stats_turn.sv
rtl/tce_stats_lane.sv
rtl/tce_stats_resid.sv
rtl/tce_stats_chan.sv
rtl/tce_stats_seen.sv
rtl/tce_stats_cov.sv
rtl/tce_stats_doppler.sv
rtl/tce_stats_noise.sv
rtl/tce_stats_finish.sv
rtl/tce_stats.sv
dv/unit/stats/tb_stats.sv
