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
# The buses between the pins and the 48 register files need more routing than
# a smaller die gives. Global routing left 1,249 edges overflowing at 180 um
# and 10 at 200 um, and none at 210 um. A 4 um halo keeps the channels between
# register files wide enough for the power grid.
PNR_DIE_SIDE         = 210
export MACRO_PLACE_HALO = 4 4

# Three input buffers next to register files stacked against the core edge
# once found no site within the default reach of detailed placement, so the
# reach is widened to 60 um.
export DETAIL_PLACEMENT_ARGS = -max_displacement {60 60}

# Hold is repaired to 20 ps above zero, as in the spy and the top-n selector.
# The routed clock tree reaches the payload write register later than the
# estimate that repair works on, which took input paths from rx_buf_wdata_i
# at WC under zero with a margin of 5 ps.
export HOLD_SLACK_MARGIN    = 20

# Hold repair gets a larger buffer budget (align_repair.tcl).
export PRE_CTS_TCL          = $(PNR_HOME)/units/align_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/units/align_repair.tcl

# A reduced layout sets the lane count on the command line, for example
# ALIGN_LANES=12, which keeps two register files per lane. At 12 lanes the
# register files and logic take half the area, so the die side is 136 um,
# where 130 um left global routing 37 edges short with the hold margin, and
# the macro halo stays at 2 um.
ALIGN_LANES              ?= 24
export VERILOG_TOP_PARAMS = LANES $(ALIGN_LANES)
ifeq ($(strip $(ALIGN_LANES)),12)
PNR_DIE_SIDE         = 136
PNR_MEMORY_GB        = 13
export MACRO_PLACE_HALO = 2 2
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
