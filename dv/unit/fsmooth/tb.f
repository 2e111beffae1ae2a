rtl/tce_pkg.sv
rtl/tce_dft_pkg.sv
rtl/tce_dft_rom_pkg.sv
rtl/tce_fsmooth_table_pkg.sv
rtl/tce_fsmooth_pkg.sv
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
rtl/tce_eq_sine.sv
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
rtl/tce_phase_trig.sv
rtl/tce_fsmooth_ext.sv
rtl/tce_fsmooth_read.sv
rtl/tce_fsmooth_feed.sv
rtl/tce_fsmooth_rotate.sv
rtl/tce_fsmooth_collect.sv
rtl/tce_fsmooth_out.sv
rtl/tce_fsmooth.sv
dv/unit/fsmooth/tb_fsmooth.sv
