// ============================================================================
// epc_crc16_formal.sv : CRC-16 word step against bit-serial division
// ============================================================================

module epc_crc16_formal (
    input logic [15:0] crc_i,
    input logic [31:0] data_i
);

  logic [15:0] crc_o;
  logic [15:0] zero_word_crc;

  epc_crc16_d32 u_dut (
      .crc_i (crc_i),
      .data_i(data_i),
      .crc_o (crc_o)
  );

  epc_crc16_d32 u_zero_word (
      .crc_i (16'hFFFF),
      .data_i(32'h0000_0000),
      .crc_o (zero_word_crc)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  logic [15:0] crc_expected;

  epc_ref_crc16 u_reference (
      .crc_i (crc_i),
      .data_i(data_i),
      .crc_o (crc_expected)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    a_crc_step : assert (crc_o == crc_expected);
    a_crc_zero_word : assert (zero_word_crc == 16'h84C0);
  end

  // word that clears the initial register
  always_comb begin
    c_initial_cleared : cover (crc_i == 16'hFFFF && data_i != 32'd0 && crc_o == 16'h0000);
  end

endmodule
