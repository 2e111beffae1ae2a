rtl/tce_pkg.sv
rtl/tce_ram_1r1w.sv
rtl/tce_fifo.sv
rtl/tce_dma_rd_chan.sv
rtl/tce_dma_wr_chan.sv
rtl/tce_dma.sv
dv/unit/dma/tb_dma.sv
