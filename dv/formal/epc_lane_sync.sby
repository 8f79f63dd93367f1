# ============================================================================
# epc_lane_sync.sby : lane receiver frame sync proof and cover
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . epc_crc16_d32.v epc_rx_counter.v epc_lane_rx.v epc_ref_crc16.sv epc_ref_lane_sync.sv epc_lane_sync_formal.sv --top epc_lane_sync_formal
prep -top epc_lane_sync_formal

[files]
../../rtl/common/epc_crc16_d32.v
../../rtl/rx/epc_rx_counter.v
../../rtl/rx/epc_lane_rx.v
../../rtl/include/epc_defs.vh
../../rtl/include/epc_regs.vh
../sva/epc_ref_crc16.sv
../sva/epc_ref_lane_sync.sv
epc_lane_sync_formal.sv
