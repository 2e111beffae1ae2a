rtl/tce_lint.vlt
+incdir+dv/top
rtl/tce_pkg.sv
dv/unit/solve_model/tb_solve_model_pkg.sv
dv/unit/solve_model/tb_solve_model.sv
