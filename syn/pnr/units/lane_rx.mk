# ============================================================================
# lane_rx.mk : one lane receiver
# ============================================================================
export DESIGN_NAME   = epc_lane_rx
export VERILOG_FILES = $(REPO_HOME)/rtl/rx/epc_lane_rx.v \
                       $(REPO_HOME)/rtl/rx/epc_rx_counter.v \
                       $(REPO_HOME)/rtl/common/epc_crc16_d32.v
PNR_MACROS           =
PNR_MEMORY_GB        = 2

PNR_UNREGISTERED_IN  = cfg_force_hunt_i  1250 \
                       cfg_flush_i       1250 \
                       cfg_cnt_clear_i*  1250
PNR_UNREGISTERED_OUT = rx_buf_we_o       750  \
                       rx_buf_waddr_o*   1500 \
                       rx_buf_wdata_o*   1500
