# ============================================================================
# epc_bx_timer.sby : BX timer timeline proof and cover
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . epc_bx_timer.v epc_bx_timer_formal.sv --top epc_bx_timer_formal
prep -top epc_bx_timer_formal

[files]
../../rtl/align/epc_bx_timer.v
../../rtl/include/epc_defs.vh
../../rtl/include/epc_regs.vh
epc_bx_timer_formal.sv
