rtl/tce_pkg.sv
rtl/tce_ingress_pkg.sv
rtl/tce_ingress_jobq.sv
rtl/tce_ingress_rec.sv
rtl/tce_ingress_timer.sv
rtl/tce_ingress_users.sv
rtl/tce_ingress_rslots.sv
rtl/tce_ingress_track.sv
rtl/tce_ingress_events.sv
rtl/tce_ingress.sv
dv/unit/ingress/tb_ingress.sv
