# ============================================================================
# topn.mk : top-n selector partition at reduced size
# ============================================================================
# The full selector (16 sources, about 119,000 cells) does not fit the
# layout machine, so the partition is laid out with fewer sources.
export DESIGN_NAME        = epc_topn
export VERILOG_FILES      = $(REPO_HOME)/rtl/topn/epc_topn.v \
                            $(REPO_HOME)/rtl/topn/epc_topn_slot.v \
                            $(REPO_HOME)/rtl/topn/epc_topn_stage.v \
                            $(REPO_HOME)/rtl/topn/epc_topn_count.v \
                            $(REPO_HOME)/rtl/topn/epc_topn_prefix.v
export VERILOG_TOP_PARAMS = NUM_SOURCES 4
PNR_MACROS                =
PNR_MEMORY_GB             = 20

# Hold is repaired to 20 ps above zero, as in the spy. The routed parasitics
# took header flop-to-flop paths at BC 2.4 ps under zero with no margin and
# 0.9 ps under zero with a margin of 5 ps.
export HOLD_SLACK_MARGIN  = 20
