// ============================================================================
// epc_ref_crc16.sv : CRC-16 word step by bit-serial division
// ============================================================================

module epc_ref_crc16 (
    input  logic [15:0] crc_i,
    input  logic [31:0] data_i,
    output logic [15:0] crc_o
);

  localparam logic [16:0] GENERATOR = 17'h11021;

  // (crc * x^32 + data * x^16) mod G, one dividend bit at a time from the top
  function automatic logic [15:0] crc_reference(input logic [15:0] crc, input logic [31:0] data);
    logic [47:0] dividend;
    dividend = {crc, 32'h0000_0000} ^ {data, 16'h0000};
    for (int bit_index = 47; bit_index >= 16; bit_index--) begin
      if (dividend[bit_index]) dividend[bit_index-:17] = dividend[bit_index-:17] ^ GENERATOR;
    end
    return dividend[15:0];
  endfunction

  assign crc_o = crc_reference(crc_i, data_i);

endmodule
