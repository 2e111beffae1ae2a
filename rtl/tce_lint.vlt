`verilator_config

// Assertions name rst_n in "disable iff", which Verilator counts as a
// synchronous use of the asynchronous reset. No logic samples it that way.
lint_off -rule SYNCASYNCNET

// Packages hold constants for every unit and build, and no single build or
// unit uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/tce_*pkg.sv"

// Testbench processes use blocking assignments and initialized variables on
// purpose to sequence stimulus, and are never synthesized
lint_off -rule BLKSEQ -file "*dv/*"
lint_off -rule PROCASSINIT -file "*dv/*"

// Testbench files hold classes and packages named after their role rather than
// the file
lint_off -rule DECLFILENAME -file "*dv/*"
