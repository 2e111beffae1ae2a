rtl/tce_lint.vlt
rtl/tce_fifo.sv
rtl/tce_skid.sv
rtl/tce_ram_sp.sv
rtl/tce_ram_sp_macro.sv
rtl/tce_ram_sp_tile.sv
rtl/tce_ram_1r1w.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/tce_secded_enc.sv
rtl/tce_secded_dec.sv
rtl/tce_reset_sync.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
dv/unit/prims/prims_stream_check.sv
dv/unit/prims/prims_ram_check.sv
dv/unit/prims/tb_prims.sv
