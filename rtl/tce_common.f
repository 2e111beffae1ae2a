rtl/tce_pkg.sv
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
rtl/tce_job.sv
rtl/tce_dma.sv
rtl/tce_ras.sv
rtl/tce_ingress.sv
rtl/tce_ring.sv
rtl/tce_ls.sv
rtl/tce_finterp.sv
rtl/tce_stats.sv
rtl/tce_solve.sv
rtl/tce_eq.sv
rtl/tce_top.sv
