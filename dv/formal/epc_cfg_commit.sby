[options]
mode prove
depth 80

[engines]
smtbmc yices

[script]
read_slang -I . epc_cfg_commit.v epc_cfg_commit_formal.sv --top epc_cfg_commit_formal
prep -top epc_cfg_commit_formal

[files]
../../rtl/cfg/epc_cfg_commit.v
../../rtl/include/epc_defs.vh
epc_cfg_commit_formal.sv
