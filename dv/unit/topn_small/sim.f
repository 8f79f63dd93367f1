// ============================================================================
// sim.f : top-n selector testbench sources at four sources
// ============================================================================
+incdir+rtl/include
-f rtl/topn/topn.f
dv/sva/epc_topn_checker.sv
dv/sva/epc_topn_count_checker.sv
dv/sva/epc_topn_prefix_checker.sv
dv/unit/topn_small/epc_topn_small.v
--top-module epc_topn_small
