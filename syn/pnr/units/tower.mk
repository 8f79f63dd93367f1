# ============================================================================
# tower.mk : tower image partition
# ============================================================================
export DESIGN_NAME   = epc_tower
export VERILOG_FILES = $(REPO_HOME)/rtl/cluster/epc_tower.v
PNR_MACROS           =
PNR_MEMORY_GB        = 13
PNR_DIE_SIDE         = 135
