// ============================================================================
// checkers.vlt : Verilator lint waivers for the checker build
// ============================================================================

`verilator_config

// Synchronized reset
// The bound checkers read rst_n in disable iff, which Verilator counts as a
// synchronous use of a net that the design only uses as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/common/epc_reset_sync.v" -match "*"
