rtl/tce_lint.vlt
rtl/tce_pkg.sv
rtl/tce_solve_pkg.sv
rtl/tce_fifo.sv
rtl/tce_ram_1r1w.sv
rtl/tce_ram_1r1w_macro.sv
rtl/tce_ram_1r1w_tile.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/tce_solve_rsq.sv
rtl/tce_solve_prog.sv
rtl/tce_solve_operand.sv
rtl/tce_solve_round.sv
rtl/tce_solve_mac.sv
rtl/tce_solve_result.sv
rtl/tce_solve_alu.sv
rtl/tce_solve_engine.sv
rtl/tce_solve_front.sv
rtl/tce_solve.sv
dv/unit/solve/tb_solve.sv
