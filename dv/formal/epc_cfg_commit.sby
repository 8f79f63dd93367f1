# ============================================================================
# epc_cfg_commit.sby : commit, epoch and bank drain proofs and covers
# ============================================================================

[tasks]
delays011
delays124
cover011
cover124

[options]
delays011: mode prove
delays011: depth 20
delays124: mode prove
delays124: depth 20
cover011: mode cover
cover011: depth 60
cover124: mode cover
cover124: depth 90

[engines]
smtbmc yices

[script]
delays011: read_slang -I . -G H_LEFT=0 -G H_DOWN=0 -G ALIGN=1 epc_cfg_commit.v epc_cfg_commit_formal.sv --top epc_cfg_commit_formal
delays124: read_slang -I . -G H_LEFT=1 -G H_DOWN=2 -G ALIGN=4 epc_cfg_commit.v epc_cfg_commit_formal.sv --top epc_cfg_commit_formal
cover011: read_slang -I . -G H_LEFT=0 -G H_DOWN=0 -G ALIGN=1 epc_cfg_commit.v epc_cfg_commit_formal.sv --top epc_cfg_commit_formal
cover124: read_slang -I . -G H_LEFT=1 -G H_DOWN=2 -G ALIGN=4 epc_cfg_commit.v epc_cfg_commit_formal.sv --top epc_cfg_commit_formal
prep -top epc_cfg_commit_formal

[files]
../../rtl/cfg/epc_cfg_commit.v
../../rtl/include/epc_defs.vh
epc_cfg_commit_formal.sv
