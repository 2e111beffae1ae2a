`verilator_config

// Assertions name rst_n in "disable iff", which Verilator counts as a
// synchronous use of the asynchronous reset. No logic samples it that way.
lint_off -rule SYNCASYNCNET
