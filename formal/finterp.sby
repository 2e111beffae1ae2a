[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS tce_pkg.sv tce_stats_pkg.sv tce_est_rule_pkg.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tce_ram_1r1w_macro.sv tce_ram_1r1w_tile.sv tce_ram_1r1w.sv tce_finterp_pkg.sv tce_finterp_state.sv tce_finterp_open.sv tce_finterp_output.sv tce_finterp_avg.sv tce_finterp_select.sv tce_finterp_lmmse.sv tce_finterp_load.sv tce_finterp_lin.sv tce_finterp.sv tce_finterp_formal.sv --top tce_finterp_formal
prep -top tce_finterp_formal
flatten
cutpoint t:$mul
cutpoint w:u_finterp.u_avg.u_state.ram_rd_data
cutpoint w:u_finterp.u_lin.u_state.ram_rd_data
opt_clean

[files]
../rtl/tce_pkg.sv
../rtl/tce_stats_pkg.sv
../rtl/tce_est_rule_pkg.sv
../rtl/macros/fakeram7_64x256.sv
../rtl/macros/fakeram7_256x256.sv
../rtl/macros/fakeram7_256x32.sv
../rtl/macros/fakeram7_256x34.sv
../rtl/macros/fakeram7_128x64.sv
../rtl/macros/fakeram7_2048x39.sv
../rtl/macros/fakeregfile_128x64.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_32x46.sv
../rtl/tce_ram_1r1w_macro.sv
../rtl/tce_ram_1r1w_tile.sv
../rtl/tce_ram_1r1w.sv
../rtl/tce_finterp_pkg.sv
../rtl/tce_finterp_state.sv
../rtl/tce_finterp_open.sv
../rtl/tce_finterp_output.sv
../rtl/tce_finterp_avg.sv
../rtl/tce_finterp_select.sv
../rtl/tce_finterp_lmmse.sv
../rtl/tce_finterp_load.sv
../rtl/tce_finterp_lin.sv
../rtl/tce_finterp.sv
tce_finterp_formal.sv
