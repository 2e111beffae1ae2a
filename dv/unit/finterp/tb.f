rtl/tce_est_rule_pkg.sv
rtl/tce_pkg.sv
rtl/tce_stats_pkg.sv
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
dv/unit/finterp/tb_finterp.sv
