// ============================================================================
// cluster.f : tower image and cluster former sources
// ============================================================================
rtl/cluster/epc_tower.v
rtl/cluster/epc_cluster.v
