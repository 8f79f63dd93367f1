// ============================================================================
// sim.f : cluster former testbench sources at eight columns
// ============================================================================
+incdir+rtl/include
rtl/cluster/epc_cluster.v
dv/sva/epc_cluster_checker.sv
dv/unit/cluster_small/epc_cluster_small.v
--top-module epc_cluster_small
