# ============================================================================
# pid.mk : particle ID partition
# ============================================================================
export DESIGN_NAME   = epc_pid
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_pid.v
PNR_MACROS           =
