# ============================================================================
# pi0.mk : neutral-pion tag partition
# ============================================================================
export DESIGN_NAME   = epc_pi0
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_pi0.v
PNR_MACROS           =
PNR_MEMORY_GB        = 2
PNR_DIE_SIDE         = 45
