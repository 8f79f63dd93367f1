// ============================================================================
// epc_crc16_d32.v : CRC-16 update over one 32-bit word
// ============================================================================

module epc_crc16_d32 (
    input  wire [15:0] crc_i,
    input  wire [31:0] data_i,
    output reg  [15:0] crc_o
);

  `include "epc_defs.vh"

  integer bit_idx;
  reg     feedback;

  // bit 31 enters first
  always @(*) begin
    crc_o = crc_i;
    for (bit_idx = EPC_WORD_W - 1; bit_idx >= 0; bit_idx = bit_idx - 1) begin
      feedback = crc_o[15] ^ data_i[bit_idx];
      crc_o    = {crc_o[14:0], 1'b0} ^ (feedback ? EPC_CRC_POLY : 16'h0000);
    end
  end

endmodule
