// ============================================================================
// sim.f : neutral-pion tag testbench sources
// ============================================================================
+incdir+rtl/include
rtl/pid/epc_pi0.v
dv/sva/epc_pi0_checker.sv
--top-module epc_pi0
