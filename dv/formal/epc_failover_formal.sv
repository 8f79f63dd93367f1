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
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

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
  // Reference latches per point
  // --------------------------------------------------------------------------
  logic [LANES-1:0] latched_q[POINTS];
  logic [LANES-1:0] latched;
  logic [POINTS-1:0] bank_q;
  logic last_bank;
  logic [LANES-1:0] newly;

  always_comb begin
    latched   = '0;
    last_bank = 1'b0;
    for (int point = 0; point < POINTS; point++) begin
      if (eval[point]) begin
        latched   = latched_q[point];
        last_bank = bank_q[point];
      end
    end

    // the first evaluation in the other bank drops the latches of moved lanes
    if (aln_bank_i != last_bank) latched = latched & ~aln_moved_i;
    newly = (latched == '0 && aln_enable_i) ? aln_live_i & ~aln_primary_pass_i & aln_spare_pass_i :
        '0;
  end

  // A clear that meets an evaluation keeps only the latch that it sets.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int point = 0; point < POINTS; point++) latched_q[point] <= '0;
      bank_q <= '0;
    end else begin
      for (int point = 0; point < POINTS; point++) begin
        if (eval[point]) begin
          latched_q[point] <= cfg_failover_clear_i ? newly : latched | newly;
          bank_q[point]    <= aln_bank_i;
        end else if (cfg_failover_clear_i) begin
          latched_q[point] <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference failover counts
  // --------------------------------------------------------------------------
  // A main-point latch counts on the primary lane, readable two cycles later.
  logic                count_q      [2];
  logic [         4:0] count_lane_q [2];
  logic [   LANES-1:0] past_clear_q;
  logic [LANES*16-1:0] past_cnt_q;
  logic                past_valid_q;

  logic [         4:0] newly_lane;

  always_comb begin
    newly_lane = 5'd0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (newly[lane]) newly_lane = aln_primary_lane_i[lane*5+:5];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q[0]   <= 1'b0;
      count_q[1]   <= 1'b0;
      past_valid_q <= 1'b0;
    end else begin
      count_q[0]   <= aln_main_eval_i && newly != '0;
      count_q[1]   <= count_q[0];
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    count_lane_q[0] <= newly_lane;
    count_lane_q[1] <= count_lane_q[0];
    past_clear_q    <= cfg_cnt_clear_i;
    past_cnt_q      <= cnt_failover;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && eval != '0) begin
      a_one_on_spare : assert (at_most_one(use_spare));
      a_spare_choice : assert (use_spare == (aln_enable_i ? latched | newly : '0));
    end

    if (rst_n && past_valid_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assert (cnt_failover[lane*16+:16] == (past_clear_q[lane] ? 16'd0 :
            (count_q[1] && count_lane_q[1] == 5'(lane) && past_cnt_q[lane*16+:16] != COUNT_MAX) ?
            past_cnt_q[lane*16+:16] + 16'd1 : past_cnt_q[lane*16+:16]));
      end
    end
  end

endmodule
