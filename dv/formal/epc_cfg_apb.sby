# ============================================================================
# epc_cfg_apb.sby : APB slave handshake and error proof and cover
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . epc_cfg_apb.v epc_cfg_apb_formal.sv --top epc_cfg_apb_formal
prep -top epc_cfg_apb_formal

[files]
../../rtl/cfg/epc_cfg_apb.v
../../rtl/include/epc_defs.vh
../../rtl/include/epc_regs.vh
epc_cfg_apb_formal.sv
