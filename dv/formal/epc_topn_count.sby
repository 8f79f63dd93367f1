# ============================================================================
# epc_topn_count.sby : top-n population count proofs
# ============================================================================

[tasks]
width8
width13
width128

[options]
mode prove

[engines]
abc pdr

[script]
width8: read_slang -G WIDTH=8 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
width13: read_slang -G WIDTH=13 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
width128: read_slang -G WIDTH=128 epc_topn_count.v epc_topn_prefix.v epc_topn_count_formal.sv --top epc_topn_count_formal
prep -top epc_topn_count_formal

[files]
../../rtl/topn/epc_topn_count.v
../../rtl/topn/epc_topn_prefix.v
epc_topn_count_formal.sv
