# ============================================================================
# maxfind.mk : maximum finder partition
# ============================================================================
export DESIGN_NAME   = epc_maxfind
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_maxfind.v
PNR_MACROS           =
PNR_MEMORY_GB        = 8
# The winner's raw sum and differences bring the pins to 3,155, which a
# 60 um die cannot place, so the die gives about 0.13 um of edge per pin.
PNR_DIE_SIDE         = 100
