// ============================================================================
// sim.f : top-n selector testbench sources
// ============================================================================
+incdir+rtl/include
-f rtl/topn/topn.f
dv/sva/epc_topn_checker.sv
--top-module epc_topn
