// ============================================================================
// sim.f : lane receiver testbench sources
// ============================================================================
+incdir+rtl/include
-f rtl/common/common.f
-f rtl/rx/rx.f
dv/sva/epc_lane_rx_checker.sv
dv/sva/epc_ref_crc16.sv
dv/sva/epc_crc16_checker.sv
dv/sva/epc_ref_lane_sync.sv
dv/sva/epc_lane_sync_checker.sv
--top-module epc_lane_rx
