# ============================================================================
# align.mk : aligner partition with 48 register files
# ============================================================================
export DESIGN_NAME   = epc_align
export VERILOG_FILES = $(REPO_HOME)/rtl/align/epc_align.v \
                       $(REPO_HOME)/rtl/align/epc_align_xbar.v \
                       $(REPO_HOME)/rtl/align/epc_align_failover.v \
                       $(REPO_HOME)/rtl/rx/epc_rx_counter.v \
                       $(REPO_HOME)/rtl/common/epc_ram_1r1w.v
PNR_MACROS           = fakeregfile_128x64 fakeregfile_32x46
PNR_DIE_SIDE         = 165

# The register files' clock arrives well after the flops' clock, so hold
# repair on their write pins runs into the flow's buffer limit in clock tree
# synthesis. Smaller macro clusters (two within 30 um) reduce the violations
# but do not clear them. A cluster size of one crashed the tree builder.
export CTS_ARGS      = -sink_clustering_enable -repair_clock_nets \
                       -macro_clustering_size 2 \
                       -macro_clustering_max_diameter 30

PNR_UNREGISTERED_IN  = cfg_cnt_clear_i*      1250 \
                       cfg_failover_clear_i  1250 \
                       rx_buf_we_i*          1750 \
                       rx_buf_waddr_i*       1000 \
                       rx_buf_wdata_i*       1000
