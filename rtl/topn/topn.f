// ============================================================================
// topn.f : top-n selector sources
// ============================================================================
rtl/topn/epc_topn_count.v
rtl/topn/epc_topn_prefix.v
rtl/topn/epc_topn_stage.v
rtl/topn/epc_topn_slot.v
rtl/topn/epc_topn.v
