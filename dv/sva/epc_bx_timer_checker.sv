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
    input logic [ 4:0] seq,
    input logic [ 3:0] offset,
    input logic [ 3:0] release_phase,
    input logic [ 2:0] select,
    input logic [11:0] left_bx,
    input logic [ 4:0] left_seq,
    input logic [11:0] down_bx,
    input logic [ 4:0] down_seq,
    input logic [11:0] main_bx,
    input logic [ 4:0] main_seq,
    input logic        disturbed,
    input logic        bcr_error,
    input logic        synced
);

  default clocking cb @(posedge clk);
  endclocking

  localparam logic [3:0] OFFSET_WAIT = 4'd10;

  // --------------------------------------------------------------------------
  // Reference arithmetic
  // --------------------------------------------------------------------------
  function automatic logic [11:0] point_bx(logic [11:0] local_bx, logic [4:0] delay,
                                           logic [11:0] orbit);
    int diff;
    diff = int'(local_bx) - int'(delay);
    while (diff < 0) diff = diff + int'(orbit);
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
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_i |=> phase == next_of($past(phase)));

  a_bcr_restart :
  assert property (@(posedge clk) disable iff (!rst_n) bcr_i |=> phase == 4'd0 && bx == $past(
      cfg_bcr_offset_i
  ) && seq == $past(
      seq
  ) + 5'd1);

  a_bx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_i && phase != 4'd9 |=> $stable(
      bx
  ) && $stable(
      seq
  ));

  a_bx_step :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_i && phase == 4'd9 && $stable(
      cfg_orbit_len_i
  ) |=> bx == bx_after(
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
      running_q && !bcr_i && offset < 4'd9 |=> offset == $past(offset) + 4'd1);

  a_offset_last :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !bcr_i && offset == 4'd9 |=>
      offset == ((release_phase == $past(cfg_release_phase_i)) ? 4'd0 : OFFSET_WAIT));

  a_offset_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !bcr_i && offset == OFFSET_WAIT |=>
      offset == ((phase == $past(cfg_release_phase_i)) ? 4'd0 : OFFSET_WAIT));

  a_offset_phase :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && offset != OFFSET_WAIT |->
      offset == 4'((int'(phase) + 10 - int'(release_phase)) % 10));

  // evaluation strobes decoded a cycle ahead for the aligner
  a_select_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      select == {offset == 4'd9, offset == 4'd2, offset == 4'd1});

  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && $changed(release_phase) |->
      release_phase == $past(cfg_release_phase_i) && (offset == 4'd0 || $past(bcr_i)));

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
  // BCR errors
  // --------------------------------------------------------------------------
  a_synced_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) synced |=> synced);

  a_synced_by_bcr :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(synced) |-> $past(bcr_i));

  a_bcr_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n) bcr_error |-> $past(
      bcr_i && synced
  ) && !$past(
      phase == 4'd9 && bx_after(bx, cfg_orbit_len_i) == cfg_bcr_offset_i
  ));

  a_bcr_error_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      bcr_i && synced && !(phase == 4'd9 && bx_after(
      bx, cfg_orbit_len_i
  ) == cfg_bcr_offset_i) |=> bcr_error);

  a_disturbed_on_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(disturbed) |-> offset == 4'd0);

  // error window tracking
  localparam logic [3:0] BCR_BOUND = 4'd10;
  localparam logic [3:0] AGE_MAX = 4'd15;

  logic       error_due_q;
  logic [3:0] bcr_age_q;
  logic [3:0] bcr_release_q;
  logic       release_moved_q;
  logic       error_due;

  assign error_due = bcr_error || error_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_due_q     <= 1'b0;
      bcr_age_q       <= AGE_MAX;
      bcr_release_q   <= 4'd0;
      release_moved_q <= 1'b0;
    end else begin
      error_due_q <= error_due && offset != 4'd0;
      if (bcr_i) begin
        bcr_age_q       <= 4'd1;
        bcr_release_q   <= cfg_release_phase_i;
        release_moved_q <= 1'b0;
      end else begin
        if (bcr_age_q != AGE_MAX) bcr_age_q <= bcr_age_q + 4'd1;
        if (cfg_release_phase_i != bcr_release_q) release_moved_q <= 1'b1;
      end
    end
  end

  a_disturbed_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd0 && error_due |-> disturbed);

  // Every BCR restarts the phase, so the bound runs from the last one in a
  // burst. A RELEASE_PHASE write since then adds a wait that repeated writes
  // can stretch without bound, and only the disturbed mark is checked.
  a_error_offset_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_due && offset != 4'd0 && !release_moved_q && bcr_release_q < 4'd10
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
    .seq                (bxt_seq_q),
    .offset             (bxt_offset_o),
    .release_phase      (bxt_release_q),
    .select             (bxt_select_o),
    .left_bx            (bxt_left_bx_o),
    .left_seq           (bxt_left_seq_o),
    .down_bx            (bxt_down_bx_o),
    .down_seq           (bxt_down_seq_o),
    .main_bx            (bxt_main_bx_o),
    .main_seq           (bxt_main_seq_o),
    .disturbed          (bxt_disturbed_o),
    .bcr_error          (bxt_bcr_error_o),
    .synced             (bxt_synced_o)
);
