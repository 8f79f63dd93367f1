# ============================================================================
# epc_failover.sby : spare failover latch proofs and cover
# ============================================================================

[tasks]
lanes4
lanes24
cover4

[options]
lanes4: mode prove
lanes24: mode prove
cover4: mode cover
cover4: depth 10

[engines]
lanes4: abc pdr
lanes24: abc pdr
cover4: smtbmc yices

[script]
lanes4: read_slang -I . -G LANES=4 epc_rx_counter.v epc_align_failover.v epc_ref_failover.sv epc_failover_formal.sv --top epc_failover_formal
lanes24: read_slang -I . -G LANES=24 epc_rx_counter.v epc_align_failover.v epc_ref_failover.sv epc_failover_formal.sv --top epc_failover_formal
cover4: read_slang -I . -G LANES=4 epc_rx_counter.v epc_align_failover.v epc_ref_failover.sv epc_failover_formal.sv --top epc_failover_formal
prep -top epc_failover_formal

[files]
../../rtl/rx/epc_rx_counter.v
../../rtl/align/epc_align_failover.v
../../rtl/include/epc_defs.vh
../sva/epc_ref_failover.sv
epc_failover_formal.sv
