# ============================================================================
# hcal_comb.mk : HCAL combiner partition with its four LUT SRAMs
# ============================================================================
export DESIGN_NAME   = epc_hcal_comb
export VERILOG_FILES = $(REPO_HOME)/rtl/hcal/epc_hcal_comb.v \
                       $(REPO_HOME)/rtl/hcal/epc_hcal_lut.v \
                       $(REPO_HOME)/rtl/common/epc_ram_1rw.v
PNR_MACROS           = fakeram7_256x34
PNR_MEMORY_GB        = 8
PNR_DIE_SIDE         = 95

PNR_UNREGISTERED_IN  = pid_max_payload_i* 1000 \
                       cfg_ext_req_i      600  \
                       cfg_ext_wr_allow_i 1000
PNR_UNREGISTERED_OUT = hcb_max_payload_o* 1000 \
                       hcb_degraded_o     1000 \
                       hcb_ext_ready_o    1100 \
                       hcb_ext_rdata_o*   1100
