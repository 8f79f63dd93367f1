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
PNR_DIE_SIDE         = 225

PNR_UNREGISTERED_IN  = ext_ready_i           1500 \
                       ext_rdata_i*          1500 \
                       ext_err_i             1500
PNR_UNREGISTERED_OUT = cfg_setup_moved_o     1250 \
                       cfg_force_hunt_o*     1250 \
                       cfg_cnt_clear_o*      1250 \
                       cfg_failover_clear_o  1250 \
                       apb_pslverr_o         1250 \
                       cfg_ext_wr_allow_o    1500
