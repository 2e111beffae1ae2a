-f rtl/tce_reduced.f
+incdir+dv/top
dv/top/tce_tb_if.sv
dv/top/tce_tb_pkg.sv
dv/top/tce_stream_check.sv
dv/top/tce_stream_bind.sv
dv/top/tb_top.sv
