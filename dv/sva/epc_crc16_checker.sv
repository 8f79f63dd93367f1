// ============================================================================
// epc_crc16_checker.sv : receiver CRC step against bit-serial division
// ============================================================================

module epc_crc16_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] crc_in,
    input logic [31:0] data,
    input logic [15:0] crc_out
);

  localparam logic [16:0] GENERATOR = 17'h11021;

  // (crc * x^32 + data * x^16) mod G, one dividend bit at a time
  function automatic logic [15:0] crc_reference(input logic [15:0] crc, input logic [31:0] word);
    logic [47:0] dividend;
    dividend = {crc, 32'h0000_0000} ^ {word, 16'h0000};
    for (int bit_index = 47; bit_index >= 16; bit_index--) begin
      if (dividend[bit_index]) dividend[bit_index-:17] = dividend[bit_index-:17] ^ GENERATOR;
    end
    return dividend[15:0];
  endfunction

  a_crc_step :
  assert property (@(posedge clk) disable iff (!rst_n) crc_out == crc_reference(crc_in, data));

endmodule

bind epc_lane_rx epc_crc16_checker u_crc16_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .crc_in (rx_crc_seed),
    .data   (rx_data_s1),
    .crc_out(rx_crc_next)
);
