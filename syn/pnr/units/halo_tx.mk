# ============================================================================
# halo_tx.mk : halo transmitter partition
# ============================================================================
export DESIGN_NAME   = epc_halo_tx
export VERILOG_FILES = $(REPO_HOME)/rtl/align/epc_halo_tx.v
PNR_MACROS           =
PNR_DIE_SIDE         = 75

# Hold repair before routing cannot close the input-to-flop paths under the
# input hold budget (it stops at the flow's buffer limit), so it is switched
# off and the routed design's hold is reported as it stands.
export HOLD_SLACK_MARGIN = -1000
