# ============================================================================
# m20.eqy : greater or equal in the HCAL combiner maximum
# ============================================================================
# Both comparisons pick the larger of two ET values and agree when they are
# equal. The match LUT is the same in both designs and is left as a black box.

[gold]
read_slang -I gold/rtl/include gold/rtl/common/epc_ram_1rw.v gold/rtl/hcal/epc_hcal_lut.v gold/rtl/hcal/epc_hcal_comb.v --blackboxed-module epc_hcal_lut --top epc_hcal_comb
prep -top epc_hcal_comb

[gate]
read_slang -I gate/rtl/include gate/rtl/common/epc_ram_1rw.v gate/rtl/hcal/epc_hcal_lut.v gate/rtl/hcal/epc_hcal_comb.v --blackboxed-module epc_hcal_lut --top epc_hcal_comb
prep -top epc_hcal_comb

[collect *]
join *

[strategy sby]
use sby
depth 2
engine smtbmc yices
