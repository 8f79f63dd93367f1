// ============================================================================
// epc_lane_rx.v : lane receiver with frame sync and checks
// ============================================================================

module epc_lane_rx (
    input  wire        clk,
    input  wire        rst_n,
    // link PHY word
    input  wire [31:0] phy_data_i,
    input  wire        phy_valid_i,
    // spy playback, one cycle behind the pins
    input  wire        spy_play_sel_i,
    input  wire        spy_play_valid_i,
    input  wire [31:0] spy_play_data_i,
    // crossing timeline
    input  wire [11:0] bxt_bx_i,
    input  wire [ 3:0] bxt_phase_i,
    input  wire [ 3:0] bxt_offset_i,
    input  wire [11:0] bxt_main_bx_i,
    input  wire [ 4:0] bxt_main_seq_i,
    // setup and control
    input  wire [11:0] cfg_orbit_len_i,
    // Bits 15:10 of the lane latency register are reserved.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] cfg_latency_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        cfg_force_hunt_i,
    input  wire        cfg_flush_i,
    input  wire [ 2:0] cfg_cnt_clear_i,
    // delay buffer write port
    output wire        rx_buf_we_o,
    output wire [ 6:0] rx_buf_waddr_o,
    output wire [63:0] rx_buf_wdata_o,
    // tag RAM write port
    output wire        rx_tag_we_o,
    output wire [ 4:0] rx_tag_waddr_o,
    output wire [45:0] rx_tag_wdata_o,
    // status
    output wire [31:0] rx_slot_valid_o,
    output wire [ 1:0] rx_sync_state_o,
    output reg  [15:0] rx_last_latency_o,
    output wire [15:0] rx_cnt_crc_o,
    output wire [15:0] rx_cnt_bx_o,
    output wire [15:0] rx_cnt_lock_o,
    output reg         rx_lock_loss_o
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  localparam integer BXE_W = EPC_BX_W + 1;
  localparam integer WRAP2_W = EPC_BX_W + 2;
  localparam integer K_W = EPC_LAT_CROSS_W + 1;
  localparam integer POS_W = 4;
  localparam integer ROW_W = EPC_BUF_ADDR_W - EPC_TAG_ADDR_W;
  localparam integer TAG_FIELDS_W = EPC_TAG_EPOCH_LSB + EPC_EPOCH_W;
  localparam integer TAG_PAD_W = EPC_TAG_W - TAG_FIELDS_W;

  localparam [1:0] SYNC_HUNT = EPC_SYNC_HUNT[1:0];
  localparam [1:0] SYNC_CONFIRM = EPC_SYNC_CONFIRM[1:0];
  localparam [1:0] SYNC_LOCKED = EPC_SYNC_LOCKED[1:0];

  localparam integer POS_CRC_INT = EPC_FRAME_WORDS - 1;
  localparam integer MISS_LAST_INT = EPC_LOCK_MISSES - 1;
  localparam [POS_W-1:0] POS_HEADER = {POS_W{1'b0}};
  localparam [POS_W-1:0] POS_CRC = POS_CRC_INT[POS_W-1:0];
  localparam [1:0] MISS_LAST = MISS_LAST_INT[1:0];
  localparam [EPC_SLOTS-1:0] SLOT_ONE = {{(EPC_SLOTS - 1) {1'b0}}, 1'b1};
  localparam [3:0] MAIN_CHECK = EPC_OFS_MAIN_CHECK[3:0];

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------
  reg [ EPC_WORD_W-1:0] rx_pin_data_s1;
  reg                   rx_pin_valid_s1;
  reg [   EPC_BX_W-1:0] rx_bx_s1;
  reg [EPC_PHASE_W-1:0] rx_phase_s1;

  always @(posedge clk) begin
    rx_pin_data_s1 <= phy_data_i;
    rx_bx_s1       <= bxt_bx_i;
    rx_phase_s1    <= bxt_phase_i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_pin_valid_s1 <= 1'b0;
    end else begin
      rx_pin_valid_s1 <= phy_valid_i;
    end
  end

  // The playback select sits behind the pin registers, so the PHY pins see
  // no logic. The spy delays its words by the same cycle.
  wire [      EPC_WORD_W-1:0] rx_data_s1 = spy_play_sel_i ? spy_play_data_i : rx_pin_data_s1;
  wire                        rx_valid_s1 = spy_play_sel_i ? spy_play_valid_i : rx_pin_valid_s1;

  wire [EPC_HDR_MARKER_W-1:0] rx_marker_s1 = rx_data_s1[EPC_HDR_MARKER_LSB+:EPC_HDR_MARKER_W];
  wire [        EPC_BX_W-1:0] rx_hdr_bx_s1 = rx_data_s1[EPC_HDR_BX_LSB+:EPC_BX_W];
  wire                        rx_marker_hit_s1 = rx_valid_s1 & (rx_marker_s1 == EPC_MARKER);

  // --------------------------------------------------------------------------
  // Running CRC
  // --------------------------------------------------------------------------
  reg  [                15:0] rx_crc_q;

  // sync state and word position of stage 1
  reg  [                 1:0] rx_state_q;
  reg  [           POS_W-1:0] rx_pos_q;

  wire                        rx_in_hunt = (rx_state_q == SYNC_HUNT);
  wire                        rx_in_confirm = (rx_state_q == SYNC_CONFIRM);
  wire                        rx_in_lock = (rx_state_q == SYNC_LOCKED);
  wire                        rx_at_header = (rx_pos_q == POS_HEADER);
  wire                        rx_at_crc = (rx_pos_q == POS_CRC);

  // In hunt every word may be a header, so the CRC restarts on every cycle.
  wire [                15:0] rx_crc_seed = (rx_in_hunt | rx_at_header) ? EPC_CRC_INIT : rx_crc_q;
  wire [                15:0] rx_crc_next;

  // Bits 31:16 of the CRC word must be zero, so an upper-half error also fails.
  wire                        rx_crc_match_s1 = (rx_data_s1 == {16'h0000, rx_crc_q});

  epc_crc16_d32 u_crc (
      .crc_i (rx_crc_seed),
      .data_i(rx_data_s1),
      .crc_o (rx_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_crc_q <= EPC_CRC_INIT;
    end else begin
      rx_crc_q <= rx_crc_next;
    end
  end

  // --------------------------------------------------------------------------
  // Frame sync
  // --------------------------------------------------------------------------
  reg              rx_second_q;
  reg  [      1:0] rx_miss_q;
  reg  [      1:0] rx_state_d;
  reg  [POS_W-1:0] rx_pos_d;
  reg              rx_second_d;
  reg  [      1:0] rx_miss_d;
  reg              rx_lock_drop;

  wire [POS_W-1:0] rx_pos_step = rx_at_crc ? POS_HEADER : rx_pos_q + 1'b1;

  always @(*) begin
    rx_state_d   = rx_state_q;
    rx_pos_d     = rx_pos_step;
    rx_second_d  = rx_second_q;
    rx_miss_d    = rx_miss_q;
    rx_lock_drop = 1'b0;

    case (rx_state_q)
      SYNC_CONFIRM: begin
        if (!rx_valid_s1 || (rx_at_header && !rx_marker_hit_s1) ||
            (rx_at_crc && !rx_crc_match_s1)) begin
          rx_state_d = SYNC_HUNT;
        end else if (rx_at_crc) begin
          rx_second_d = 1'b1;
          if (rx_second_q) begin
            rx_state_d = SYNC_LOCKED;
            rx_miss_d  = 2'd0;
          end
        end
      end

      SYNC_LOCKED: begin
        if (rx_at_header) begin
          if (rx_marker_hit_s1) begin
            rx_miss_d = 2'd0;
          end else if (rx_miss_q == MISS_LAST) begin
            rx_state_d   = SYNC_HUNT;
            rx_lock_drop = 1'b1;
          end else begin
            rx_miss_d = rx_miss_q + 1'b1;
          end
        end
      end

      default: begin
        rx_state_d = SYNC_HUNT;
        if (rx_marker_hit_s1) begin
          rx_state_d  = SYNC_CONFIRM;
          rx_pos_d    = POS_HEADER + 1'b1;
          rx_second_d = 1'b0;
        end
      end
    endcase

    // The force pulse acts in its own cycle, so the frame of the word in stage
    // 1 is dropped without a count and the next word is already hunted.
    if (cfg_force_hunt_i) begin
      rx_state_d   = SYNC_HUNT;
      rx_lock_drop = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state_q     <= SYNC_HUNT;
      rx_pos_q       <= POS_HEADER;
      rx_second_q    <= 1'b0;
      rx_miss_q      <= 2'd0;
      rx_lock_loss_o <= 1'b0;
    end else begin
      rx_state_q     <= rx_state_d;
      rx_pos_q       <= rx_pos_d;
      rx_second_q    <= rx_second_d;
      rx_miss_q      <= rx_miss_d;
      rx_lock_loss_o <= rx_lock_drop;
    end
  end

  assign rx_sync_state_o = rx_state_q;

  // --------------------------------------------------------------------------
  // Locked frame status
  // --------------------------------------------------------------------------
  // A header position in lock opens a frame. Later words only clear the
  // words-present flag, so a gap anywhere counts as a CRC error at the end.
  reg  rx_live_q;
  reg  rx_words_ok_q;

  wire rx_lock_header = rx_in_lock & rx_at_header & ~cfg_force_hunt_i;
  wire rx_frame_pass = rx_words_ok_q & rx_valid_s1 & rx_crc_match_s1;
  wire rx_frame_end = rx_in_lock & rx_at_crc & ~cfg_force_hunt_i;
  wire rx_crc_error = rx_frame_end & rx_live_q & ~rx_frame_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_live_q     <= 1'b0;
      rx_words_ok_q <= 1'b0;
    end else if (cfg_force_hunt_i) begin
      rx_live_q     <= 1'b0;
      rx_words_ok_q <= 1'b0;
    end else if (rx_in_lock && rx_at_header) begin
      rx_live_q     <= rx_marker_hit_s1;
      rx_words_ok_q <= 1'b1;
    end else begin
      rx_words_ok_q <= rx_words_ok_q & rx_valid_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Header arithmetic
  // --------------------------------------------------------------------------
  // The latency check needs hdr_bx == (bx - k) mod ORBIT_LEN with k = q plus
  // the borrow, which holds when the header BX lies inside the orbit and the
  // distance (bx - hdr_bx) mod ORBIT_LEN equals k mod ORBIT_LEN. The local BX
  // stays at or above a shorter orbit written under it until its next step,
  // so the distance is taken into the orbit from either side.
  wire [    EPC_PHASE_W-1:0] rx_cfg_cycles = cfg_latency_i[EPC_LAT_CYCLES_LSB+:EPC_PHASE_W];
  wire [EPC_LAT_CROSS_W-1:0] rx_cfg_cross = cfg_latency_i[EPC_LAT_CROSS_LSB+:EPC_LAT_CROSS_W];
  wire [          BXE_W-1:0] rx_orbit_ext = {1'b0, cfg_orbit_len_i};
  wire [            K_W-1:0] rx_cross_ext = {1'b0, rx_cfg_cross};

  wire                       rx_borrow_s1 = (rx_phase_s1 < rx_cfg_cycles);
  wire [            K_W-1:0] rx_k_s1 = rx_borrow_s1 ? rx_cross_ext + 1'b1 : rx_cross_ext;
  // k is at most 64, the shortest orbit, so k mod ORBIT_LEN is k or 0
  wire                       rx_k_full_s1 = ({{(BXE_W - K_W) {1'b0}}, rx_k_s1} >= rx_orbit_ext);
  wire [            K_W-1:0] rx_k_mod_s1 = rx_k_full_s1 ? {K_W{1'b0}} : rx_k_s1;

  wire [          BXE_W-1:0] rx_raw_s1 = {1'b0, rx_bx_s1} - {1'b0, rx_hdr_bx_s1};
  wire [       EPC_BX_W-1:0] rx_raw_low_s1 = rx_raw_s1[EPC_BX_W-1:0];
  wire [       EPC_BX_W-1:0] rx_raw_up_s1 = rx_raw_low_s1 + cfg_orbit_len_i;
  wire [       EPC_BX_W-1:0] rx_raw_down_s1 = rx_raw_low_s1 - cfg_orbit_len_i;
  wire                       rx_raw_neg_s1 = rx_raw_s1[BXE_W-1];
  wire                       rx_raw_over_s1 = (rx_raw_low_s1 >= cfg_orbit_len_i);
  wire [       EPC_BX_W-1:0] rx_raw_in_s1 = rx_raw_over_s1 ? rx_raw_down_s1 : rx_raw_low_s1;
  wire [       EPC_BX_W-1:0] rx_raw_mod_s1 = rx_raw_neg_s1 ? rx_raw_up_s1 : rx_raw_in_s1;

  wire [          BXE_W-1:0] rx_hdr_wrap_s1 = {1'b0, rx_hdr_bx_s1} + rx_orbit_ext;
  wire [        WRAP2_W-1:0] rx_hdr_wrap2_s1 = {2'b00, rx_hdr_bx_s1} + {rx_orbit_ext, 1'b0};
  wire                       rx_in_orbit_s1 = (rx_hdr_bx_s1 < cfg_orbit_len_i);

  reg  [     EPC_WORD_W-1:0] rx_data_s2;
  reg  [    EPC_PHASE_W-1:0] rx_phase_s2;
  reg  [       EPC_BX_W-1:0] rx_lat_bx_s2;
  reg  [            K_W-1:0] rx_k_mod_s2;
  reg  [          BXE_W-1:0] rx_hdr_wrap_s2;
  reg  [        WRAP2_W-1:0] rx_hdr_wrap2_s2;
  reg                        rx_in_orbit_s2;

  always @(posedge clk) begin
    rx_data_s2      <= rx_data_s1;
    rx_phase_s2     <= rx_phase_s1;
    rx_lat_bx_s2    <= rx_raw_mod_s1;
    rx_k_mod_s2     <= rx_k_mod_s1;
    rx_hdr_wrap_s2  <= rx_hdr_wrap_s1;
    rx_hdr_wrap2_s2 <= rx_hdr_wrap2_s1;
    rx_in_orbit_s2  <= rx_in_orbit_s1;
  end

  // header flags
  reg rx_hdr_slot_s2;
  reg rx_hdr_good_s2;
  reg rx_hdr_seen_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hdr_slot_s2 <= 1'b0;
      rx_hdr_good_s2 <= 1'b0;
      rx_hdr_seen_s2 <= 1'b0;
    end else begin
      rx_hdr_slot_s2 <= rx_lock_header;
      rx_hdr_good_s2 <= rx_lock_header & rx_marker_hit_s1;
      rx_hdr_seen_s2 <= (rx_in_lock | rx_in_confirm) & rx_at_header & rx_marker_hit_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Header checks and tag write
  // --------------------------------------------------------------------------
  wire [EPC_BX_W-1:0] rx_hdr_bx_s2 = rx_data_s2[EPC_HDR_BX_LSB+:EPC_BX_W];
  wire [EPC_LANE_IDX_W-1:0] rx_hdr_lane_s2 = rx_data_s2[EPC_HDR_LANE_LSB+:EPC_LANE_IDX_W];
  wire [EPC_HDR_TYPE_W-1:0] rx_hdr_type_s2 = rx_data_s2[EPC_HDR_TYPE_LSB+:EPC_HDR_TYPE_W];
  wire rx_hdr_degr_s2 = rx_data_s2[EPC_HDR_DEGR_BIT];
  wire [EPC_EPOCH_W-1:0] rx_hdr_epoch_s2 = rx_data_s2[EPC_HDR_EPOCH_LSB+:EPC_EPOCH_W];

  wire rx_bx_ok_s2 = rx_in_orbit_s2 & (rx_lat_bx_s2 == {{(EPC_BX_W - K_W) {1'b0}}, rx_k_mod_s2});

  // Window distance, the wrap cases in parallel. The main BX loaded before an
  // ORBIT_LEN write can lie at or above the new length, which the second wrap
  // covers.
  wire [WRAP2_W-1:0] rx_main_ext = {2'b00, bxt_main_bx_i};
  wire [WRAP2_W-1:0] rx_dist_low = {2'b00, rx_hdr_bx_s2} - rx_main_ext;
  wire [WRAP2_W-1:0] rx_dist_high = {1'b0, rx_hdr_wrap_s2} - rx_main_ext;
  wire [WRAP2_W-1:0] rx_dist_twice = rx_hdr_wrap2_s2 - rx_main_ext;
  wire [WRAP2_W-1:0] rx_dist = !rx_dist_low[WRAP2_W-1] ? rx_dist_low :
                               !rx_dist_high[WRAP2_W-1] ? rx_dist_high : rx_dist_twice;
  wire [EPC_TAG_ADDR_W-1:0] rx_slot_s2 = bxt_main_seq_i + rx_dist[EPC_TAG_ADDR_W-1:0];
  wire rx_win_ok_s2 = (rx_dist[WRAP2_W-1:EPC_TAG_ADDR_W] == {(WRAP2_W - EPC_TAG_ADDR_W) {1'b0}}) &
                      (rx_dist[EPC_TAG_ADDR_W-1:0] != {EPC_TAG_ADDR_W{1'b0}});

  wire rx_checks_ok_s2 = rx_bx_ok_s2 & rx_win_ok_s2;
  wire rx_accept_s2 = rx_hdr_good_s2 & rx_checks_ok_s2 & ~cfg_force_hunt_i;
  wire rx_bx_error = rx_hdr_good_s2 & ~rx_checks_ok_s2 & ~cfg_force_hunt_i;

  // accepted frame and its slot
  reg rx_accept_q;
  reg [EPC_TAG_ADDR_W-1:0] rx_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_accept_q <= 1'b0;
      rx_slot_q   <= {EPC_TAG_ADDR_W{1'b0}};
    end else begin
      if (cfg_force_hunt_i) begin
        rx_accept_q <= 1'b0;
      end else if (rx_hdr_slot_s2) begin
        rx_accept_q <= rx_accept_s2;
      end
      if (rx_accept_s2) begin
        rx_slot_q <= rx_slot_s2;
      end
    end
  end

  // Tag write
  // The tag row is written in the cycle after acceptance, from flops, so the
  // RAM ports see no logic. The slot's valid bit is already clear by then,
  // and rx_slot_q holds the accepted slot until the next header.
  reg                    rx_tag_we_s3;
  reg [TAG_FIELDS_W-1:0] rx_tag_fields_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tag_we_s3 <= 1'b0;
    end else begin
      rx_tag_we_s3 <= rx_accept_s2;
    end
  end

  always @(posedge clk) begin
    rx_tag_fields_s3 <= {
      rx_hdr_epoch_s2, rx_hdr_degr_s2, rx_hdr_type_s2, rx_hdr_lane_s2, rx_hdr_bx_s2
    };
  end

  assign rx_tag_we_o = rx_tag_we_s3;
  assign rx_tag_waddr_o = rx_slot_q;
  assign rx_tag_wdata_o = {{TAG_PAD_W{1'b0}}, rx_tag_fields_s3};

  // last observed latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_last_latency_o <= {EPC_LAT_W{1'b0}};
    end else if (rx_hdr_seen_s2) begin
      rx_last_latency_o <= {rx_lat_bx_s2, rx_phase_s2};
    end
  end

  // --------------------------------------------------------------------------
  // Payload write
  // --------------------------------------------------------------------------
  // Words 2j+1 and 2j+2 go out together when the even word is in stage 1.
  // Writes stop once the main release has cleared the slot.
  reg  [EPC_SLOTS-1:0] rx_pending_q;

  wire [    ROW_W-1:0] rx_row = rx_pos_q[ROW_W:1] - 1'b1;
  wire                 rx_pair_pos = rx_in_lock & ~rx_pos_q[0] & ~rx_at_header;

  assign rx_buf_we_o = rx_pair_pos & rx_accept_q & rx_words_ok_q & rx_valid_s1 &
                       rx_pending_q[rx_slot_q] & ~cfg_force_hunt_i;
  assign rx_buf_waddr_o = {rx_slot_q, rx_row};
  assign rx_buf_wdata_o = {rx_data_s1, rx_data_s2};

  // --------------------------------------------------------------------------
  // CRC result delay
  // --------------------------------------------------------------------------
  // The result is held three cycles so that the valid bit moves on the edge
  // ending cycle t+4 for a CRC word at the pins in cycle t. A header accepted
  // into the same slot while the result is on its way cancels it, because the
  // slot then belongs to the later frame, whose rows are still being written.
  // A BCR that repeats a BX ID gives two consecutive frames one slot.
  wire                      rx_finish_s1 = rx_frame_end & rx_accept_q;

  reg                       rx_finish_s2;
  reg                       rx_finish_s3;
  reg                       rx_finish_s4;
  reg                       rx_pass_s2;
  reg                       rx_pass_s3;
  reg                       rx_pass_s4;
  reg  [EPC_TAG_ADDR_W-1:0] rx_fin_slot_s2;
  reg  [EPC_TAG_ADDR_W-1:0] rx_fin_slot_s3;
  reg  [EPC_TAG_ADDR_W-1:0] rx_fin_slot_s4;

  wire                      rx_retake_s1 = rx_accept_s2 & (rx_slot_q == rx_slot_s2);
  wire                      rx_retake_s2 = rx_accept_s2 & (rx_fin_slot_s2 == rx_slot_s2);
  wire                      rx_retake_s3 = rx_accept_s2 & (rx_fin_slot_s3 == rx_slot_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_finish_s2   <= 1'b0;
      rx_finish_s3   <= 1'b0;
      rx_finish_s4   <= 1'b0;
      rx_pass_s2     <= 1'b0;
      rx_pass_s3     <= 1'b0;
      rx_pass_s4     <= 1'b0;
      rx_fin_slot_s2 <= {EPC_TAG_ADDR_W{1'b0}};
      rx_fin_slot_s3 <= {EPC_TAG_ADDR_W{1'b0}};
      rx_fin_slot_s4 <= {EPC_TAG_ADDR_W{1'b0}};
    end else begin
      rx_finish_s2   <= rx_finish_s1 & ~rx_retake_s1;
      rx_finish_s3   <= rx_finish_s2 & ~rx_retake_s2;
      rx_finish_s4   <= rx_finish_s3 & ~rx_retake_s3;
      rx_pass_s2     <= rx_frame_pass;
      rx_pass_s3     <= rx_pass_s2;
      rx_pass_s4     <= rx_pass_s3;
      rx_fin_slot_s2 <= rx_slot_q;
      rx_fin_slot_s3 <= rx_fin_slot_s2;
      rx_fin_slot_s4 <= rx_fin_slot_s3;
    end
  end

  // --------------------------------------------------------------------------
  // Slot valid and pending
  // --------------------------------------------------------------------------
  // Priority, lowest first: CRC result, header acceptance, main clear and
  // flush. A flush follows a setup write that moved the timeline by a cycle,
  // so it also drops the header accepted in that cycle.
  reg [EPC_SLOTS-1:0] rx_valid_q;
  reg rx_flush_q;

  wire [EPC_SLOTS-1:0] rx_main_mask = (bxt_offset_i == MAIN_CHECK) ?
      SLOT_ONE << bxt_main_seq_i : {EPC_SLOTS{1'b0}};
  wire [EPC_SLOTS-1:0] rx_accept_mask = rx_accept_s2 ? SLOT_ONE << rx_slot_s2 : {EPC_SLOTS{1'b0}};
  wire [EPC_SLOTS-1:0] rx_finish_mask = rx_finish_s4 ?
      SLOT_ONE << rx_fin_slot_s4 : {EPC_SLOTS{1'b0}};
  wire [EPC_SLOTS-1:0] rx_set_mask = rx_pass_s4 ? rx_finish_mask & rx_pending_q : {EPC_SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q   <= {EPC_SLOTS{1'b0}};
      rx_pending_q <= {EPC_SLOTS{1'b0}};
      rx_flush_q   <= 1'b0;
    end else begin
      rx_flush_q <= cfg_flush_i;
      if (rx_flush_q) begin
        rx_valid_q   <= {EPC_SLOTS{1'b0}};
        rx_pending_q <= {EPC_SLOTS{1'b0}};
      end else begin
        rx_valid_q   <= (rx_valid_q | rx_set_mask) & ~rx_accept_mask & ~rx_main_mask;
        rx_pending_q <= ((rx_pending_q & ~rx_finish_mask) | rx_accept_mask) & ~rx_main_mask;
      end
    end
  end

  assign rx_slot_valid_o = rx_valid_q;

  // --------------------------------------------------------------------------
  // Error counters
  // --------------------------------------------------------------------------
  epc_rx_counter u_cnt_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(cfg_cnt_clear_i[0]),
      .incr_i (rx_crc_error),
      .count_o(rx_cnt_crc_o)
  );

  epc_rx_counter u_cnt_bx (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(cfg_cnt_clear_i[1]),
      .incr_i (rx_bx_error),
      .count_o(rx_cnt_bx_o)
  );

  epc_rx_counter u_cnt_lock (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(cfg_cnt_clear_i[2]),
      .incr_i (rx_lock_drop),
      .count_o(rx_cnt_lock_o)
  );

endmodule
