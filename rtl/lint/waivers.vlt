// ============================================================================
// waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Shared include files
// Every module includes the full sets of widths and register offsets and
// uses only a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/epc_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/include/epc_regs.vh" -match "*"
