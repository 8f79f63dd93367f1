# ============================================================================
# monitor.mk : occupancy monitor partition
# ============================================================================
export DESIGN_NAME   = epc_monitor
export VERILOG_FILES = $(REPO_HOME)/rtl/spy/epc_monitor.v \
                       $(REPO_HOME)/rtl/spy/epc_monitor_popcount.v
PNR_MACROS           =
PNR_MEMORY_GB        = 4
PNR_DIE_SIDE         = 70
