# ============================================================================
# m17.eqy : reset value of the selector input index
# ============================================================================
# The input index and the block mask decoded from it are read only with the
# stage valid, which is low out of reset, so none of them is a match point.
# The threshold slots are the same in both designs and are left as black
# boxes.

[gold]
read_slang -I gold/rtl/include gold/rtl/topn/epc_topn_count.v gold/rtl/topn/epc_topn_prefix.v gold/rtl/topn/epc_topn_stage.v gold/rtl/topn/epc_topn_slot.v gold/rtl/topn/epc_topn.v --blackboxed-module epc_topn_slot --top epc_topn
prep -top epc_topn

[gate]
read_slang -I gate/rtl/include gate/rtl/topn/epc_topn_count.v gate/rtl/topn/epc_topn_prefix.v gate/rtl/topn/epc_topn_stage.v gate/rtl/topn/epc_topn_slot.v gate/rtl/topn/epc_topn.v --blackboxed-module epc_topn_slot --top epc_topn
prep -top epc_topn

[match epc_topn]
gold-nomatch sel_idx_s1,sel_valid_s1,sel_block_mask_s1
gate-nomatch sel_idx_s1,sel_valid_s1,sel_block_mask_s1

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 3
engine smtbmc yices
