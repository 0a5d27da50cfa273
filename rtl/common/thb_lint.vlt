`verilator_config

// The assertion macros read rst_ni in disable iff, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously. No logic
// samples rst_ni synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
