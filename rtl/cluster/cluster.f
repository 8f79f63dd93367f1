rtl/cluster/epc_tower.v
rtl/cluster/epc_cluster.v
