rtl/tce_lint.vlt
rtl/tce_pkg.sv
rtl/tce_dft_pkg.sv
rtl/tce_dft_rom_pkg.sv
rtl/tce_fifo.sv
rtl/tce_ram_1r1w.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/tce_dft_twiddle.sv
rtl/tce_dft_rotate.sv
rtl/tce_dft_butterfly.sv
rtl/tce_dft_input.sv
rtl/tce_dft_space.sv
rtl/tce_dft_stage.sv
rtl/tce_dft_lane.sv
rtl/tce_dft_reorder.sv
rtl/tce_dft.sv
dv/unit/dft/tb_dft.sv
