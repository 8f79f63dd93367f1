# ============================================================================
# m50.eqy : reset value of the particle ID pair number for the pion unit
# ============================================================================
# The pair number goes only to the pion unit, which reads it only with the
# pair valid, and the valid is set only in the cycle after the number is
# loaded. The number and its valid are therefore no match points, and the
# registers of the pion unit are proved by induction. Every unit apart from
# these two is the same in both designs and is left as a black box.

[gold]
read_slang -I gold/rtl/include gold/rtl/common/epc_reset_sync.v gold/rtl/common/epc_crc16_d32.v gold/rtl/common/epc_ram_1r1w.v gold/rtl/common/epc_ram_1rw.v gold/rtl/cfg/epc_cfg_apb.v gold/rtl/cfg/epc_cfg_setup.v gold/rtl/cfg/epc_cfg_bank.v gold/rtl/cfg/epc_cfg_commit.v gold/rtl/cfg/epc_cfg.v gold/rtl/rx/epc_rx_counter.v gold/rtl/rx/epc_lane_rx.v gold/rtl/align/epc_bx_timer.v gold/rtl/align/epc_align_xbar.v gold/rtl/align/epc_align_failover.v gold/rtl/align/epc_align.v gold/rtl/align/epc_halo_tx.v gold/rtl/cluster/epc_tower.v gold/rtl/cluster/epc_cluster.v gold/rtl/pid/epc_maxfind.v gold/rtl/pid/epc_cog.v gold/rtl/pid/epc_pi0.v gold/rtl/pid/epc_pid.v gold/rtl/topn/epc_topn_count.v gold/rtl/topn/epc_topn_prefix.v gold/rtl/topn/epc_topn_stage.v gold/rtl/topn/epc_topn_slot.v gold/rtl/topn/epc_topn.v gold/rtl/hcal/epc_hcal_lut.v gold/rtl/hcal/epc_hcal_comb.v gold/rtl/out/epc_out_framer.v gold/rtl/spy/epc_spy_play.v gold/rtl/spy/epc_spy.v gold/rtl/spy/epc_monitor_popcount.v gold/rtl/spy/epc_monitor.v gold/rtl/epc_top.v --blackboxed-module epc_reset_sync --blackboxed-module epc_crc16_d32 --blackboxed-module epc_ram_1r1w --blackboxed-module epc_ram_1rw --blackboxed-module epc_cfg_apb --blackboxed-module epc_cfg_setup --blackboxed-module epc_cfg_bank --blackboxed-module epc_cfg_commit --blackboxed-module epc_cfg --blackboxed-module epc_rx_counter --blackboxed-module epc_lane_rx --blackboxed-module epc_bx_timer --blackboxed-module epc_align_xbar --blackboxed-module epc_align_failover --blackboxed-module epc_align --blackboxed-module epc_halo_tx --blackboxed-module epc_tower --blackboxed-module epc_cluster --blackboxed-module epc_maxfind --blackboxed-module epc_cog --blackboxed-module epc_topn_count --blackboxed-module epc_topn_prefix --blackboxed-module epc_topn_stage --blackboxed-module epc_topn_slot --blackboxed-module epc_topn --blackboxed-module epc_hcal_lut --blackboxed-module epc_hcal_comb --blackboxed-module epc_out_framer --blackboxed-module epc_spy_play --blackboxed-module epc_spy --blackboxed-module epc_monitor_popcount --blackboxed-module epc_monitor --top epc_top
prep -top epc_top

[gate]
read_slang -I gate/rtl/include gate/rtl/common/epc_reset_sync.v gate/rtl/common/epc_crc16_d32.v gate/rtl/common/epc_ram_1r1w.v gate/rtl/common/epc_ram_1rw.v gate/rtl/cfg/epc_cfg_apb.v gate/rtl/cfg/epc_cfg_setup.v gate/rtl/cfg/epc_cfg_bank.v gate/rtl/cfg/epc_cfg_commit.v gate/rtl/cfg/epc_cfg.v gate/rtl/rx/epc_rx_counter.v gate/rtl/rx/epc_lane_rx.v gate/rtl/align/epc_bx_timer.v gate/rtl/align/epc_align_xbar.v gate/rtl/align/epc_align_failover.v gate/rtl/align/epc_align.v gate/rtl/align/epc_halo_tx.v gate/rtl/cluster/epc_tower.v gate/rtl/cluster/epc_cluster.v gate/rtl/pid/epc_maxfind.v gate/rtl/pid/epc_cog.v gate/rtl/pid/epc_pi0.v gate/rtl/pid/epc_pid.v gate/rtl/topn/epc_topn_count.v gate/rtl/topn/epc_topn_prefix.v gate/rtl/topn/epc_topn_stage.v gate/rtl/topn/epc_topn_slot.v gate/rtl/topn/epc_topn.v gate/rtl/hcal/epc_hcal_lut.v gate/rtl/hcal/epc_hcal_comb.v gate/rtl/out/epc_out_framer.v gate/rtl/spy/epc_spy_play.v gate/rtl/spy/epc_spy.v gate/rtl/spy/epc_monitor_popcount.v gate/rtl/spy/epc_monitor.v gate/rtl/epc_top.v --blackboxed-module epc_reset_sync --blackboxed-module epc_crc16_d32 --blackboxed-module epc_ram_1r1w --blackboxed-module epc_ram_1rw --blackboxed-module epc_cfg_apb --blackboxed-module epc_cfg_setup --blackboxed-module epc_cfg_bank --blackboxed-module epc_cfg_commit --blackboxed-module epc_cfg --blackboxed-module epc_rx_counter --blackboxed-module epc_lane_rx --blackboxed-module epc_bx_timer --blackboxed-module epc_align_xbar --blackboxed-module epc_align_failover --blackboxed-module epc_align --blackboxed-module epc_halo_tx --blackboxed-module epc_tower --blackboxed-module epc_cluster --blackboxed-module epc_maxfind --blackboxed-module epc_cog --blackboxed-module epc_topn_count --blackboxed-module epc_topn_prefix --blackboxed-module epc_topn_stage --blackboxed-module epc_topn_slot --blackboxed-module epc_topn --blackboxed-module epc_hcal_lut --blackboxed-module epc_hcal_comb --blackboxed-module epc_out_framer --blackboxed-module epc_spy_play --blackboxed-module epc_spy --blackboxed-module epc_monitor_popcount --blackboxed-module epc_monitor --top epc_top
prep -top epc_top

[match epc_top]
gold-nomatch pid_pair,pid_pair_valid,u_pid.pid_pair_o,u_pid.pid_pair_valid_o,u_pi0.pid_pair_i,u_pi0.pid_pair_valid_i,u_pi0.pi0_*_s0
gate-nomatch pid_pair,pid_pair_valid,u_pid.pid_pair_o,u_pid.pid_pair_valid_o,u_pi0.pid_pair_i,u_pi0.pid_pair_valid_i,u_pi0.pi0_*_s0

[collect *]
join *

[strategy sby]
use sby
depth 3
engine smtbmc yices
