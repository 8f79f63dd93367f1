// ============================================================================
// epc_out_framer.v : four output lanes with header and CRC
// ============================================================================

module epc_out_framer (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         res_valid_i,
    input  wire [255:0] res_max_payload_i,
    input  wire [255:0] res_unerased_payload_i,
    input  wire [ 11:0] res_bx_i,
    input  wire [  3:0] res_epoch_i,
    input  wire         res_degraded_i,
    input  wire         sel_valid_i,
    input  wire [255:0] sel_max_payload_i,
    input  wire [255:0] sel_cand_payload_i,
    input  wire [ 11:0] sel_bx_i,
    input  wire [  3:0] sel_epoch_i,
    input  wire         sel_degraded_i,
    input  wire         hal_left_valid_i,
    input  wire [255:0] hal_left_payload_i,
    input  wire [  2:0] hal_left_type_i,
    input  wire [ 11:0] hal_left_bx_i,
    input  wire [  3:0] hal_left_epoch_i,
    input  wire         hal_left_degraded_i,
    input  wire         hal_down_valid_i,
    input  wire [255:0] hal_down_payload_i,
    input  wire [  2:0] hal_down_type_i,
    input  wire [ 11:0] hal_down_bx_i,
    input  wire [  3:0] hal_down_epoch_i,
    input  wire         hal_down_degraded_i,
    input  wire [  3:0] cfg_chip_mode_i,
    input  wire [ 39:0] cfg_out_lane_id_i,
    input  wire         bxt_restart_i,
    output reg  [127:0] out_data_o,
    output reg  [  3:0] out_valid_o,
    output reg  [  3:0] frm_out_epoch_o
);

  `include "epc_defs.vh"

  localparam integer NL = EPC_NUM_OUT_LANES;
  localparam integer PAYLOAD_W = EPC_PAYLOAD_WORDS * EPC_WORD_W;
  localparam integer FRAME_W = PAYLOAD_W + EPC_WORD_W;
  localparam integer LANE_ID_W = EPC_LANE_IDX_W;
  localparam integer BANK_ID_W = NL * LANE_ID_W;
  localparam integer CRC_W = 16;
  localparam integer WORD_CNT_W = 4;
  localparam [31:0] CRC_WORD_POS = EPC_FRAME_WORDS - 1;
  localparam [WORD_CNT_W-1:0] CRC_WORD = CRC_WORD_POS[WORD_CNT_W-1:0];

  integer lane;

  // --------------------------------------------------------------------------
  // Timeline restart window
  // --------------------------------------------------------------------------
  // A BCR that moves the timeline cuts the crossings whose read had begun, so
  // their frames are flagged. The restart pulse comes with the first cycle of
  // the new timeline, three cycles after the pin, and a header two cycles
  // after its strobe. Counted from the cycle before the pulse, halo headers
  // are flagged up to HALO_HEADER_LAST cycles later and result headers up to
  // EPC_K_MAIN.
  localparam integer RESTART_W = 5;
  localparam integer HALO_HEADER_LAST = 14;
  localparam integer MAIN_LAST = EPC_RES_OFS - 1;
  localparam integer HALO_LAST = 1 + EPC_K_MAIN - HALO_HEADER_LAST;
  localparam [RESTART_W-1:0] RESTART_MAIN = MAIN_LAST[RESTART_W-1:0];
  localparam [RESTART_W-1:0] RESTART_HALO = HALO_LAST[RESTART_W-1:0];

  reg  [RESTART_W-1:0] frm_restart_q;
  wire                 frm_restart_main = bxt_restart_i | (frm_restart_q != {RESTART_W{1'b0}});
  wire                 frm_restart_halo = bxt_restart_i | (frm_restart_q >= RESTART_HALO);
  reg  [       NL-1:0] frm_restart_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_restart_q <= {RESTART_W{1'b0}};
    end else if (bxt_restart_i) begin
      frm_restart_q <= RESTART_MAIN;
    end else if (frm_restart_q != {RESTART_W{1'b0}}) begin
      frm_restart_q <= frm_restart_q - 1'b1;
    end
  end

  always @* begin
    frm_restart_lane[EPC_OUT_MAXIMA]    = frm_restart_main;
    frm_restart_lane[EPC_OUT_HALO_DOWN] = frm_restart_halo;
    frm_restart_lane[EPC_OUT_HALO_LEFT] = frm_restart_halo;
    frm_restart_lane[EPC_OUT_CAND]      = frm_restart_main;
  end

  // --------------------------------------------------------------------------
  // Frame sources
  // --------------------------------------------------------------------------
  wire                         frm_res_bank = res_epoch_i[0];
  wire [                  1:0] frm_res_mode = cfg_chip_mode_i[frm_res_bank*2+:2];

  reg  [               NL-1:0] frm_start;
  reg  [     NL*PAYLOAD_W-1:0] frm_payload;
  reg  [NL*EPC_HDR_TYPE_W-1:0] frm_type;
  reg  [      NL*EPC_BX_W-1:0] frm_bx;
  reg  [   NL*EPC_EPOCH_W-1:0] frm_epoch;
  reg  [               NL-1:0] frm_degraded;
  reg  [       NL*FRAME_W-1:0] frm_frame;
  reg  [   EPC_HDR_TYPE_W-1:0] frm_lane_type;
  reg                          frm_lane_bank;

  always @* begin
    // The selector strobe coincides with the result strobe, and the mode of
    // the crossing in the strobe cycle picks between them.
    if (frm_res_mode == EPC_MODE_SEL) begin
      frm_start[EPC_OUT_MAXIMA] = sel_valid_i;
      frm_payload[EPC_OUT_MAXIMA*PAYLOAD_W+:PAYLOAD_W] = sel_max_payload_i;
      frm_bx[EPC_OUT_MAXIMA*EPC_BX_W+:EPC_BX_W] = sel_bx_i;
      frm_epoch[EPC_OUT_MAXIMA*EPC_EPOCH_W+:EPC_EPOCH_W] = sel_epoch_i;
      frm_degraded[EPC_OUT_MAXIMA] = sel_degraded_i;
      frm_type[EPC_OUT_MAXIMA*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = EPC_FT_CAND;
    end else begin
      frm_start[EPC_OUT_MAXIMA] = res_valid_i;
      frm_payload[EPC_OUT_MAXIMA*PAYLOAD_W+:PAYLOAD_W] = res_max_payload_i;
      frm_bx[EPC_OUT_MAXIMA*EPC_BX_W+:EPC_BX_W] = res_bx_i;
      frm_epoch[EPC_OUT_MAXIMA*EPC_EPOCH_W+:EPC_EPOCH_W] = res_epoch_i;
      frm_degraded[EPC_OUT_MAXIMA] = res_degraded_i;
      if (frm_res_mode == EPC_MODE_ECAL || frm_res_mode == EPC_MODE_HCAL)
        frm_type[EPC_OUT_MAXIMA*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = EPC_FT_MAXIMA;
      else frm_type[EPC_OUT_MAXIMA*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = EPC_FT_IDLE;
    end

    frm_start[EPC_OUT_HALO_DOWN] = hal_down_valid_i;
    frm_payload[EPC_OUT_HALO_DOWN*PAYLOAD_W+:PAYLOAD_W] = hal_down_payload_i;
    frm_bx[EPC_OUT_HALO_DOWN*EPC_BX_W+:EPC_BX_W] = hal_down_bx_i;
    frm_epoch[EPC_OUT_HALO_DOWN*EPC_EPOCH_W+:EPC_EPOCH_W] = hal_down_epoch_i;
    frm_degraded[EPC_OUT_HALO_DOWN] = hal_down_degraded_i;
    frm_type[EPC_OUT_HALO_DOWN*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = hal_down_type_i;

    frm_start[EPC_OUT_HALO_LEFT] = hal_left_valid_i;
    frm_payload[EPC_OUT_HALO_LEFT*PAYLOAD_W+:PAYLOAD_W] = hal_left_payload_i;
    frm_bx[EPC_OUT_HALO_LEFT*EPC_BX_W+:EPC_BX_W] = hal_left_bx_i;
    frm_epoch[EPC_OUT_HALO_LEFT*EPC_EPOCH_W+:EPC_EPOCH_W] = hal_left_epoch_i;
    frm_degraded[EPC_OUT_HALO_LEFT] = hal_left_degraded_i;
    frm_type[EPC_OUT_HALO_LEFT*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = hal_left_type_i;

    // the unerased maxima go to the HCAL chip, so only an ECAL chip sends them
    if (frm_res_mode == EPC_MODE_SEL) begin
      frm_start[EPC_OUT_CAND] = sel_valid_i;
      frm_payload[EPC_OUT_CAND*PAYLOAD_W+:PAYLOAD_W] = sel_cand_payload_i;
      frm_bx[EPC_OUT_CAND*EPC_BX_W+:EPC_BX_W] = sel_bx_i;
      frm_epoch[EPC_OUT_CAND*EPC_EPOCH_W+:EPC_EPOCH_W] = sel_epoch_i;
      frm_degraded[EPC_OUT_CAND] = sel_degraded_i;
      frm_type[EPC_OUT_CAND*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = EPC_FT_CAND;
    end else begin
      frm_start[EPC_OUT_CAND] = res_valid_i;
      frm_payload[EPC_OUT_CAND*PAYLOAD_W+:PAYLOAD_W] = res_unerased_payload_i;
      frm_bx[EPC_OUT_CAND*EPC_BX_W+:EPC_BX_W] = res_bx_i;
      frm_epoch[EPC_OUT_CAND*EPC_EPOCH_W+:EPC_EPOCH_W] = res_epoch_i;
      frm_degraded[EPC_OUT_CAND] = res_degraded_i;
      if (frm_res_mode == EPC_MODE_ECAL)
        frm_type[EPC_OUT_CAND*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = EPC_FT_UNERASED;
      else frm_type[EPC_OUT_CAND*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W] = EPC_FT_IDLE;
    end

    // header and payload per lane, idle frames carry nothing
    for (lane = 0; lane < NL; lane = lane + 1) begin
      frm_lane_type = frm_type[lane*EPC_HDR_TYPE_W+:EPC_HDR_TYPE_W];
      frm_lane_bank = frm_epoch[lane*EPC_EPOCH_W];
      if (frm_lane_type == EPC_FT_IDLE) begin
        frm_payload[lane*PAYLOAD_W+:PAYLOAD_W] = {PAYLOAD_W{1'b0}};
        frm_degraded[lane] = 1'b0;
      end else if (frm_restart_lane[lane]) begin
        frm_degraded[lane] = 1'b1;
      end
      frm_frame[lane*FRAME_W+:FRAME_W] = {
        frm_payload[lane*PAYLOAD_W+:PAYLOAD_W],
        EPC_MARKER,
        frm_bx[lane*EPC_BX_W+:EPC_BX_W],
        cfg_out_lane_id_i[frm_lane_bank*BANK_ID_W+lane*LANE_ID_W+:LANE_ID_W],
        frm_lane_type,
        frm_degraded[lane],
        frm_epoch[lane*EPC_EPOCH_W+:EPC_EPOCH_W]
      };
    end
  end

  // --------------------------------------------------------------------------
  // Word sequencers
  // --------------------------------------------------------------------------
  reg  [   NL*FRAME_W-1:0] frm_shift_q;
  reg  [NL*WORD_CNT_W-1:0] frm_word_q;
  reg  [           NL-1:0] frm_busy_q;
  reg  [     NL*CRC_W-1:0] frm_crc_q;
  wire [     NL*CRC_W-1:0] frm_crc_next;
  reg  [  EPC_EPOCH_W-1:0] frm_max_epoch_q;

  genvar crc_lane;
  generate
    for (crc_lane = 0; crc_lane < NL; crc_lane = crc_lane + 1) begin : g_crc
      wire [CRC_W-1:0] crc_seed = frm_word_q[crc_lane*WORD_CNT_W+:WORD_CNT_W] == {WORD_CNT_W{1'b0}} ?
          EPC_CRC_INIT : frm_crc_q[crc_lane*CRC_W+:CRC_W];

      epc_crc16_d32 u_crc (
          .crc_i (crc_seed),
          .data_i(frm_shift_q[crc_lane*FRAME_W+:EPC_WORD_W]),
          .crc_o (frm_crc_next[crc_lane*CRC_W+:CRC_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (lane = 0; lane < NL; lane = lane + 1) begin
      if (frm_start[lane]) frm_shift_q[lane*FRAME_W+:FRAME_W] <= frm_frame[lane*FRAME_W+:FRAME_W];
      else
        frm_shift_q[lane*FRAME_W+:FRAME_W] <= {
          {EPC_WORD_W{1'b0}}, frm_shift_q[lane*FRAME_W+EPC_WORD_W+:FRAME_W-EPC_WORD_W]
        };
    end
  end

  // A new strobe lands on the cycle that sends the CRC word of the frame
  // before it, so the sequencer restarts without a gap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_word_q      <= {NL * WORD_CNT_W{1'b0}};
      frm_busy_q      <= {NL{1'b0}};
      frm_crc_q       <= {NL * CRC_W{1'b0}};
      frm_max_epoch_q <= {EPC_EPOCH_W{1'b0}};
      out_data_o      <= {NL * EPC_WORD_W{1'b0}};
      out_valid_o     <= {NL{1'b0}};
      frm_out_epoch_o <= {EPC_EPOCH_W{1'b0}};
    end else begin
      for (lane = 0; lane < NL; lane = lane + 1) begin
        if (!frm_busy_q[lane]) begin
          out_data_o[lane*EPC_WORD_W+:EPC_WORD_W] <= {EPC_WORD_W{1'b0}};
        end else if (frm_word_q[lane*WORD_CNT_W+:WORD_CNT_W] != CRC_WORD) begin
          out_data_o[lane*EPC_WORD_W+:EPC_WORD_W] <= frm_shift_q[lane*FRAME_W+:EPC_WORD_W];
          out_valid_o[lane] <= 1'b1;
          frm_crc_q[lane*CRC_W+:CRC_W] <= frm_crc_next[lane*CRC_W+:CRC_W];
          frm_word_q[lane*WORD_CNT_W+:WORD_CNT_W] <= frm_word_q[lane*WORD_CNT_W+:WORD_CNT_W] + 1'b1;
        end else begin
          out_data_o[lane*EPC_WORD_W+:EPC_WORD_W] <= {
            {(EPC_WORD_W - CRC_W) {1'b0}}, frm_crc_q[lane*CRC_W+:CRC_W]
          };
          frm_busy_q[lane] <= 1'b0;
          frm_word_q[lane*WORD_CNT_W+:WORD_CNT_W] <= {WORD_CNT_W{1'b0}};
          if (lane == EPC_OUT_MAXIMA) frm_out_epoch_o <= frm_max_epoch_q;
        end

        if (frm_start[lane]) begin
          frm_busy_q[lane] <= 1'b1;
          frm_word_q[lane*WORD_CNT_W+:WORD_CNT_W] <= {WORD_CNT_W{1'b0}};
        end
      end

      if (frm_start[EPC_OUT_MAXIMA])
        frm_max_epoch_q <= frm_epoch[EPC_OUT_MAXIMA*EPC_EPOCH_W+:EPC_EPOCH_W];
    end
  end

endmodule
