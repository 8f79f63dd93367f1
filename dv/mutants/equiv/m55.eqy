# ============================================================================
# m55.eqy : reset read address of the BX timer tag copies
# ============================================================================
# The left tag is read at offset 0, so the first arm of the constant always
# gives the left point's reset sequence and the down-tag arm is never taken.
# Both designs therefore elaborate to the same logic, and every register is a
# match point.

[gold]
read_slang -I gold/rtl/include gold/rtl/align/epc_bx_timer.v --top epc_bx_timer
prep -top epc_bx_timer
flatten

[gate]
read_slang -I gate/rtl/include gate/rtl/align/epc_bx_timer.v --top epc_bx_timer
prep -top epc_bx_timer
flatten

[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
