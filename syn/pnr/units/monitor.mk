# ============================================================================
# monitor.mk : occupancy monitor partition
# ============================================================================
export DESIGN_NAME   = epc_monitor
export VERILOG_FILES = $(REPO_HOME)/rtl/spy/epc_monitor.v \
                       $(REPO_HOME)/rtl/spy/epc_monitor_popcount.v
PNR_MACROS           =
PNR_DIE_SIDE         = 70

# snapshot and clear are decoded from the register bus inside the spy
PNR_UNREGISTERED_IN  = mon_snapshot_i 1250 \
                       mon_clear_i    1250
