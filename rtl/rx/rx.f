// ============================================================================
// rx.f : lane receiver sources
// ============================================================================
rtl/rx/epc_rx_counter.v
rtl/rx/epc_lane_rx.v
