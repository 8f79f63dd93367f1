// ============================================================================
// pid.f : maximum finder and particle ID sources
// ============================================================================
rtl/pid/epc_maxfind.v
rtl/pid/epc_cog.v
rtl/pid/epc_pi0.v
rtl/pid/epc_pid.v
