// ============================================================================
// epc_cfg_commit_formal.sv : commit, epoch and bank drain rules
// ============================================================================

module epc_cfg_commit_formal #(
    parameter integer H_LEFT = 0,
    parameter integer H_DOWN = 0,
    parameter integer ALIGN  = 1,
    parameter integer FLIGHT = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_arm_i,
    input logic        cfg_disarm_i,
    input logic [11:0] cfg_commit_bx_i,
    input logic [11:0] bxt_left_bx_i,
    input logic        cfg_delay_moved_i,
    input logic        bcr_i,
    input logic [ 3:0] bcr_release_i
);

  // --------------------------------------------------------------------------
  // Crossing timeline
  // --------------------------------------------------------------------------
  // The phase runs 0 to 9 and the sequence steps as each crossing starts. A
  // free BCR starts a crossing in any cycle and may bring a new release phase,
  // so the sequence can step several times between two offset-0 cycles. The
  // read points load on entering offset 0, and the left halo BX is free.
  logic [3:0] phase_q;
  logic [3:0] release_q;
  logic [3:0] offset_q;
  logic [4:0] entry_seq_q;
  logic [4:0] seq_q;

  wire        phase_enter = bcr_i || phase_q == 4'd9;
  wire  [3:0] phase_d = phase_enter ? 4'd0 : phase_q + 4'd1;
  wire  [4:0] seq_d = seq_q + {4'd0, phase_enter};
  wire  [3:0] release_d = bcr_i ? bcr_release_i : release_q;
  wire  [3:0] offset_d = (phase_d >= release_d) ? phase_d - release_d : phase_d + 4'd10 - release_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= 4'd0;
      release_q   <= 4'd0;
      offset_q    <= 4'd0;
      seq_q       <= 5'd0;
      entry_seq_q <= 5'd0;
    end else begin
      phase_q   <= phase_d;
      release_q <= release_d;
      offset_q  <= offset_d;
      seq_q     <= seq_d;
      if (offset_d == 4'd0) entry_seq_q <= seq_d;
    end
  end

  wire  [4:0] left_seq = entry_seq_q - 5'(H_LEFT);
  wire  [4:0] down_seq = entry_seq_q - 5'(H_DOWN);
  wire  [4:0] main_seq = entry_seq_q - 5'(ALIGN);

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic       armed;
  logic       shadow_free;
  logic [3:0] epoch;
  logic       commit_fire;
  logic [3:0] left_epoch;
  logic [3:0] down_epoch;
  logic [3:0] main_epoch;
  logic [3:0] out_epoch_q;

  epc_cfg_commit u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_arm_i        (cfg_arm_i),
      .cfg_disarm_i     (cfg_disarm_i),
      .cfg_commit_bx_i  (cfg_commit_bx_i),
      .bxt_offset_i     (offset_q),
      .bxt_left_bx_i    (bxt_left_bx_i),
      .bxt_left_seq_i   (left_seq),
      .bxt_down_seq_i   (down_seq),
      .bxt_main_seq_i   (main_seq),
      .frm_out_epoch_i  (out_epoch_q),
      .cfg_delay_moved_i(cfg_delay_moved_i),
      .cfg_armed_o      (armed),
      .cfg_shadow_free_o(shadow_free),
      .cfg_epoch_o      (epoch),
      .cfg_commit_fire_o(commit_fire),
      .cfg_left_epoch_o (left_epoch),
      .cfg_down_epoch_o (down_epoch),
      .cfg_main_epoch_o (main_epoch)
  );

  // --------------------------------------------------------------------------
  // Pipeline after the main release
  // --------------------------------------------------------------------------
  // Each crossing leaves the framer FLIGHT crossings after its main release,
  // and OUT_EPOCH shows the epoch of the last one sent.
  logic [3:0] flight_q[FLIGHT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FLIGHT; stage++) flight_q[stage] <= 4'd0;
      out_epoch_q <= 4'd0;
    end else if (offset_q == 4'd1) begin
      flight_q[0] <= main_epoch;
      for (int stage = 1; stage < FLIGHT; stage++) flight_q[stage] <= flight_q[stage-1];
      out_epoch_q <= flight_q[FLIGHT-1];
    end
  end

  // --------------------------------------------------------------------------
  // Register file rules
  // --------------------------------------------------------------------------
  // ARM is refused while the shadow bank is in use or a commit fires,
  // COMMIT_BX is refused while armed, and DELAY while armed or in use.
  logic init_q = 1'b1;
  logic past_valid_q;
  logic [11:0] past_commit_bx_q;

  always_ff @(posedge clk) begin
    init_q           <= 1'b0;
    past_commit_bx_q <= cfg_commit_bx_i;
  end

  always_comb begin
    assume (rst_n == !init_q);
    if (cfg_arm_i) assume (shadow_free && !commit_fire);
    if (past_valid_q && armed) assume (cfg_commit_bx_i == past_commit_bx_q);
    if (cfg_delay_moved_i) assume (!armed && shadow_free);
    assume (bcr_release_i <= 4'd9);
  end

  // --------------------------------------------------------------------------
  // History
  // --------------------------------------------------------------------------
  logic       past_fire_q;
  logic       past_arm_q;
  logic       past_disarm_q;
  logic       past_armed_q;
  logic [3:0] past_epoch_q;
  logic [3:0] past_out_epoch_q;
  logic       past_entry_q;
  logic [3:0] past_main_epoch_q;
  logic [3:0] past_down_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid_q <= 1'b0;
    else past_valid_q <= 1'b1;
  end

  logic bcr_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcr_seen_q <= 1'b0;
    else if (bcr_i) bcr_seen_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    past_fire_q       <= commit_fire;
    past_arm_q        <= cfg_arm_i;
    past_disarm_q     <= cfg_disarm_i;
    past_armed_q      <= armed;
    past_epoch_q      <= epoch;
    past_out_epoch_q  <= out_epoch_q;
    past_entry_q      <= offset_q == 4'd0;
    past_main_epoch_q <= main_epoch;
    past_down_epoch_q <= down_epoch;
  end

  logic in_use;
  logic ring_order;
  logic flight_order;
  logic [4:0] entry_done_q;

  // Sequence of the last offset-0 cycle that the unit has taken in. Reset
  // stands for an entry just before the first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_done_q <= 5'(H_LEFT + 31);
    else if (offset_q == 4'd0) entry_done_q <= entry_seq_q;
  end

  wire [4:0] left_done = entry_done_q - 5'(H_LEFT);
  wire [4:0] down_done = entry_done_q - 5'(H_DOWN);
  wire [4:0] main_done = entry_done_q - 5'(ALIGN);

  function automatic logic [3:0] ring_entry(input logic [4:0] seq);
    ring_entry = u_dut.cfg_ring_q[seq*4+:4];
  endfunction

  function automatic logic step_up(input logic [3:0] lower, input logic [3:0] upper);
    step_up = 4'(upper - lower) <= 4'd1;
  endfunction

  // Epochs in crossing order rise by at most one in all, from the frame last
  // sent, through the flight and the ring, to the left point and the counter.
  always_comb begin
    flight_order = step_up(out_epoch_q, epoch) && step_up(out_epoch_q, flight_q[FLIGHT-1]);
    for (int stage = 1; stage < FLIGHT; stage++) begin
      flight_order = flight_order && step_up(flight_q[stage], flight_q[stage-1]);
    end
    flight_order = flight_order && step_up(flight_q[0], main_epoch) &&
        step_up(flight_q[0], down_epoch) && step_up(down_epoch, epoch);

    ring_order = ring_entry(main_done) == main_epoch && ring_entry(left_done) == epoch &&
        step_up(down_epoch, ring_entry(down_done));
    for (int step = 0; step < ALIGN - H_LEFT; step++) begin
      ring_order = ring_order &&
          step_up(ring_entry(main_done + 5'(step)), ring_entry(main_done + 5'(step + 1)));
    end
  end

  always_comb begin
    in_use = down_epoch != epoch || main_epoch != epoch;
    for (int stage = 0; stage < FLIGHT; stage++) in_use = in_use || flight_q[stage] != epoch;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_fire_at_bx :
      assert (commit_fire == (armed && offset_q == 4'd0 && bxt_left_bx_i == cfg_commit_bx_i));
      a_left_stamp : assert (left_epoch == epoch);
      a_armed_free : assert (!armed || shadow_free);
      a_drained : assert (!shadow_free || !in_use);
    end

    // lemmas for k-induction, on the ring registers of the unit
    if (rst_n && past_valid_q) begin
      l_entry_done : assert (offset_q == 4'd0 || entry_done_q == entry_seq_q);
      l_left_next : assert (u_dut.cfg_left_next_q == left_done + 5'd1);
      l_ring_order : assert (ring_order);
      l_flight_order : assert (flight_order);
    end

    if (rst_n && past_valid_q) begin
      a_epoch_step : assert (epoch == past_epoch_q + {3'd0, past_fire_q});
      a_armed_step :
      assert (armed == (!past_fire_q && !past_disarm_q && (past_arm_q || past_armed_q)));
      a_free_rule : assert (shadow_free == (past_out_epoch_q == epoch));
      a_main_order : assert (4'(main_epoch - past_main_epoch_q) <= 4'd1);
      a_down_order : assert (4'(down_epoch - past_down_epoch_q) <= 4'd1);
    end
  end

  // BCR stays low in the cover to show a commit drained on the plain timeline.
  // A run of BCRs a cycle or two apart would reach the framer sooner.
  always_comb begin
    if (rst_n) begin
      c_commit_drained :
      cover (!bcr_seen_q && !bcr_i && epoch == 4'd1 && out_epoch_q == 4'd1 && shadow_free);
    end
  end

endmodule
