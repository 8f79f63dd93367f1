# ============================================================================
# cluster.mk : cluster former partition at reduced size
# ============================================================================
# The full cluster former (16 columns, about 59,000 cells) does not fit the
# layout machine, so the partition is laid out with 8 columns.
export DESIGN_NAME        = epc_cluster
export VERILOG_FILES      = $(REPO_HOME)/rtl/cluster/epc_cluster.v
export VERILOG_TOP_PARAMS = NUM_COLS 8
PNR_MACROS                =
PNR_MEMORY_GB             = 17
