# ============================================================================
# epc_crc16.sby : CRC-16 word step proof and cover
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 1

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . epc_crc16_d32.v epc_ref_crc16.sv epc_crc16_formal.sv --top epc_crc16_formal
prep -top epc_crc16_formal

[files]
../../rtl/common/epc_crc16_d32.v
../../rtl/include/epc_defs.vh
../sva/epc_ref_crc16.sv
epc_crc16_formal.sv
