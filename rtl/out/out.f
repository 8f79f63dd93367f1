// ============================================================================
// out.f : output framer sources
// ============================================================================
rtl/out/epc_out_framer.v
