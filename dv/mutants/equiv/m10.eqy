# ============================================================================
# m10.eqy : reset value of the APB write bits
# ============================================================================
# The write bits are read only under the write enable, which needs PREADY and
# the registered write flag together, and those are set only in the cycle
# that loads the bits. That holds across the APB and setup state, so the bits
# are no match point and the two units are proved as one partition. The bank
# and commit units are the same in both designs and are left as black boxes.
# The SAT strategy is used, because the sby strategy's X propagation lets
# induction start with an X on PREADY, which no reset leaves, and there a
# write strobe built from it is X in one design and a known zero in the other.

[gold]
read_slang -I gold/rtl/include gold/rtl/cfg/epc_cfg_apb.v gold/rtl/cfg/epc_cfg_setup.v gold/rtl/cfg/epc_cfg_bank.v gold/rtl/cfg/epc_cfg_commit.v gold/rtl/cfg/epc_cfg.v --blackboxed-module epc_cfg_bank --blackboxed-module epc_cfg_commit --top epc_cfg
prep -top epc_cfg

[gate]
read_slang -I gate/rtl/include gate/rtl/cfg/epc_cfg_apb.v gate/rtl/cfg/epc_cfg_setup.v gate/rtl/cfg/epc_cfg_bank.v gate/rtl/cfg/epc_cfg_commit.v gate/rtl/cfg/epc_cfg.v --blackboxed-module epc_cfg_bank --blackboxed-module epc_cfg_commit --top epc_cfg
prep -top epc_cfg

[match epc_cfg]
gold-nomatch *cfg_wr_bits*
gate-nomatch *cfg_wr_bits*

[collect *]
group *

[strategy sat]
use sat
depth 4
