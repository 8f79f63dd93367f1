# ============================================================================
# epc_bx_timer.sby : BX timer timeline proof
# ============================================================================

[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -I . epc_bx_timer.v epc_bx_timer_formal.sv --top epc_bx_timer_formal
prep -top epc_bx_timer_formal

[files]
../../rtl/align/epc_bx_timer.v
../../rtl/include/epc_defs.vh
../../rtl/include/epc_regs.vh
epc_bx_timer_formal.sv
