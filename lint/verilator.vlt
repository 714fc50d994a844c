`verilator_config

// The package serves every configuration, the testbenches and the proofs, so
// a single build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hem_pkg.sv"

// Package functions take the whole configuration or node and read only the
// fields that they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hem_pkg.sv" -match "*function variable*"

// The reduced lint top leaves the pins of the engine open. Only the
// elaboration at the reduced size is checked through it, and the full-size
// build checks the pins.
lint_off -rule PINMISSING -file "*lint/hem_top_reduced.sv"
