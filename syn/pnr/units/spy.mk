# ============================================================================
# spy.mk : spy and injection partition with its SRAMs
# ============================================================================
export DESIGN_NAME   = epc_spy
export VERILOG_FILES = $(REPO_HOME)/rtl/spy/epc_spy.v \
                       $(REPO_HOME)/rtl/spy/epc_spy_play.v \
                       $(REPO_HOME)/rtl/common/epc_crc16_d32.v \
                       $(REPO_HOME)/rtl/common/epc_ram_1rw.v
PNR_MACROS           = fakeram7_256x256 fakeram_256x128
PNR_MEMORY_GB        = 18
# The four SRAMs take 9,783 um2 of the 14,549 um2 the partition needs. A
# 145 um die put it at 73 % and its global route stalled on congestion, so
# the die is sized for about 50 %.
PNR_DIE_SIDE         = 175
# The register bus and monitor pins are kept together (spy_pins.tcl), so
# the window decode stays short.
export PRE_IO_PLACEMENT_TCL = $(PNR_HOME)/units/spy_pins.tcl

PNR_UNREGISTERED_IN  = spy_req_i          600
PNR_UNREGISTERED_OUT = spy_ready_o        1100 \
                       spy_rdata_o*       1100 \
                       spy_err_o          1100

# The first layout missed setup by 13.5 ps at WC on the read path and hold by
# 7.0 ps at BC on an output-lane SRAM write pin, where repair before routing had
# closed both, so repair keeps a margin for the routed wires.
export SETUP_SLACK_MARGIN = 30
export HOLD_SLACK_MARGIN  = 20
