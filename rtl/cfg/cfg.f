// ============================================================================
// cfg.f : configuration and commit controller sources
// ============================================================================
rtl/cfg/epc_cfg_apb.v
rtl/cfg/epc_cfg_setup.v
rtl/cfg/epc_cfg_bank.v
rtl/cfg/epc_cfg_commit.v
rtl/cfg/epc_cfg.v
