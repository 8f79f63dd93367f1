// ============================================================================
// align.f : BX timer, aligner and halo transmitter sources
// ============================================================================
rtl/align/epc_bx_timer.v
rtl/align/epc_align_xbar.v
rtl/align/epc_align_failover.v
rtl/align/epc_align.v
rtl/align/epc_halo_tx.v
