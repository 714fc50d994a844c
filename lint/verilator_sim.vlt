`verilator_config

// Read only with the assertions in. Every module names its asynchronous reset
// in disable iff, which Verilator counts as a synchronous use of the reset. The
// build with SYNTHESIS defined has no assertions and still checks every other
// use of the reset.
lint_off -rule SYNCASYNCNET
