// ============================================================================
// epc_bx_timer_checker.sv : BX timer timeline assertions
// ============================================================================

module epc_bx_timer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bcr_i,
    input logic [11:0] cfg_orbit_len_i,
    input logic [11:0] cfg_bcr_offset_i,
    input logic [ 4:0] cfg_h_left_i,
    input logic [ 4:0] cfg_h_down_i,
    input logic [ 4:0] cfg_align_i,
    input logic [ 3:0] cfg_release_phase_i,
    input logic        cfg_setup_moved_i,
    input logic [ 3:0] phase,
    input logic [11:0] bx,
    input logic [ 4:0] lead_seq,
    input logic [ 3:0] offset,
    input logic [ 3:0] lead_release,
    input logic [ 2:0] select,
    input logic        start,
    input logic [11:0] left_bx,
    input logic [ 4:0] left_seq,
    input logic [11:0] down_bx,
    input logic [ 4:0] down_seq,
    input logic [11:0] main_bx,
    input logic [ 4:0] main_seq,
    input logic        disturbed,
    input logic        discard,
    input logic        restart,
    input logic        bcr_error,
    input logic        synced
);

  default clocking cb @(posedge clk);
  endclocking

  localparam logic [3:0] OFFSET_WAIT = 4'd10;

  // reset values of ORBIT_LEN and DELAY
  localparam logic [11:0] RST_ORBIT_LEN = 12'd3564;
  localparam logic [4:0] RST_H_LEFT = 5'd1;
  localparam logic [4:0] RST_H_DOWN = 5'd2;
  localparam logic [4:0] RST_ALIGN = 5'd4;

  // --------------------------------------------------------------------------
  // Reference arithmetic
  // --------------------------------------------------------------------------
  function automatic logic [11:0] point_bx(logic [11:0] local_bx, logic [4:0] delay,
                                           logic [11:0] orbit);
    int diff;
    if (orbit == 12'd0) return 12'd0;
    diff = int'(local_bx) - int'(delay);
    while (diff < 0) diff = diff + int'(orbit);
    while (diff >= int'(orbit)) diff = diff - int'(orbit);
    return 12'(diff);
  endfunction

  function automatic logic [11:0] bx_after(logic [11:0] local_bx, logic [11:0] orbit);
    return (int'(local_bx) + 1 >= int'(orbit)) ? 12'd0 : local_bx + 12'd1;
  endfunction

  function automatic logic [3:0] next_of(logic [3:0] value);
    return (value == 4'd9) ? 4'd0 : value + 4'd1;
  endfunction

  // high from the second cycle after reset, kept off rst_n's data path
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // The units' timeline is the lead registers one cycle later.
  logic [4:0] seq;
  logic [3:0] release_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq           <= 5'd0;
      release_phase <= 4'd0;
    end else begin
      seq           <= lead_seq;
      release_phase <= lead_release;
    end
  end

  // A pulse on the pin in cycle t acts on the lead timeline in t + 1, which
  // the units see in t + 2 (bcr_late) and which restarts them in t + 3.
  logic [1:0] bcr_pipe_q;
  logic       bcr_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcr_pipe_q <= 2'b00;
    else bcr_pipe_q <= {bcr_pipe_q[0], bcr_i};
  end

  assign bcr_late = bcr_pipe_q[1];

  // The lead decides with the setup values of the cycle before bcr_late.
  logic natural_late;
  logic jump_late;
  logic jump_late_q;
  logic error_late_q;

  assign natural_late = phase == 4'd9 && bx_after(bx, $past(cfg_orbit_len_i)) == $past(
      cfg_bcr_offset_i
  );
  assign jump_late = bcr_late && !natural_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_late_q  <= 1'b0;
      error_late_q <= 1'b0;
    end else begin
      jump_late_q  <= jump_late;
      error_late_q <= jump_late && synced;
    end
  end

  logic setup_stable;
  assign setup_stable = $stable(
      cfg_orbit_len_i
  ) && $stable(
      cfg_h_left_i
  ) && $stable(
      cfg_h_down_i
  ) && $stable(
      cfg_align_i
  ) && $stable(
      cfg_release_phase_i
  );

  // --------------------------------------------------------------------------
  // Phase, BX and sequence
  // --------------------------------------------------------------------------
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase < 4'd10);

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_late |=> phase == next_of($past(phase)));

  // BCR_OFFSET is taken in the cycle after the pulse
  a_bcr_restart :
  assert property (@(posedge clk) disable iff (!rst_n) bcr_late |=> phase == 4'd0 && bx == $past(
      cfg_bcr_offset_i, 2
  ) && seq == $past(
      seq
  ) + 5'd1);

  a_bx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_late && phase != 4'd9 |=> $stable(
      bx
  ) && $stable(
      seq
  ));

  // The step into cycle n wraps at the orbit length of cycle n - 1, so a
  // write that completes in n - 2 or earlier decides it (w + 2).
  a_bx_step :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_late && phase == 4'd9 |=> bx == bx_after(
      $past(bx), $past(cfg_orbit_len_i)
  ) && seq == $past(
      seq
  ) + 5'd1);

  // --------------------------------------------------------------------------
  // Schedule offset
  // --------------------------------------------------------------------------
  // A new release phase is taken after offset 9, through a wait that ends in
  // the first cycle of the new phase. A BCR that moves the timeline takes it
  // at once.
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_release_phase_i < 4'd10 |-> offset < 4'd10 || offset == OFFSET_WAIT);

  a_offset_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && !bcr_late && offset < 4'd9 |=> offset == $past(offset) + 4'd1);

  a_offset_last :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !bcr_late && offset == 4'd9
      |=> offset == ((release_phase == $past(cfg_release_phase_i, 2)) ? 4'd0 : OFFSET_WAIT));

  a_offset_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_late && offset == OFFSET_WAIT |=>
      offset == ((phase == $past(cfg_release_phase_i, 2)) ? 4'd0 : OFFSET_WAIT));

  a_offset_phase :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && offset != OFFSET_WAIT |->
      offset == 4'((int'(phase) + 10 - int'(release_phase)) % 10));

  // evaluation strobes and the point load, decoded a cycle ahead
  a_select_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      select == {offset == 4'd9, offset == 4'd2, offset == 4'd1});

  a_start_decode :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> (offset == 4'd0) == $past(
      start
  ));

  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && $changed(release_phase) |->
      release_phase == $past(cfg_release_phase_i, 2) && (offset == 4'd0 || $past(bcr_i, 3)));

  // --------------------------------------------------------------------------
  // Read points
  // --------------------------------------------------------------------------
  a_points :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset == 4'd0 && running_q && setup_stable
      |-> left_bx == point_bx(
      bx, cfg_h_left_i, cfg_orbit_len_i
  ) && down_bx == point_bx(
      bx, cfg_h_down_i, cfg_orbit_len_i
  ) && main_bx == point_bx(
      bx, cfg_align_i, cfg_orbit_len_i
  ) && left_seq == seq - cfg_h_left_i && down_seq == seq - cfg_h_down_i &&
      main_seq == seq - cfg_align_i);

  // The first schedule crossing holds the load of BX ID 0 and sequence 0
  // with the reset setup.
  a_points_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running_q |-> offset == 4'd0 && bx == 12'd0 && left_bx == point_bx(
      12'd0, RST_H_LEFT, RST_ORBIT_LEN
  ) && down_bx == point_bx(
      12'd0, RST_H_DOWN, RST_ORBIT_LEN
  ) && main_bx == point_bx(
      12'd0, RST_ALIGN, RST_ORBIT_LEN
  ) && left_seq == 5'd0 - RST_H_LEFT && down_seq == 5'd0 - RST_H_DOWN &&
      main_seq == 5'd0 - RST_ALIGN);

  a_points_hold :
  assert property (@(posedge clk) disable iff (!rst_n) offset != 4'd0 |-> $stable(
      left_bx
  ) && $stable(
      down_bx
  ) && $stable(
      main_bx
  ) && $stable(
      left_seq
  ) && $stable(
      down_seq
  ) && $stable(
      main_seq
  ));

  // --------------------------------------------------------------------------
  // BCR errors and disturbed crossings
  // --------------------------------------------------------------------------
  a_synced_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) synced |=> synced);

  a_synced_by_bcr :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(synced) |-> $past(bcr_i, 3));

  a_synced_set :
  assert property (@(posedge clk) disable iff (!rst_n) bcr_late |=> synced);

  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> restart == jump_late_q);

  a_bcr_error :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> bcr_error == error_late_q);

  a_disturbed_on_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(disturbed) |-> offset == 4'd0);

  // every schedule crossing that starts before the first BCR takes effect
  a_disturbed_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd0 && !synced |-> disturbed);

  // Reference window. Every BCR that moves the timeline, the first one
  // included, and every moving setup write while synced load 32, and each
  // point load takes one.
  localparam logic [5:0] WINDOW = 6'd32;

  logic [5:0] window_q;
  logic [5:0] window;
  logic       window_pending;
  logic       window_flag_q;

  assign window = (jump_late || (cfg_setup_moved_i && synced)) ? WINDOW : window_q;
  assign window_pending = window != 6'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q      <= 6'd0;
      window_flag_q <= 1'b0;
    end else if (start) begin
      window_q      <= window - 6'(window_pending);
      window_flag_q <= window_pending;
    end else begin
      window_q <= window;
    end
  end

  a_disturbed_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset == 4'd0 |-> disturbed == (window_flag_q || !synced));

  // restart window tracking
  localparam logic [3:0] BCR_BOUND = 4'd10;
  localparam logic [3:0] AGE_MAX = 4'd15;

  logic       jump_due_q;
  logic [3:0] bcr_age_q;
  logic [3:0] bcr_release_q;
  logic [3:0] release_seen_q;
  logic       release_moved_q;
  logic       jump_due;

  assign jump_due = restart || jump_due_q;

  // The lead takes RELEASE_PHASE a cycle before the units see its effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_due_q      <= 1'b0;
      bcr_age_q       <= AGE_MAX;
      bcr_release_q   <= 4'd0;
      release_seen_q  <= 4'd0;
      release_moved_q <= 1'b0;
    end else begin
      jump_due_q     <= jump_due && offset != 4'd0;
      release_seen_q <= cfg_release_phase_i;
      if (bcr_late) begin
        bcr_age_q       <= 4'd1;
        bcr_release_q   <= release_seen_q;
        release_moved_q <= 1'b0;
      end else begin
        if (bcr_age_q != AGE_MAX) bcr_age_q <= bcr_age_q + 4'd1;
        if (release_seen_q != bcr_release_q) release_moved_q <= 1'b1;
      end
    end
  end

  // the first one included
  a_disturbed_after_jump :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd0 && jump_due |-> disturbed);

  // Every BCR restarts the phase, so the bound runs from the last one in a
  // burst. A RELEASE_PHASE write since then adds a wait that repeated writes
  // can stretch without bound, and only the disturbed mark is checked.
  a_jump_offset_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      jump_due && offset != 4'd0 && !release_moved_q && bcr_release_q < 4'd10
      |-> bcr_age_q < BCR_BOUND);

  // Repeated release phase writes can stretch the wait without bound, so the
  // window is checked at the first offset 0 after the write, whenever it comes.
  logic setup_window_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_window_due_q <= 1'b0;
    else if (cfg_setup_moved_i && synced) setup_window_due_q <= 1'b1;
    else if (offset == 4'd0) setup_window_due_q <= 1'b0;
  end

  a_disturbed_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset == 4'd0 && setup_window_due_q |-> disturbed);

  // the discard strobe follows every moving write, synced or not
  a_discard_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> discard == $past(cfg_setup_moved_i));

endmodule

bind epc_bx_timer epc_bx_timer_checker u_bx_timer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .bcr_i              (bcr_i),
    .cfg_orbit_len_i    (cfg_orbit_len_i),
    .cfg_bcr_offset_i   (cfg_bcr_offset_i),
    .cfg_h_left_i       (cfg_h_left_i),
    .cfg_h_down_i       (cfg_h_down_i),
    .cfg_align_i        (cfg_align_i),
    .cfg_release_phase_i(cfg_release_phase_i),
    .cfg_setup_moved_i  (cfg_setup_moved_i),
    .phase              (bxt_phase_o),
    .bx                 (bxt_bx_o),
    .lead_seq           (bxt_seq_q),
    .offset             (bxt_cfg_offset_o),
    .lead_release       (bxt_release_q),
    .select             (bxt_select_o),
    .start              (bxt_start_q),
    .left_bx            (bxt_left_bx_o),
    .left_seq           (bxt_left_seq_o),
    .down_bx            (bxt_down_bx_o),
    .down_seq           (bxt_down_seq_o),
    .main_bx            (bxt_main_bx_o),
    .main_seq           (bxt_main_seq_o),
    .disturbed          (bxt_disturbed_o),
    .discard            (bxt_discard_o),
    .restart            (bxt_restart_o),
    .bcr_error          (bxt_bcr_error_o),
    .synced             (bxt_synced_o)
);
