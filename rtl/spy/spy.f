// ============================================================================
// spy.f : spy, inject and monitor sources
// ============================================================================
rtl/spy/epc_spy_play.v
rtl/spy/epc_spy.v
rtl/spy/epc_monitor_popcount.v
rtl/spy/epc_monitor.v
