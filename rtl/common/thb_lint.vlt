`verilator_config

// The assertion macros read rst_ni in disable iff, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously. No logic
// samples rst_ni synchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package declares constants for every unit, including units not built yet
// and the testbench.
lint_off -rule UNUSEDPARAM -file "*/thb_pkg.sv"


// The packer's idle output has no user at the top, where the checkpoint reads
// its quiet output instead; the packer's testbench uses it.
lint_off -rule PINCONNECTEMPTY -file "*/thb_top.sv" -match "*idle_o*"

// The background arbiter steers by the one-hot grant and needs no index.
lint_off -rule PINCONNECTEMPTY -file "*/thb_bg_arb.sv" -match "*grant_idx_o*"

// The reset synchronizer's last flop drives the block's asynchronous reset
// and is itself clocked, as every reset synchronizer is.
lint_off -rule SYNCASYNCNET -file "*/thb_reset_sync.sv" -match "*sync_q*"
