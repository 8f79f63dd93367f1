// ============================================================================
// hier.vlt : each chip verilated once as a hierarchy block
// ============================================================================

`verilator_config

// Without this, Verilator writes the code of each of the six epc_top
// instances on its own and the chain model takes ten times as long to build.
hier_block -module "epc_top"
