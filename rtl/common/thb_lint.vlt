`verilator_config

// The assertion macros read rst_ni in disable iff, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously. No logic
// samples rst_ni synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package declares constants for every unit, including units not built yet
// and the testbench.
lint_off -rule UNUSEDPARAM -file "*/thb_pkg.sv"

// Ports of units not built yet (write packer, update engine, GC, scrub, flash
// command unit) are left open or unread at the top level.
lint_off -rule PINCONNECTEMPTY -file "*/thb_top.sv"
lint_off -rule UNUSEDSIGNAL -file "*/thb_top.sv" -match "*flash_c*"
lint_off -rule UNUSEDSIGNAL -file "*/thb_top.sv" -match "*cache_req_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/thb_top.sv" -match "*cache_rsp_valid*"
