# ============================================================================
# m18.eqy : reset value of the HCAL combiner stage 3 block
# ============================================================================
# The block is read only with the stage valid, which rises in the cycle after
# the block is loaded, so neither is a match point. The match LUT is the same
# in both designs and is left as a black box.

[gold]
read_slang -I gold/rtl/include gold/rtl/common/epc_ram_1rw.v gold/rtl/hcal/epc_hcal_lut.v gold/rtl/hcal/epc_hcal_comb.v --blackboxed-module epc_hcal_lut --top epc_hcal_comb
prep -top epc_hcal_comb

[gate]
read_slang -I gate/rtl/include gate/rtl/common/epc_ram_1rw.v gate/rtl/hcal/epc_hcal_lut.v gate/rtl/hcal/epc_hcal_comb.v --blackboxed-module epc_hcal_lut --top epc_hcal_comb
prep -top epc_hcal_comb

[match epc_hcal_comb]
gold-nomatch hcb_block_h3,hcb_valid_h3
gate-nomatch hcb_block_h3,hcb_valid_h3

[collect *]
join *

[strategy sby]
use sby
depth 3
engine smtbmc yices
