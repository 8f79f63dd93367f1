// ============================================================================
// epc_bx_timer_formal.sv : BX timer timeline against its rules
// ============================================================================

module epc_bx_timer_formal (
    input logic       clk,
    input logic       rst_n,
    input logic        bcr_i,
    input logic [11:0] orbit_len,
    input logic [ 3:0] cfg_release_phase_i,
    input logic        cfg_setup_moved_i
);

  // --------------------------------------------------------------------------
  // Setup at legal values
  // --------------------------------------------------------------------------
  // Flops without reset or input start at any value and keep it. ORBIT_LEN
  // can change in any cycle, as a write to it does.
  logic [11:0] bcr_offset;
  logic [ 4:0] h_left;
  logic [ 4:0] h_down;
  logic [ 4:0] align;

  always_ff @(posedge clk) begin
    bcr_offset <= bcr_offset;
    h_left     <= h_left;
    h_down     <= h_down;
    align      <= align;
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // The timer takes the orbit length off a BX ID once, so ORBIT_LEN never
  // drops to half the lead BX ID or below. A BCR on the wrap is judged with
  // the length of the cycle before bcr_late, so no write completes then.
  logic [11:0] past_orbit_q;
  logic        bcr_on_wrap;

  always_comb begin
    assume (rst_n == !init_q);
    assume (orbit_len >= 12'd64);
    assume (bcr_offset < orbit_len);
    assume ({1'b0, u_dut.bxt_bx_q} < {orbit_len, 1'b0});
    assume (!bcr_on_wrap || !rst_n || orbit_len == past_orbit_q);
    assume (h_left <= h_down && h_down < align);
    assume (cfg_release_phase_i <= 4'd9);
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic [ 3:0] phase;
  logic [11:0] bx;
  logic [15:0] offsets;
  logic [ 2:0] select;
  logic [11:0] left_bx;
  logic [ 4:0] left_seq;
  logic [11:0] down_bx;
  logic [ 4:0] down_seq;
  logic [11:0] main_bx;
  logic [ 4:0] main_seq;
  logic [ 3:0] tag_re;
  logic [19:0] tag_raddr;
  logic [ 3:0] offset;
  logic [11:0] cfg_left_bx;
  logic [ 4:0] cfg_left_seq;
  logic [ 4:0] cfg_down_seq;
  logic [ 4:0] cfg_main_seq;
  logic [ 3:0] rx_phase;
  logic [11:0] rx_bx;
  logic [ 3:0] rx_offset;
  logic [11:0] rx_main_bx;
  logic [ 4:0] rx_main_seq;
  logic        disturbed;
  logic        discard;
  logic        restart;
  logic        bcr_error;
  logic        synced;

  epc_bx_timer #(
      .RX_COPIES(1)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bcr_i              (bcr_i),
      .cfg_orbit_len_i    (orbit_len),
      .cfg_bcr_offset_i   (bcr_offset),
      .cfg_h_left_i       (h_left),
      .cfg_h_down_i       (h_down),
      .cfg_align_i        (align),
      .cfg_release_phase_i(cfg_release_phase_i),
      .cfg_setup_moved_i  (cfg_setup_moved_i),
      .bxt_phase_o        (phase),
      .bxt_bx_o           (bx),
      .bxt_aln_offsets_o  (offsets),
      .bxt_aln_odd_o      (),
      .bxt_select_o       (select),
      .bxt_left_bx_o      (left_bx),
      .bxt_left_seq_o     (left_seq),
      .bxt_down_bx_o      (down_bx),
      .bxt_down_seq_o     (down_seq),
      .bxt_main_bx_o      (main_bx),
      .bxt_main_seq_o     (main_seq),
      .bxt_tag_re_o       (tag_re),
      .bxt_tag_raddr_o    (tag_raddr),
      .bxt_cfg_offset_o   (offset),
      .bxt_cfg_left_bx_o  (cfg_left_bx),
      .bxt_cfg_left_seq_o (cfg_left_seq),
      .bxt_cfg_down_seq_o (cfg_down_seq),
      .bxt_cfg_main_seq_o (cfg_main_seq),
      .bxt_rx_phase_o     (rx_phase),
      .bxt_rx_bx_o        (rx_bx),
      .bxt_rx_offset_o    (rx_offset),
      .bxt_rx_main_bx_o   (rx_main_bx),
      .bxt_rx_main_seq_o  (rx_main_seq),
      .bxt_disturbed_o    (disturbed),
      .bxt_discard_o      (discard),
      .bxt_restart_o      (restart),
      .bxt_bcr_error_o    (bcr_error),
      .bxt_synced_o       (synced)
  );

  // --------------------------------------------------------------------------
  // Reference arithmetic
  // --------------------------------------------------------------------------
  function automatic logic [11:0] bx_after(input logic [11:0] value, input logic [11:0] orbit);
    return ({1'b0, value} + 13'd1 >= {1'b0, orbit}) ? 12'd0 : value + 12'd1;
  endfunction

  // (value - delay) mod orbit for a value below twice the orbit
  function automatic logic [11:0] point_bx(input logic [11:0] value, input logic [4:0] delay,
                                           input logic [11:0] orbit);
    logic [12:0] diff;
    diff = {1'b0, value} - {8'd0, delay};
    if (diff[12]) return diff[11:0] + orbit;
    if (diff >= {1'b0, orbit}) return diff[11:0] - orbit;
    return diff[11:0];
  endfunction

  // A pulse on the pin in cycle t restarts the timeline in t + 3, so it is
  // seen here two cycles late, as bcr_late.
  logic [1:0] bcr_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcr_pipe_q <= 2'b00;
    else bcr_pipe_q <= {bcr_pipe_q[0], bcr_i};
  end

  wire bcr_late = bcr_pipe_q[1];

  assign bcr_on_wrap = bcr_late && phase == 4'd9;

  // A BCR on the timer's own wrap with the matching offset changes nothing.
  wire natural = phase == 4'd9 && bx_after(bx, orbit_len) == bcr_offset;
  wire jump = bcr_late && !natural;

  // crossing sequence, advanced whenever the phase restarts
  logic [4:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_q <= 5'd0;
    else if (bcr_late || phase == 4'd9) seq_q <= seq_q + 5'd1;
  end

  // Disturbed window, one cycle behind the timer's count: every BCR that
  // moves the timeline, the first one included, or a setup write while synced
  // loads 32, and every offset 0 takes one.
  localparam logic [5:0] DISTURB = 6'd32;

  logic [5:0] count_q;
  logic       loads_q;

  wire        loads = jump || (cfg_setup_moved_i && synced);
  wire  [5:0] count = loads_q ? DISTURB : count_q;
  wire        pending = count != 6'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 6'd0;
      loads_q <= 1'b0;
    end else begin
      count_q <= (offset == 4'd0) ? count - {5'd0, pending} : count;
      loads_q <= loads;
    end
  end

  // previous cycle
  logic        past_valid_q;
  logic        past_bcr_late_q;
  logic        past_jump_q;
  logic        past_error_q;
  logic [ 3:0] past_phase_q;
  logic [11:0] past_bx_q;
  logic [ 3:0] past_offset_q;
  logic [ 3:0] past_release_q;
  logic [ 3:0] past2_release_q;
  logic        past_synced_q;
  logic        past_disturbed_q;
  logic        past_moved_q;
  logic        past_tag_re_q;
  logic [ 4:0] past_tag_raddr_q;
  logic [11:0] past_left_bx_q;
  logic [11:0] past_down_bx_q;
  logic [11:0] past_main_bx_q;
  logic [ 4:0] past_left_seq_q;
  logic [ 4:0] past_down_seq_q;
  logic [ 4:0] past_main_seq_q;
  logic [ 5:0] past_count_q;
  logic [ 4:0] past_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_bcr_late_q  <= bcr_late;
    past_jump_q      <= jump;
    past_error_q     <= jump && synced;
    past_phase_q     <= phase;
    past_bx_q        <= bx;
    past_offset_q    <= offset;
    past_release_q   <= cfg_release_phase_i;
    past2_release_q  <= past_release_q;
    past_synced_q    <= synced;
    past_disturbed_q <= disturbed;
    past_moved_q     <= cfg_setup_moved_i;
    past_tag_re_q    <= tag_re[0];
    past_tag_raddr_q <= tag_raddr[4:0];
    past_left_bx_q   <= left_bx;
    past_down_bx_q   <= down_bx;
    past_main_bx_q   <= main_bx;
    past_left_seq_q  <= left_seq;
    past_down_seq_q  <= down_seq;
    past_main_seq_q  <= main_seq;
    past_count_q     <= u_dut.bxt_disturb_count_q;
    past_seq_q       <= u_dut.bxt_seq_q;
    past_orbit_q     <= orbit_len;
  end

  // Cycles since ORBIT_LEN changed. A step with the new length comes within
  // ten cycles, so a BX ID left above a shorter orbit is gone by then.
  localparam logic [3:0] ORBIT_SETTLED = 4'd10;

  logic [3:0] orbit_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) orbit_age_q <= ORBIT_SETTLED;
    else if (orbit_len != past_orbit_q) orbit_age_q <= 4'd1;
    else if (orbit_age_q != ORBIT_SETTLED) orbit_age_q <= orbit_age_q + 4'd1;
  end

  wire orbit_settled = orbit_age_q == ORBIT_SETTLED && orbit_len == past_orbit_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_phase_range : assert (phase <= 4'd9);
      if (orbit_settled) begin
        a_bx_range : assert (bx < orbit_len);
      end
      a_offset_range : assert (offset <= 4'd10);
      a_offset_copies : assert (offsets == {4{offset}});
      a_select_order : assert (select == {offset == 4'd9, offset == 4'd2, offset == 4'd1});
      a_tag_copies : assert (tag_re == {4{tag_re[0]}} && tag_raddr == {4{tag_raddr[4:0]}});
      a_cfg_copies :
      assert (cfg_left_bx == left_bx && cfg_left_seq == left_seq && cfg_down_seq == down_seq &&
              cfg_main_seq == main_seq);
      a_rx_copies :
      assert (rx_phase == phase && rx_bx == bx && rx_offset == offset && rx_main_bx == main_bx &&
              rx_main_seq == main_seq);
    end

    if (rst_n && past_valid_q) begin
      // Phase and orbit wrap. The step into a cycle wraps at the orbit length
      // of the cycle before, so a write decides the steps from w + 2 on.
      a_phase_step :
      assert (phase == ((past_bcr_late_q || past_phase_q == 4'd9) ? 4'd0 : past_phase_q + 4'd1));
      a_bx_step :
      assert (bx == (past_bcr_late_q ? bcr_offset : (past_phase_q == 4'd9) ? bx_after(
          past_bx_q, past_orbit_q
      ) : past_bx_q));

      // The reference count and sequence run one cycle behind the lead
      // registers of the timer.
      a_count_lemma : assert (count_q == past_count_q);
      a_seq_lemma : assert (seq_q == past_seq_q);

      // BCR
      a_synced : assert (synced == (past_synced_q || past_bcr_late_q));
      a_restart : assert (restart == past_jump_q);
      a_bcr_error : assert (bcr_error == past_error_q);

      // schedule offset, with the wait of a new release phase taken by the
      // lead timeline a cycle ahead
      if (!past_jump_q && past_offset_q < 4'd9) begin
        a_offset_step : assert (offset == past_offset_q + 4'd1);
      end
      if (!past_jump_q && past_offset_q >= 4'd9) begin
        a_offset_restart : assert (offset == 4'd0 || offset == 4'd10);
      end
      if (past_offset_q == 4'd10 && offset == 4'd0) begin
        a_wait_end : assert (phase == past2_release_q);
      end
      if (offset == 4'd10) begin
        a_wait_entry : assert (!past_jump_q && past_offset_q >= 4'd9);
      end

      // tag reads: main before every offset 0, left at 0, down at 7
      a_tag_strobe :
      assert (past_tag_re_q == (past_offset_q == 4'd0 || past_offset_q == 4'd7 || offset == 4'd0));
      if (offset == 4'd0) begin
        a_tag_main : assert (past_tag_raddr_q == main_seq);
      end else if (past_offset_q == 4'd0) begin
        a_tag_left : assert (past_tag_raddr_q == past_left_seq_q);
      end else if (past_offset_q == 4'd7) begin
        a_tag_down : assert (past_tag_raddr_q == past_down_seq_q);
      end

      // disturbed crossings, and every one before the first BCR
      if (offset == 4'd0) begin
        a_disturbed : assert (disturbed == (pending || !synced));
      end else begin
        a_disturbed_hold : assert (disturbed == past_disturbed_q);
      end

      // discard in the cycle after a moving setup write
      a_discard : assert (discard == past_moved_q);

      // read points
      if (offset == 4'd0) begin
        a_left_point :
        assert (left_bx == point_bx(bx, h_left, past_orbit_q) && left_seq == seq_q - h_left);
        a_down_point :
        assert (down_bx == point_bx(bx, h_down, past_orbit_q) && down_seq == seq_q - h_down);
        a_main_point :
        assert (main_bx == point_bx(bx, align, past_orbit_q) && main_seq == seq_q - align);
      end else begin
        a_points_hold :
        assert (left_bx == past_left_bx_q && down_bx == past_down_bx_q &&
                                main_bx == past_main_bx_q && left_seq == past_left_seq_q &&
                                down_seq == past_down_seq_q && main_seq == past_main_seq_q);
      end
    end

    // The first schedule crossing out of reset is flagged, and its points and
    // left tag read hold the load of BX ID 0 and sequence 0 with the reset
    // setup (ORBIT_LEN 3564, H_LEFT 1, H_DOWN 2, ALIGN 4).
    if (rst_n && !past_valid_q) begin
      a_disturbed_reset : assert (disturbed);
      a_discard_reset : assert (!discard);
      a_timeline_reset : assert (phase == 4'd0 && bx == 12'd0 && offset == 4'd0);
      a_points_reset :
      assert (left_bx == 12'd3563 && down_bx == 12'd3562 && main_bx == 12'd3560 &&
              left_seq == 5'd31 && down_seq == 5'd30 && main_seq == 5'd28);
      a_tag_reset : assert (tag_re[0] && tag_raddr[4:0] == left_seq);
    end
  end

  // orbit wrap and a clean release after BCR
  always_comb begin
    if (rst_n && past_valid_q) begin
      c_orbit_wrap :
      cover (synced && !past_bcr_late_q && past_bx_q == orbit_len - 12'd1 && bx == 12'd0);
      c_orbit_lowered :
      cover (!past_bcr_late_q && past_phase_q == 4'd9 && past_bx_q >= past_orbit_q && bx == 12'd0);
      c_clean_release : cover (offset == 4'd0 && synced && !disturbed);
      c_first_jump : cover (past_jump_q && !past_synced_q);
    end
  end

endmodule
