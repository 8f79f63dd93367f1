// ============================================================================
// epc_spy_play.v : playback header BX, CRC word and lane select
// ============================================================================

module epc_spy_play (
    input  wire         clk,
    input  wire         rst_n,
    // pattern row presented in this cycle
    input  wire         spy_row_valid_i,
    input  wire         spy_row_header_i,
    input  wire         spy_row_crc_i,
    input  wire [767:0] spy_row_data_i,
    input  wire [ 23:0] spy_row_gap_i,
    // lane choices
    input  wire [ 23:0] spy_inject_i,
    input  wire [ 23:0] spy_crc_keep_i,
    // local timeline of this cycle
    input  wire [ 11:0] bxt_bx_i,
    input  wire [  3:0] bxt_phase_i,
    input  wire [ 11:0] cfg_orbit_len_i,
    // bits 15:10 of each lane's latency are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [383:0] cfg_lane_latency_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // played words, one cycle behind the pins they replace
    output reg  [ 23:0] spy_play_sel_o,
    output reg  [ 23:0] spy_play_valid_o,
    output reg  [767:0] spy_play_data_o
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  localparam integer NL = EPC_NUM_LANES;
  localparam integer WW = EPC_WORD_W;

  // lane select and valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_play_sel_o   <= {NL{1'b0}};
      spy_play_valid_o <= {NL{1'b0}};
    end else begin
      spy_play_sel_o   <= spy_inject_i & {NL{spy_row_valid_i}};
      spy_play_valid_o <= ~spy_row_gap_i;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      wire [WW-1:0] word_in = spy_row_data_i[lane*WW+:WW];
      wire [     EPC_PHASE_W-1:0] lat_cycles =
          cfg_lane_latency_i[lane*EPC_LAT_W+EPC_LAT_CYCLES_LSB+:EPC_PHASE_W];
      wire [ EPC_LAT_CROSS_W-1:0] lat_cross =
          cfg_lane_latency_i[lane*EPC_LAT_W+EPC_LAT_CROSS_LSB+:EPC_LAT_CROSS_W];

      // expected header BX ID
      wire [        EPC_BX_W-1:0] behind = {
        {(EPC_BX_W - EPC_LAT_CROSS_W) {1'b0}}, lat_cross
      } + {{(EPC_BX_W - 1) {1'b0}}, bxt_phase_i < lat_cycles};
      wire [EPC_BX_W:0] bx_diff = {1'b0, bxt_bx_i} - {1'b0, behind};
      wire [EPC_BX_W-1:0] bx_wrap = bx_diff[EPC_BX_W-1:0] + cfg_orbit_len_i;
      // A BX ID left at or above a shorter orbit by an ORBIT_LEN write is
      // taken into it once. The orbit copy takes a write one cycle after the
      // receivers do, so a header played in the write cycle keeps the old length.
      wire [EPC_BX_W:0] bx_over = bx_diff - {1'b0, cfg_orbit_len_i};
      wire [EPC_BX_W-1:0] bx_in = bx_over[EPC_BX_W] ? bx_diff[EPC_BX_W-1:0] : bx_over[EPC_BX_W-1:0];
      wire [EPC_BX_W-1:0] bx_new = bx_diff[EPC_BX_W] ? bx_wrap : bx_in;

      wire marker = word_in[EPC_HDR_MARKER_LSB+:EPC_HDR_MARKER_W] == EPC_MARKER;

      reg [15:0] crc_q;
      reg [15:0] crc_stored_q;
      reg marked_q;
      reg [WW-1:0] word_out;
      wire [15:0] crc_next;
      wire [15:0] crc_stored_next;

      // A kept CRC word is corrected by the change the new header BX ID makes
      // to the CRC, so a stored error plays as the same error.
      wire [WW-1:0] crc_kept = word_in ^ {16'd0, crc_q ^ crc_stored_q};

      // word substitution
      always @(*) begin
        word_out = word_in;
        if (spy_row_header_i && marker) begin
          word_out[EPC_HDR_BX_LSB+:EPC_BX_W] = bx_new;
        end
        if (spy_row_crc_i && marked_q) begin
          word_out = spy_crc_keep_i[lane] ? crc_kept : {16'd0, crc_q};
        end
      end

      epc_crc16_d32 u_crc (
          .crc_i (spy_row_header_i ? EPC_CRC_INIT : crc_q),
          .data_i(word_out),
          .crc_o (crc_next)
      );

      epc_crc16_d32 u_crc_stored (
          .crc_i (spy_row_header_i ? EPC_CRC_INIT : crc_stored_q),
          .data_i(word_in),
          .crc_o (crc_stored_next)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          crc_q        <= EPC_CRC_INIT;
          crc_stored_q <= EPC_CRC_INIT;
          marked_q     <= 1'b0;
        end else if (spy_row_valid_i) begin
          crc_q        <= crc_next;
          crc_stored_q <= crc_stored_next;
          if (spy_row_header_i) begin
            marked_q <= marker;
          end
        end
      end

      always @(posedge clk) begin
        spy_play_data_o[lane*WW+:WW] <= word_out;
      end
    end
  endgenerate

endmodule
