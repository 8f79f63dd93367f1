# ============================================================================
# out_framer.mk : output framer partition
# ============================================================================
export DESIGN_NAME   = epc_out_framer
export VERILOG_FILES = $(REPO_HOME)/rtl/out/epc_out_framer.v \
                       $(REPO_HOME)/rtl/common/epc_crc16_d32.v
PNR_MACROS           =
PNR_MEMORY_GB        = 8
PNR_DIE_SIDE         = 110

# the HCAL combiner adds ECAL energy to the maxima after its flops
PNR_UNREGISTERED_IN  = res_max_payload_i* 1500 \
                       res_degraded_i     1500
