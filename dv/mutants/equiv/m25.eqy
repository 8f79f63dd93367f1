# ============================================================================
# m25.eqy : reset value of the monitor block index
# ============================================================================
# The block index is read only with its stage valid, which is low out of
# reset, so the index and valid flops of both stages, and the block selects
# decoded from them, are no match points.

[gold]
read_slang -I gold/rtl/include gold/rtl/spy/epc_monitor.v gold/rtl/spy/epc_monitor_popcount.v --top epc_monitor
prep -top epc_monitor
flatten

[gate]
read_slang -I gate/rtl/include gate/rtl/spy/epc_monitor.v gate/rtl/spy/epc_monitor_popcount.v --top epc_monitor
prep -top epc_monitor
flatten

[match epc_monitor]
gold-nomatch mon_idx_s1,mon_idx_s2,mon_valid_s1,mon_valid_s2,mon_first,*mine
gate-nomatch mon_idx_s1,mon_idx_s2,mon_valid_s1,mon_valid_s2,mon_first,*mine

[collect *]
join *

[strategy sby]
use sby
depth 3
engine smtbmc yices
