// Solver model classes for the model check

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tb_solve_model_pkg;
  import tce_pkg::*;

  `include "tb_util.svh"
  `include "tb_solve.svh"
endpackage
