// ============================================================================
// sim.f : top-n selector testbench sources
// ============================================================================
+incdir+rtl/include
-f rtl/topn/topn.f
dv/sva/epc_topn_checker.sv
dv/sva/epc_topn_count_checker.sv
dv/sva/epc_topn_prefix_checker.sv
--top-module epc_topn
