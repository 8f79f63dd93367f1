# ============================================================================
# epc_topn_count.sby : top-n population count proofs and cover
# ============================================================================

[tasks]
width8
width13
width128
cover13

[options]
width8: mode prove
width13: mode prove
width128: mode prove
cover13: mode cover
cover13: depth 1

[engines]
width8: abc pdr
width13: abc pdr
width128: abc pdr
cover13: smtbmc yices

[script]
width8: read_slang -G WIDTH=8 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
width13: read_slang -G WIDTH=13 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
width128: read_slang -G WIDTH=128 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
cover13: read_slang -G WIDTH=13 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
prep -top epc_topn_count_formal

[files]
../../rtl/topn/epc_topn_count.v
../../rtl/topn/epc_topn_prefix.v
epc_topn_count_formal.sv
