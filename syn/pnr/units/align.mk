# ============================================================================
# align.mk : delay buffer, remap and release with its 48 register files
# ============================================================================
export DESIGN_NAME   = epc_align
export VERILOG_FILES = $(REPO_HOME)/rtl/align/epc_align.v \
                       $(REPO_HOME)/rtl/align/epc_align_xbar.v \
                       $(REPO_HOME)/rtl/align/epc_align_failover.v \
                       $(REPO_HOME)/rtl/rx/epc_rx_counter.v \
                       $(REPO_HOME)/rtl/common/epc_ram_1r1w.v
PNR_MACROS           = fakeregfile_128x64 fakeregfile_32x46
PNR_DIE_SIDE         = 165

# With the default clustering of four register files to a leaf buffer, the
# macro tree's sink wires averaged 279 um, its clock reached the register
# files about 155 ps after the flops, and hold repair on their write pins ran
# into the flow's buffer limit. Each register file gets a leaf of its own.
export CTS_ARGS      = -sink_clustering_enable -repair_clock_nets \
                       -macro_clustering_size 1

PNR_UNREGISTERED_IN  = cfg_cnt_clear_i*      1250 \
                       cfg_failover_clear_i  1250 \
                       rx_buf_we_i*          1750 \
                       rx_buf_waddr_i*       1000 \
                       rx_buf_wdata_i*       1000
