rtl/tce_pkg.sv
rtl/tce_fifo.sv
rtl/tce_flush_generation.sv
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
rtl/tce_ls_pkg.sv
rtl/tce_ls_users.sv
rtl/tce_ls_lanes.sv
rtl/tce_ls_calc.sv
rtl/tce_eq_sine.sv
rtl/tce_phase_trig.sv
rtl/tce_ls_rot.sv
rtl/tce_ls_fetch.sv
rtl/tce_ls_merge.sv
rtl/tce_ls_store.sv
rtl/tce_ls_meas.sv
rtl/tce_ls_emit.sv
rtl/tce_ls_seq.sv
rtl/tce_ls_walk.sv
rtl/tce_ls_join.sv
rtl/tce_ls_est.sv
rtl/tce_ls_shared.sv
rtl/tce_ls.sv
dv/unit/ls/tb_ls.sv
