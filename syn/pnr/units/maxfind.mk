# ============================================================================
# maxfind.mk : maximum finder partition
# ============================================================================
export DESIGN_NAME   = epc_maxfind
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_maxfind.v
PNR_MACROS           =
PNR_DIE_SIDE         = 60
