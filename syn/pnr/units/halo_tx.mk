# ============================================================================
# halo_tx.mk : halo transmitter partition
# ============================================================================
export DESIGN_NAME   = epc_halo_tx
export VERILOG_FILES = $(REPO_HOME)/rtl/align/epc_halo_tx.v
PNR_MACROS           =
PNR_MEMORY_GB        = 4
PNR_DIE_SIDE         = 75
