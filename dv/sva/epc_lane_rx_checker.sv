// ============================================================================
// epc_lane_rx_checker.sv : lane receiver assertions
// ============================================================================

module epc_lane_rx_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] bxt_offset_i,
    input logic [11:0] bxt_main_bx_i,
    input logic [ 4:0] bxt_main_seq_i,
    input logic [11:0] cfg_orbit_len_i,
    input logic [ 2:0] cfg_cnt_clear_i,
    input logic        rx_buf_we_o,
    input logic [ 6:0] rx_buf_waddr_o,
    input logic        rx_tag_we_o,
    input logic [ 4:0] rx_tag_waddr_o,
    input logic [11:0] rx_tag_wdata_bx,
    input logic [31:0] rx_slot_valid_o,
    input logic [31:0] rx_pending_q,
    input logic        rx_flush_q,
    input logic [ 1:0] rx_sync_state_o,
    input logic [15:0] rx_cnt_crc_o,
    input logic [15:0] rx_cnt_bx_o,
    input logic [15:0] rx_cnt_lock_o,
    input logic        rx_lock_loss_o
);

  localparam logic [1:0] SYNC_HUNT = 2'd0;
  localparam logic [1:0] SYNC_LOCKED = 2'd2;
  localparam logic [1:0] SYNC_ILLEGAL = 2'd3;
  localparam logic [3:0] MAIN_CHECK = 4'd0;
  localparam int FRAME_CYCLES = 10;

  // --------------------------------------------------------------------------
  // Sync state
  // --------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sync_state_o != SYNC_ILLEGAL);

  a_lock_loss_hunt :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_lock_loss_o |-> rx_sync_state_o == SYNC_HUNT);

  a_writes_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_buf_we_o || rx_tag_we_o |-> rx_sync_state_o == SYNC_LOCKED);

  // --------------------------------------------------------------------------
  // Slot bookkeeping
  // --------------------------------------------------------------------------
  // Tag write
  // The row of a header accepted in cycle c is written in c + 1. Its slot is
  // the main sequence of c plus the distance of the written BX ID from the
  // main BX ID of c, wrapped at the orbit length of the header's stage 1.
  // The main BX loaded before an ORBIT_LEN write can lie at or above the new
  // length, so the distance is reduced as often as it takes. The copy of the
  // orbit length here has no reset and starts at zero in the chain, where the
  // loops would never end.
  function automatic logic [12:0] ahead_of(logic [11:0] tag_bx, logic [11:0] main_bx,
                                           logic [11:0] orbit);
    int diff;
    if (orbit == 12'd0) return 13'd0;
    diff = int'(tag_bx) - int'(main_bx);
    while (diff < 0) diff = diff + int'(orbit);
    while (diff >= int'(orbit)) diff = diff - int'(orbit);
    return 13'(diff);
  endfunction

  logic [11:0] main_bx_q;
  logic [ 4:0] main_seq_q;
  logic [11:0] orbit_q;
  logic [11:0] orbit_qq;
  logic [12:0] tag_ahead;

  always_ff @(posedge clk) begin
    main_bx_q  <= bxt_main_bx_i;
    main_seq_q <= bxt_main_seq_i;
    orbit_q    <= cfg_orbit_len_i;
    orbit_qq   <= orbit_q;
  end

  assign tag_ahead = ahead_of(rx_tag_wdata_bx, main_bx_q, orbit_qq);

  a_tag_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tag_we_o |-> rx_tag_waddr_o == main_seq_q + tag_ahead[4:0]);

  a_tag_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tag_we_o |-> tag_ahead >= 13'd1 && tag_ahead <= 13'd31);

  // The row is written while its slot is invalid and pending, and a read of
  // it in the write cycle returns the old row. That read is harmless only if
  // the slot stays invalid over the next edge.
  a_tag_slot_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tag_we_o && !$past(
      rx_flush_q
  ) |-> rx_pending_q[rx_tag_waddr_o]);

  a_tag_slot_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tag_we_o |-> !rx_slot_valid_o[rx_tag_waddr_o]);

  a_tag_slot_stays_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tag_we_o |=> !rx_slot_valid_o[$past(
      rx_tag_waddr_o
  )]);

  a_buf_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_buf_we_o |-> rx_pending_q[rx_buf_waddr_o[6:2]]);

  // payload rows of a frame in order, without gaps
  a_buf_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_buf_we_o && rx_buf_waddr_o[1:0] != 2'd0
      |-> $past(
      rx_buf_we_o, 2
  ) && $past(
      rx_buf_waddr_o, 2
  ) == rx_buf_waddr_o - 7'd1);

  a_valid_rise_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_slot_valid_o & ~$past(
      rx_slot_valid_o
  ) & ~$past(
      rx_pending_q
  )) == '0);

  // A slot turns valid eleven cycles after the tag write of its own frame
  // (header at the pins in t - 9, tag row in t - 6, CRC word in t, valid seen
  // in t + 5), and only if no later header has been written into it since.
  logic [3:0] slot_age_q[32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 32; slot++) slot_age_q[slot] <= 4'd15;
    end else begin
      for (int slot = 0; slot < 32; slot++) begin
        if (rx_tag_we_o && rx_tag_waddr_o == 5'(slot)) slot_age_q[slot] <= 4'd1;
        else if (slot_age_q[slot] != 4'd15) slot_age_q[slot] <= slot_age_q[slot] + 4'd1;
      end
    end
  end

  logic [31:0] own_frame;

  always_comb begin
    for (int slot = 0; slot < 32; slot++) own_frame[slot] = slot_age_q[slot] == 4'd11;
  end

  a_valid_own_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_slot_valid_o & ~$past(
      rx_slot_valid_o
  ) & ~own_frame) == '0);

  a_valid_pending_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_slot_valid_o & rx_pending_q) == '0);

  a_main_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      bxt_offset_i == MAIN_CHECK
      |=> !rx_slot_valid_o[$past(
      bxt_main_seq_i
  )] && !rx_pending_q[$past(
      bxt_main_seq_i
  )]);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_flush_q |=> rx_slot_valid_o == '0 && rx_pending_q == '0);

  // at most one header accepted per frame period
  int unsigned tag_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_gap <= FRAME_CYCLES;
    end else if (rx_tag_we_o) begin
      tag_gap <= 1;
    end else if (tag_gap < FRAME_CYCLES) begin
      tag_gap <= tag_gap + 1;
    end
  end

  a_tag_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tag_we_o |-> tag_gap >= FRAME_CYCLES);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  a_cnt_crc_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cnt_clear_i[0] |=> rx_cnt_crc_o == '0);

  a_cnt_crc_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_cnt_clear_i[0]
      |=> rx_cnt_crc_o == $past(
      rx_cnt_crc_o
  ) || rx_cnt_crc_o == $past(
      rx_cnt_crc_o
  ) + 16'd1);

  a_cnt_bx_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cnt_clear_i[1] |=> rx_cnt_bx_o == '0);

  a_cnt_bx_step :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_cnt_clear_i[1] |=> rx_cnt_bx_o == $past(
      rx_cnt_bx_o
  ) || rx_cnt_bx_o == $past(
      rx_cnt_bx_o
  ) + 16'd1);

  a_cnt_lock_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_cnt_clear_i[2] |=> rx_cnt_lock_o == '0);

  a_cnt_lock_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_cnt_clear_i[2]
      |=> rx_cnt_lock_o == $past(
      rx_cnt_lock_o
  ) || rx_cnt_lock_o == $past(
      rx_cnt_lock_o
  ) + 16'd1);

  a_cnt_lock_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rx_cnt_lock_o != $past(
      rx_cnt_lock_o
  ) && rx_cnt_lock_o != '0 |-> rx_lock_loss_o);

endmodule

bind epc_lane_rx epc_lane_rx_checker u_lane_rx_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .bxt_offset_i   (bxt_offset_i),
    .bxt_main_bx_i  (bxt_main_bx_i),
    .bxt_main_seq_i (bxt_main_seq_i),
    .cfg_orbit_len_i(cfg_orbit_len_i),
    .cfg_cnt_clear_i(cfg_cnt_clear_i),
    .rx_buf_we_o    (rx_buf_we_o),
    .rx_buf_waddr_o (rx_buf_waddr_o),
    .rx_tag_we_o    (rx_tag_we_o),
    .rx_tag_waddr_o (rx_tag_waddr_o),
    .rx_tag_wdata_bx(rx_tag_wdata_o[11:0]),
    .rx_slot_valid_o(rx_slot_valid_o),
    .rx_pending_q   (rx_pending_q),
    .rx_flush_q     (rx_flush_q),
    .rx_sync_state_o(rx_sync_state_o),
    .rx_cnt_crc_o   (rx_cnt_crc_o),
    .rx_cnt_bx_o    (rx_cnt_bx_o),
    .rx_cnt_lock_o  (rx_cnt_lock_o),
    .rx_lock_loss_o (rx_lock_loss_o)
);
