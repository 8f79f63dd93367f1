# ============================================================================
# cfg.mk : configuration partition
# ============================================================================
export DESIGN_NAME   = epc_cfg
export VERILOG_FILES = $(REPO_HOME)/rtl/cfg/epc_cfg.v \
                       $(REPO_HOME)/rtl/cfg/epc_cfg_apb.v \
                       $(REPO_HOME)/rtl/cfg/epc_cfg_setup.v \
                       $(REPO_HOME)/rtl/cfg/epc_cfg_bank.v \
                       $(REPO_HOME)/rtl/cfg/epc_cfg_commit.v
PNR_MACROS           =
PNR_MEMORY_GB        = 21
# The 8,701 pins are placed on two layers each way, which halves the edge
# they need, so the die can be 150 um. A 225 um die for one layer each way
# would be twice the area, and the 215 um particle ID die ran the router past
# 15 GB.
PNR_DIE_SIDE         = 150
export IO_PLACER_H   = M4 M6
export IO_PLACER_V   = M5 M7

PNR_UNREGISTERED_IN  = ext_ready_i           1500 \
                       ext_rdata_i*          1500 \
                       ext_err_i             1500
PNR_UNREGISTERED_OUT = cfg_setup_moved_o     1250 \
                       cfg_force_hunt_o*     1250 \
                       cfg_cnt_clear_o*      1250 \
                       cfg_failover_clear_o  1250 \
                       apb_pslverr_o         1250 \
                       cfg_ext_wr_allow_o    1500
