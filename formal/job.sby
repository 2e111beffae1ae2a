[tasks]
bmc
cover

[options]
timeout 600
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS tce_pkg.sv tce_est_rule_pkg.sv tce_fifo.sv tce_job_regs.sv tce_job_pilot.sv tce_job_seg.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tce_ram_1r1w_macro.sv tce_ram_1r1w_tile.sv tce_ram_1r1w.sv tce_job_check_stub.sv tce_job.sv tce_job_formal.sv --top tce_job_formal
prep -top tce_job_formal

[files]
../rtl/tce_pkg.sv
../rtl/tce_est_rule_pkg.sv
../rtl/tce_fifo.sv
../rtl/tce_job_regs.sv
../rtl/tce_job_pilot.sv
../rtl/tce_job_seg.sv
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
tce_job_check_stub.sv
../rtl/tce_job.sv
tce_job_formal.sv
