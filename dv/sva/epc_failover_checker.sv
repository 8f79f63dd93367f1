// ============================================================================
// epc_failover_checker.sv : spare latches, clear rules and counts
// ============================================================================

module epc_failover_checker #(
    parameter int LANES = 24
) (
    input logic                clk,
    input logic                rst_n,
    input logic                aln_main_eval_i,
    input logic                aln_left_eval_i,
    input logic                aln_down_eval_i,
    input logic [         3:0] aln_check_offset_i,
    input logic                aln_enable_i,
    input logic                aln_bank_i,
    input logic [   LANES-1:0] aln_moved_i,
    input logic [   LANES-1:0] aln_live_i,
    input logic [   LANES-1:0] aln_primary_pass_i,
    input logic [   LANES-1:0] aln_spare_pass_i,
    input logic [ LANES*5-1:0] aln_primary_lane_i,
    input logic                cfg_failover_clear_i,
    input logic [   LANES-1:0] cfg_cnt_clear_i,
    input logic [   LANES-1:0] aln_use_spare_o,
    input logic [LANES*16-1:0] aln_cnt_failover_o
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int POINTS = 3;

  wire  [  POINTS-1:0] eval = {aln_down_eval_i, aln_left_eval_i, aln_main_eval_i};

  // --------------------------------------------------------------------------
  // Reference machine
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
      .aln_cnt_failover_o  (aln_cnt_failover_o),
      .ref_latched_o       (latched),
      .ref_newly_o         (newly),
      .ref_running_o       (running),
      .ref_cnt_failover_o  (expected_cnt)
  );

  // --------------------------------------------------------------------------
  // Evaluations
  // --------------------------------------------------------------------------
  logic [3:0] offset_q;
  wire        evaluating = (aln_main_eval_i && offset_q == 4'd0) ||
                           (aln_left_eval_i && offset_q == 4'd1) ||
                           (aln_down_eval_i && offset_q == 4'd8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offset_q <= 4'd15;
    else offset_q <= aln_check_offset_i;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // the environment that the proof assumes
  a_one_eval :
  assert property ($onehot0(eval));

  a_spare_one_lane :
  assert property ($onehot0(aln_spare_pass_i));

  a_one_on_spare :
  assert property (eval != '0 |-> $onehot0(aln_use_spare_o));

  a_spare_choice :
  assert property (eval != '0 |-> aln_use_spare_o == (aln_enable_i ? latched | newly : '0));

  // a lane that the point does not evaluate never keeps the spare
  a_unused_free :
  assert property (evaluating |-> (aln_use_spare_o & ~aln_live_i) == '0);

  // a main-point latch counts on its primary lane two cycles later
  for (genvar lane = 0; lane < LANES; lane++) begin : g_count
    a_count_step :
    assert property (running |-> aln_cnt_failover_o[lane*16+:16] == expected_cnt[lane*16+:16]);
  end

endmodule

bind epc_align_failover epc_failover_checker #(
    .LANES(LANES)
) u_failover_checker (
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
    .aln_use_spare_o     (aln_use_spare_o),
    .aln_cnt_failover_o  (aln_cnt_failover_o)
);
