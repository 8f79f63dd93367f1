// ============================================================================
// epc_crc16_formal.sv : CRC-16 word step against bit-serial division
// ============================================================================

module epc_crc16_formal (
    input logic [15:0] crc_i,
    input logic [31:0] data_i
);

  localparam logic [16:0] GENERATOR = 17'h11021;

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
  // The new register is (crc * x^32 + data * x^16) mod G, found by long
  // division one dividend bit at a time from the top.
  function automatic logic [15:0] crc_reference(input logic [15:0] crc, input logic [31:0] data);
    logic [47:0] dividend;
    dividend = {crc, 32'h0000_0000} ^ {data, 16'h0000};
    for (int bit_index = 47; bit_index >= 16; bit_index--) begin
      if (dividend[bit_index]) dividend[bit_index-:17] = dividend[bit_index-:17] ^ GENERATOR;
    end
    return dividend[15:0];
  endfunction

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    a_crc_step : assert (crc_o == crc_reference(crc_i, data_i));
    a_crc_zero_word : assert (zero_word_crc == 16'h84C0);
  end

endmodule
