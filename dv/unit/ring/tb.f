rtl/tce_pkg.sv
rtl/tce_fifo.sv
rtl/tce_ram_sp.sv
rtl/tce_secded_enc.sv
rtl/tce_secded_dec.sv
rtl/tce_ring_addr.sv
rtl/tce_ring_mirror.sv
rtl/tce_ring_port.sv
rtl/tce_ring.sv
dv/unit/ring/tb_ring.sv
