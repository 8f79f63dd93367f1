# ============================================================================
# m38.eqy : reset value of the maximum finder group index
# ============================================================================
# The group index is read only with the stage valid, which is low until a
# stream word has loaded both, so neither is a match point.

[gold]
read_slang -I gold/rtl/include gold/rtl/pid/epc_maxfind.v --top epc_maxfind
prep -top epc_maxfind

[gate]
read_slang -I gate/rtl/include gate/rtl/pid/epc_maxfind.v --top epc_maxfind
prep -top epc_maxfind

[match epc_maxfind]
gold-nomatch mxf_group_s1,mxf_valid_s1
gate-nomatch mxf_group_s1,mxf_valid_s1

[collect *]
join *

[strategy sby]
use sby
depth 3
engine smtbmc yices
