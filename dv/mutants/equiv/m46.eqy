# ============================================================================
# m46.eqy : reset value of the held pair of the position refinement
# ============================================================================
# The held pair is read only while the held-block flag is set, which needs a
# pair strobe that loads it first. The flag, the held pair and the block
# numbers and valids of every stage are no match points, so that the block
# number is proved with its valid along the whole pipeline, which induction
# needs at a depth past it.

[gold]
read_slang -I gold/rtl/include gold/rtl/pid/epc_cog.v --top epc_cog
prep -top epc_cog
flatten

[gate]
read_slang -I gate/rtl/include gate/rtl/pid/epc_cog.v --top epc_cog
prep -top epc_cog
flatten

[match epc_cog]
gold-nomatch cog_odd_q,cog_odd_pair_q,cog_block_s*,cog_valid_s*
gate-nomatch cog_odd_q,cog_odd_pair_q,cog_block_s*,cog_valid_s*

[collect *]
join *

[strategy sby]
use sby
depth 8
engine smtbmc yices
