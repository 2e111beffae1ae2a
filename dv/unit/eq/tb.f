rtl/tce_pkg.sv
rtl/tce_eq_pkg.sv
rtl/tce_fifo.sv
rtl/tce_skid.sv
rtl/tce_ram_sp.sv
rtl/tce_ram_1r1w.sv
rtl/tce_eq_sine.sv
rtl/tce_eq_wstore.sv
rtl/tce_eq_interp.sv
rtl/tce_eq_issue.sv
rtl/tce_eq_mac.sv
rtl/tce_eq_outq.sv
rtl/tce_eq_pack.sv
rtl/tce_eq_ctx.sv
rtl/tce_eq_flush.sv
rtl/tce_eq_rec.sv
rtl/tce_eq_sched.sv
rtl/tce_eq.sv
dv/unit/eq/eq_model.sv
dv/unit/eq/tb_eq.sv
