# ============================================================================
# cog.mk : position refinement partition
# ============================================================================
export DESIGN_NAME   = epc_cog
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_cog.v
PNR_MACROS           =
PNR_MEMORY_GB        = 2
PNR_DIE_SIDE         = 45
