# ============================================================================
# pid.mk : particle ID partition
# ============================================================================
export DESIGN_NAME   = epc_pid
export VERILOG_FILES = $(REPO_HOME)/rtl/pid/epc_pid.v
PNR_MACROS           =
PNR_MEMORY_GB        = 11

# The die is sized for the pins (3,410, and 3,457 with the pair outputs and
# tag input of the neutral-pion unit), not for the cells. A 90 um die left
# about 0.1 um of edge per pin, the IO placer's minimum, and the first pass
# of detailed routing ended with 6,349 violations. In a 215 um die (0.25 um
# per pin) detailed routing passed 15 GB at a fifth of its first pass. 120
# um gives 0.14 um per pin, more than the 135 um tower die, which routes
# clean at 0.1 um per pin. Grouping does not help, because the widest bus
# (cfg_pid_lut_i, 1,536 bits) comes from the configuration partition, which
# has 8,701 pins of its own.
PNR_DIE_SIDE         = 120

# main_first_i is decoded in epc_top, pid_max_payload_o is masked after its
# flops and goes on through the HCAL combiner
PNR_UNREGISTERED_IN  = main_first_i 600
PNR_UNREGISTERED_OUT = pid_max_payload_o* 1500
