// ============================================================================
// epc_bx_timer_formal.sv : BX timer timeline against its rules
// ============================================================================

module epc_bx_timer_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       bcr_i,
    input logic [3:0] cfg_release_phase_i,
    input logic       cfg_setup_moved_i
);

  // --------------------------------------------------------------------------
  // Setup held constant at legal values
  // --------------------------------------------------------------------------
  // Flops without reset or input start at any value and keep it.
  logic [11:0] orbit_len;
  logic [11:0] bcr_offset;
  logic [ 4:0] h_left;
  logic [ 4:0] h_down;
  logic [ 4:0] align;

  always_ff @(posedge clk) begin
    orbit_len  <= orbit_len;
    bcr_offset <= bcr_offset;
    h_left     <= h_left;
    h_down     <= h_down;
    align      <= align;
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    assume (rst_n == !init_q);
    assume (orbit_len >= 12'd64);
    assume (bcr_offset < orbit_len);
    assume (h_left <= h_down && h_down < align);
    assume (cfg_release_phase_i <= 4'd9);
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic [ 3:0] phase;
  logic [11:0] bx;
  logic [ 3:0] offset;
  logic [ 2:0] select;
  logic [11:0] left_bx;
  logic [ 4:0] left_seq;
  logic [11:0] down_bx;
  logic [ 4:0] down_seq;
  logic [11:0] main_bx;
  logic [ 4:0] main_seq;
  logic [ 4:0] main_seq_next;
  logic        start_next;
  logic        disturbed;
  logic        restart;
  logic        bcr_error;
  logic        synced;

  epc_bx_timer u_dut (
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
      .bxt_offset_o       (offset),
      .bxt_select_o       (select),
      .bxt_left_bx_o      (left_bx),
      .bxt_left_seq_o     (left_seq),
      .bxt_down_bx_o      (down_bx),
      .bxt_down_seq_o     (down_seq),
      .bxt_main_bx_o      (main_bx),
      .bxt_main_seq_o     (main_seq),
      .bxt_main_seq_next_o(main_seq_next),
      .bxt_start_next_o   (start_next),
      .bxt_disturbed_o    (disturbed),
      .bxt_restart_o      (restart),
      .bxt_bcr_error_o    (bcr_error),
      .bxt_synced_o       (synced)
  );

  // --------------------------------------------------------------------------
  // Reference arithmetic
  // --------------------------------------------------------------------------
  function automatic logic [11:0] bx_after(input logic [11:0] value);
    return ({1'b0, value} + 13'd1 >= {1'b0, orbit_len}) ? 12'd0 : value + 12'd1;
  endfunction

  function automatic logic [11:0] point_bx(input logic [11:0] value, input logic [4:0] delay);
    return (value >= {7'd0, delay}) ? value - {7'd0, delay} : value + orbit_len - {7'd0, delay};
  endfunction

  // crossing sequence, advanced whenever the phase restarts
  logic [4:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_q <= 5'd0;
    else if (bcr_i || phase == 4'd9) seq_q <= seq_q + 5'd1;
  end

  // previous cycle
  logic        past_valid_q;
  logic        past_bcr_q;
  logic        past_start_next_q;
  logic [ 3:0] past_phase_q;
  logic [11:0] past_bx_q;
  logic [ 3:0] past_offset_q;
  logic [ 3:0] past_release_q;
  logic        past_synced_q;
  logic [11:0] past_left_bx_q;
  logic [11:0] past_down_bx_q;
  logic [11:0] past_main_bx_q;
  logic [ 4:0] past_left_seq_q;
  logic [ 4:0] past_down_seq_q;
  logic [ 4:0] past_main_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_bcr_q        <= bcr_i;
    past_start_next_q <= start_next;
    past_phase_q      <= phase;
    past_bx_q         <= bx;
    past_offset_q     <= offset;
    past_release_q    <= cfg_release_phase_i;
    past_synced_q     <= synced;
    past_left_bx_q    <= left_bx;
    past_down_bx_q    <= down_bx;
    past_main_bx_q    <= main_bx;
    past_left_seq_q   <= left_seq;
    past_down_seq_q   <= down_seq;
    past_main_seq_q   <= main_seq;
  end

  // A BCR on the timer's own wrap with the matching offset changes nothing.
  wire past_natural = past_phase_q == 4'd9 && bx_after(past_bx_q) == bcr_offset;
  wire past_jump = past_bcr_q && !past_natural;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_phase_range : assert (phase <= 4'd9);
      a_bx_range : assert (bx < orbit_len);
      a_offset_range : assert (offset <= 4'd10);
      a_select_order : assert (select == {offset == 4'd9, offset == 4'd2, offset == 4'd1});
      a_main_seq_next : assert (main_seq_next == seq_q + {4'd0, bcr_i || phase == 4'd9} - align);
    end

    if (rst_n && past_valid_q) begin
      // phase and orbit wrap
      a_phase_step :
      assert (phase == ((past_bcr_q || past_phase_q == 4'd9) ? 4'd0 : past_phase_q + 4'd1));
      a_bx_step :
      assert (bx == (past_bcr_q ? bcr_offset : (past_phase_q == 4'd9) ? bx_after(
          past_bx_q
      ) : past_bx_q));

      // BCR
      a_synced : assert (synced == (past_synced_q || past_bcr_q));
      a_bcr_error : assert (bcr_error == (past_bcr_q && past_synced_q && !past_natural));

      // schedule offset, with the wait of a new release phase
      a_start_next : assert ((offset == 4'd0) == past_start_next_q);
      if (!past_jump && past_offset_q < 4'd9) begin
        a_offset_step : assert (offset == past_offset_q + 4'd1);
      end
      if (!past_jump && past_offset_q >= 4'd9) begin
        a_offset_restart : assert (offset == 4'd0 || offset == 4'd10);
      end
      if (past_offset_q == 4'd10 && offset == 4'd0) begin
        a_wait_end : assert (phase == past_release_q);
      end
      if (offset == 4'd10) begin
        a_wait_entry : assert (!past_jump && past_offset_q >= 4'd9);
      end

      // read points
      if (offset == 4'd0) begin
        a_left_point : assert (left_bx == point_bx(bx, h_left) && left_seq == seq_q - h_left);
        a_down_point : assert (down_bx == point_bx(bx, h_down) && down_seq == seq_q - h_down);
        a_main_point : assert (main_bx == point_bx(bx, align) && main_seq == seq_q - align);
      end else begin
        a_points_hold :
        assert (left_bx == past_left_bx_q && down_bx == past_down_bx_q &&
                                main_bx == past_main_bx_q && left_seq == past_left_seq_q &&
                                down_seq == past_down_seq_q && main_seq == past_main_seq_q);
      end
    end
  end

endmodule
