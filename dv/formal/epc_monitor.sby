# ============================================================================
# epc_monitor.sby : monitor count saturation proof and cover
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . -G COUNT_W=8 epc_monitor_popcount.v epc_monitor.v epc_ref_monitor.sv epc_monitor_formal.sv --top epc_monitor_formal
prep -top epc_monitor_formal

[files]
../../rtl/spy/epc_monitor_popcount.v
../../rtl/spy/epc_monitor.v
../../rtl/include/epc_defs.vh
../sva/epc_ref_monitor.sv
epc_monitor_formal.sv
