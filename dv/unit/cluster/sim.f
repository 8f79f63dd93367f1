// ============================================================================
// sim.f : cluster former and maximum finder testbench sources
// ============================================================================
+incdir+rtl/include
rtl/cluster/epc_cluster.v
rtl/pid/epc_maxfind.v
dv/sva/epc_cluster_checker.sv
dv/sva/epc_maxfind_checker.sv
dv/unit/cluster/epc_cluster_unit.v
--top-module epc_cluster_unit
