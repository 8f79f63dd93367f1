# ============================================================================
# epc_failover.sby : spare failover latch proofs
# ============================================================================

[tasks]
lanes4
lanes24

[options]
mode prove

[engines]
abc pdr

[script]
lanes4: read_slang -I . -G LANES=4 epc_rx_counter.v epc_align_failover.v epc_ref_failover.sv epc_failover_formal.sv --top epc_failover_formal
lanes24: read_slang -I . -G LANES=24 epc_rx_counter.v epc_align_failover.v epc_ref_failover.sv epc_failover_formal.sv --top epc_failover_formal
prep -top epc_failover_formal

[files]
../../rtl/rx/epc_rx_counter.v
../../rtl/align/epc_align_failover.v
../../rtl/include/epc_defs.vh
../sva/epc_ref_failover.sv
epc_failover_formal.sv
