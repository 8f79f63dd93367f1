// ============================================================================
// epc_top.f : full design sources
// ============================================================================
+incdir+rtl/include
-f rtl/common/common.f
-f rtl/cfg/cfg.f
-f rtl/rx/rx.f
-f rtl/align/align.f
-f rtl/cluster/cluster.f
-f rtl/pid/pid.f
-f rtl/topn/topn.f
-f rtl/hcal/hcal.f
-f rtl/out/out.f
-f rtl/spy/spy.f
rtl/epc_top.v
