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

# Hold is repaired to 5 ps above zero, because the routed parasitics took a
# header flop-to-flop path at BC 2.4 ps under zero where repair on the
# estimated ones had left it 3.3 ps above.
export HOLD_SLACK_MARGIN  = 5
