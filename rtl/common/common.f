// ============================================================================
// common.f : CRC, RAM wrapper and reset synchronizer sources
// ============================================================================
rtl/common/epc_reset_sync.v
rtl/common/epc_crc16_d32.v
rtl/common/epc_ram_1r1w.v
rtl/common/epc_ram_1rw.v
