--unroll-count 4
--unroll-stmts 200
rtl/tce_lint.vlt
rtl/tce_est_rule_pkg.sv
rtl/tce_pkg.sv
rtl/tce_job_pkg.sv
rtl/tce_fifo.sv
rtl/tce_ram_1r1w.sv
rtl/tce_job_regs.sv
rtl/tce_job_check.sv
rtl/tce_job_own.sv
rtl/tce_job_pair.sv
rtl/tce_job_seg.sv
rtl/tce_job_pilot.sv
rtl/tce_job.sv
+incdir+dv/unit/job
dv/unit/job/tb_job.sv
