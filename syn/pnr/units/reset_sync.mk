# ============================================================================
# reset_sync.mk : reset synchronizer partition
# ============================================================================
# epc_top takes one copy of the released reset per unit and per receiver.
export DESIGN_NAME        = epc_reset_sync
export VERILOG_FILES      = $(REPO_HOME)/rtl/common/epc_reset_sync.v
export VERILOG_TOP_PARAMS = COPIES 39
PNR_MACROS                =
PNR_MEMORY_GB             = 1
PNR_DIE_SIDE              = 30
