# ============================================================================
# bx_timer.mk : crossing timer partition
# ============================================================================
export DESIGN_NAME   = epc_bx_timer
export VERILOG_FILES = $(REPO_HOME)/rtl/align/epc_bx_timer.v
PNR_MACROS           =
PNR_MEMORY_GB        = 3
PNR_DIE_SIDE         = 65

PNR_UNREGISTERED_IN  = cfg_setup_moved_i     1250
