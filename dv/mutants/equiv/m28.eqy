# ============================================================================
# m28.eqy : global write decode widened to the first lane word
# ============================================================================
# The first lane word decodes to global word 0, the read-only ID register,
# which no global write case selects, so the wider decode changes nothing.

[gold]
read_slang -I gold/rtl/include gold/rtl/cfg/epc_cfg_setup.v --top epc_cfg_setup
prep -top epc_cfg_setup

[gate]
read_slang -I gate/rtl/include gate/rtl/cfg/epc_cfg_setup.v --top epc_cfg_setup
prep -top epc_cfg_setup

[match epc_cfg_setup]
gold-nomatch cfg_wr_global
gate-nomatch cfg_wr_global

[collect *]
join *

[strategy sby]
use sby
depth 2
engine smtbmc yices
