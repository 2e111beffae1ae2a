rtl/tce_pkg.sv
rtl/tce_ras_queue.sv
rtl/tce_ras.sv
dv/unit/ras/tb_ras.sv
