// ============================================================================
// epc_failover_formal.sv : spare failover latches and their clear rules
// ============================================================================

module epc_failover_formal #(
    parameter integer LANES = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               aln_main_eval_i,
    input logic               aln_left_eval_i,
    input logic               aln_down_eval_i,
    input logic [        3:0] aln_check_offset_i,
    input logic               aln_enable_i,
    input logic               aln_bank_i,
    input logic [  LANES-1:0] aln_moved_i,
    input logic [  LANES-1:0] aln_live_i,
    input logic [  LANES-1:0] aln_primary_pass_i,
    input logic [  LANES-1:0] aln_spare_pass_i,
    input logic [LANES*5-1:0] aln_primary_lane_i,
    input logic               cfg_failover_clear_i,
    input logic [  LANES-1:0] cfg_cnt_clear_i
);

  localparam integer POINTS = 3;

  function automatic logic at_most_one(input logic [LANES-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The points evaluate at different offsets, and the spare's frame carries
  // one lane ID, so it passes the checks for at most one logical lane.
  wire [POINTS-1:0] eval = {aln_down_eval_i, aln_left_eval_i, aln_main_eval_i};

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    assume (rst_n == !init_q);
    assume (at_most_one(LANES'(eval)));
    assume (at_most_one(aln_spare_pass_i));
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic [   LANES-1:0] use_spare;
  logic [LANES*16-1:0] cnt_failover;

  epc_align_failover #(
      .LANES(LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .aln_main_eval_i     (aln_main_eval_i),
      .aln_left_eval_i     (aln_left_eval_i),
      .aln_down_eval_i     (aln_down_eval_i),
      .aln_check_offset_i  (aln_check_offset_i),
      .aln_enable_i        (aln_enable_i),
      .aln_bank_i          (aln_bank_i),
      .aln_moved_i         (aln_moved_i),
      .aln_live_i          (aln_live_i),
      .aln_primary_pass_i  (aln_primary_pass_i),
      .aln_spare_pass_i    (aln_spare_pass_i),
      .aln_primary_lane_i  (aln_primary_lane_i),
      .cfg_failover_clear_i(cfg_failover_clear_i),
      .cfg_cnt_clear_i     (cfg_cnt_clear_i),
      .aln_use_spare_o     (use_spare),
      .aln_cnt_failover_o  (cnt_failover)
  );

  // --------------------------------------------------------------------------
  // Reference latches and counts
  // --------------------------------------------------------------------------
  logic [   LANES-1:0] latched;
  logic [   LANES-1:0] newly;
  logic                running;
  logic [LANES*16-1:0] expected_cnt;

  epc_ref_failover #(
      .LANES(LANES)
  ) u_reference (
      .clk                 (clk),
      .rst_n               (rst_n),
      .aln_main_eval_i     (aln_main_eval_i),
      .aln_left_eval_i     (aln_left_eval_i),
      .aln_down_eval_i     (aln_down_eval_i),
      .aln_check_offset_i  (aln_check_offset_i),
      .aln_enable_i        (aln_enable_i),
      .aln_bank_i          (aln_bank_i),
      .aln_moved_i         (aln_moved_i),
      .aln_live_i          (aln_live_i),
      .aln_primary_pass_i  (aln_primary_pass_i),
      .aln_spare_pass_i    (aln_spare_pass_i),
      .aln_primary_lane_i  (aln_primary_lane_i),
      .cfg_failover_clear_i(cfg_failover_clear_i),
      .cfg_cnt_clear_i     (cfg_cnt_clear_i),
      .aln_cnt_failover_o  (cnt_failover),
      .ref_latched_o       (latched),
      .ref_newly_o         (newly),
      .ref_running_o       (running),
      .ref_cnt_failover_o  (expected_cnt)
  );

  // --------------------------------------------------------------------------
  // Evaluations and the main point's latch of lane 0
  // --------------------------------------------------------------------------
  logic [3:0] offset_q;
  logic main_held_q;
  logic main_dropped_q;

  wire main_evaluating = aln_main_eval_i && offset_q == 4'd0;
  wire evaluating = main_evaluating || (aln_left_eval_i && offset_q == 4'd1) ||
                    (aln_down_eval_i && offset_q == 4'd8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q       <= 4'd15;
      main_held_q    <= 1'b0;
      main_dropped_q <= 1'b0;
    end else begin
      offset_q <= aln_check_offset_i;
      if (main_evaluating) main_held_q <= use_spare[0] && !cfg_failover_clear_i;
      else if (cfg_failover_clear_i) main_held_q <= 1'b0;

      // lane 0 held into an evaluation with failover disabled, still live
      // and not moved, so only the disabled drop can free the spare
      if (main_evaluating) begin
        main_dropped_q <= main_held_q && !aln_enable_i && aln_live_i[0] && !aln_moved_i[0] &&
                          !cfg_failover_clear_i;
      end else if (cfg_failover_clear_i) begin
        main_dropped_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && eval != '0) begin
      a_one_on_spare : assert (at_most_one(use_spare));
      a_spare_choice : assert (use_spare == (aln_enable_i ? latched | newly : '0));
    end

    if (rst_n && evaluating) begin
      a_unused_free : assert ((use_spare & ~aln_live_i) == '0);
    end

    if (rst_n && running) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assert (cnt_failover[lane*16+:16] == expected_cnt[lane*16+:16]);
      end
    end
  end

  // latch held at a later main evaluation and counted
  always_comb begin
    if (rst_n) begin
      c_latch_held :
      cover (aln_main_eval_i && use_spare[1] && !aln_spare_pass_i[1] &&
             cnt_failover[2*16+:16] == 16'd1);
    end
  end

  // latch of a lane that is no longer live dropped, and the spare taken by
  // another lane in the same evaluation without a bank switch
  always_comb begin
    if (rst_n) begin
      c_unused_freed :
      cover (main_evaluating && main_held_q && !aln_live_i[0] && !aln_moved_i[0] &&
             newly[1] && use_spare[1]);
    end
  end

  // latch dropped by an evaluation with failover disabled, and the spare
  // taken by another lane at the next evaluation with failover enabled
  always_comb begin
    if (rst_n) begin
      c_disabled_freed :
      cover (main_evaluating && main_dropped_q && aln_enable_i && aln_live_i[0] &&
             !aln_moved_i[0] && newly[1] && use_spare[1]);
    end
  end

endmodule
