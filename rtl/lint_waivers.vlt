// =============================================================================
// lint_waivers.vlt
// Lint waivers for Verilator, each with its reason
// =============================================================================

`verilator_config

// The synchronized reset drives asynchronous resets and is also read as data:
// bound checkers sample it in disable iff, and hep_fifo gates push readiness
// with it so that no push lands during reset. Verilator reports the net under
// the unit's port name rst_n, or at the synchronizer's flops in a full build.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'"
lint_off -rule SYNCASYNCNET -file "*/hep_reset_sync.sv"
