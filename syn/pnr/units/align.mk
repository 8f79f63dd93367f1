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
PNR_MEMORY_GB        = 22
# With the write register in front of the register files, hold repair at
# 165 um (60 % utilization) fixed every path with 7,784 buffers, and detailed
# placement then failed on 620 cells. At 190 um the power grid could not
# repair the channels that macro placement left, so the die is 180 um.
PNR_DIE_SIDE         = 180

# At 180 um the macro placer stacks tag register files against the core edge,
# and three input buffers found no site within the default reach of detailed
# placement, so the reach is widened to 60 um.
export DETAIL_PLACEMENT_ARGS = -max_displacement {60 60}

# Hold repair gets a larger buffer budget (align_repair.tcl).
export PRE_CTS_TCL          = $(PNR_HOME)/units/align_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/units/align_repair.tcl

# Hold is repaired to 5 ps above zero at both corners, because the routed
# parasitics took the register files' write paths 3.4 ps under zero at WC
# where repair on the estimated ones had left them just above it. A margin of
# 15 ps doubled the hold buffers to 7,271 and the 12-lane layout then failed
# global routing on 37 congested edges.
export HOLD_SLACK_MARGIN    = 5

# A reduced layout sets the lane count on the command line, for example
# ALIGN_LANES=12, which keeps two register files per lane. At 12 lanes the
# register files and logic take half the area, so the die side is 136 um,
# where 130 um left global routing 37 edges short with the hold margin.
ALIGN_LANES              ?= 24
export VERILOG_TOP_PARAMS = LANES $(ALIGN_LANES)
ifeq ($(strip $(ALIGN_LANES)),12)
PNR_DIE_SIDE         = 136
PNR_MEMORY_GB        = 13
endif

# Two register files within 30 um per clock leaf brought their clock closer
# to the flops' than the default of four per leaf. A cluster size of one
# crashed the tree builder.
export CTS_ARGS      = -sink_clustering_enable -repair_clock_nets \
                       -macro_clustering_size 2 \
                       -macro_clustering_max_diameter 30

# The payload write port ends at the aligner's write register.
PNR_UNREGISTERED_IN  = cfg_cnt_clear_i*      1250 \
                       cfg_failover_clear_i  1250 \
                       rx_buf_we_i*          1750 \
                       rx_buf_waddr_i*       1000 \
                       rx_buf_wdata_i*       1000
