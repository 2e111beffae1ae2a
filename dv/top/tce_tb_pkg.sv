// Top-level testbench class library

// Class members are set by tests, and several files hold more than one class,
// which Verilator's -Wall reports as undriven, unused or misnamed.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
// Constructor arguments take the names of the members they set, and model
// arithmetic mixes int, longint and field widths on purpose.
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tce_tb_pkg;
  import tce_pkg::*;

  typedef class tb_est;
  typedef class tb_est_suite;

  `include "tb_util.svh"
  `include "tb_axi_mem.svh"
  `include "tb_axil.svh"
  `include "tb_slot.svh"
  `include "tb_gen.svh"
  `include "tb_iq.svh"
  `include "tb_mon.svh"
  `include "tb_model.svh"
  `include "tb_solve.svh"
  `include "tb_dft.svh"
  `include "tb_chain.svh"
  `include "tb_meas.svh"
  `include "tb_est.svh"
  `include "tb_report.svh"
  `include "tb_env.svh"
  `include "tb_suite.svh"
  `include "tb_suite_est.svh"
  `include "tb_suite_dft.svh"
  `include "tb_suite_corner.svh"
  `include "tb_suite_release.svh"
endpackage
