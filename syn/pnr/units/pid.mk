# ============================================================================
# pid.mk : particle ID partition
# ============================================================================
export DESIGN_NAME   = epc_pid
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_pid.v
PNR_MACROS           =
PNR_DIE_SIDE         = 90

# main_first_i is decoded in epc_top, pid_max_payload_o is masked after its
# flops and goes on through the HCAL combiner
PNR_UNREGISTERED_IN  = main_first_i 600
PNR_UNREGISTERED_OUT = pid_max_payload_o* 1500
