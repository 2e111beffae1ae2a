rtl/tce_lint.vlt
rtl/tce_est_rule_pkg.sv
rtl/tce_pkg.sv
rtl/tce_stats_pkg.sv
rtl/tce_fifo.sv
rtl/tce_ram_1r1w.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/tce_report.sv
dv/unit/report/tb_report.sv
