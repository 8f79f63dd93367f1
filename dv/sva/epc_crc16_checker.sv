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

  logic [15:0] crc_expected;

  epc_ref_crc16 u_reference (
      .crc_i (crc_in),
      .data_i(data),
      .crc_o (crc_expected)
  );

  a_crc_step :
  assert property (@(posedge clk) disable iff (!rst_n) crc_out == crc_expected);

endmodule

bind epc_lane_rx epc_crc16_checker u_crc16_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .crc_in (rx_crc_seed),
    .data   (rx_data_s1),
    .crc_out(rx_crc_next)
);
