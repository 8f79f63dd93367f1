// ============================================================================
// epc_ref_failover.sv : reference spare latches and failover counts
// ============================================================================

module epc_ref_failover #(
    parameter int LANES = 24
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                aln_main_eval_i,
    input  logic                aln_left_eval_i,
    input  logic                aln_down_eval_i,
    input  logic [         3:0] aln_check_offset_i,
    input  logic                aln_enable_i,
    input  logic                aln_bank_i,
    input  logic [   LANES-1:0] aln_moved_i,
    input  logic [   LANES-1:0] aln_live_i,
    input  logic [   LANES-1:0] aln_primary_pass_i,
    input  logic [   LANES-1:0] aln_spare_pass_i,
    input  logic [ LANES*5-1:0] aln_primary_lane_i,
    input  logic                cfg_failover_clear_i,
    input  logic [   LANES-1:0] cfg_cnt_clear_i,
    input  logic [LANES*16-1:0] aln_cnt_failover_o,
    output logic [   LANES-1:0] ref_latched_o,
    output logic [   LANES-1:0] ref_newly_o,
    output logic                ref_running_o,
    output logic [LANES*16-1:0] ref_cnt_failover_o
);

  localparam int POINTS = 3;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  localparam logic [3:0] MAIN_CHECK = 4'd0;
  localparam logic [3:0] LEFT_CHECK = 4'd1;
  localparam logic [3:0] DOWN_CHECK = 4'd8;
  localparam logic [3:0] NO_CHECK = 4'd15;

  wire  [POINTS-1:0] eval = {aln_down_eval_i, aln_left_eval_i, aln_main_eval_i};

  // --------------------------------------------------------------------------
  // Evaluations
  // --------------------------------------------------------------------------
  // A point evaluates only in the cycle after its own check cycle. An
  // evaluation strobe after any other cycle shows the point's latches and
  // changes nothing.
  logic [       3:0] offset_q;
  logic [POINTS-1:0] evaluating;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offset_q <= NO_CHECK;
    else offset_q <= aln_check_offset_i;
  end

  assign evaluating = eval & {offset_q == DOWN_CHECK, offset_q == LEFT_CHECK,
                              offset_q == MAIN_CHECK};

  // --------------------------------------------------------------------------
  // Latches per point
  // --------------------------------------------------------------------------
  logic [ LANES-1:0] latched_q  [POINTS];
  logic [ LANES-1:0] latched;
  logic [POINTS-1:0] bank_q;
  logic              last_bank;
  logic [ LANES-1:0] newly;
  logic [       4:0] newly_lane;

  always_comb begin
    latched   = '0;
    last_bank = 1'b0;
    for (int point = 0; point < POINTS; point++) begin
      if (eval[point]) begin
        latched   = latched_q[point];
        last_bank = bank_q[point];
      end
    end

    // the first evaluation in the other bank drops the latches of moved lanes,
    // every evaluation drops those of lanes that are not live, and one with
    // failover disabled drops them all
    if (evaluating != '0 && aln_bank_i != last_bank) latched = latched & ~aln_moved_i;
    if (evaluating != '0) latched = latched & aln_live_i;
    if (evaluating != '0 && !aln_enable_i) latched = '0;
    newly = (evaluating != '0 && latched == '0 && aln_enable_i) ?
        aln_live_i & ~aln_primary_pass_i & aln_spare_pass_i : '0;
    newly_lane = 5'd0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (newly[lane]) newly_lane = aln_primary_lane_i[lane*5+:5];
    end
  end

  // A clear that meets an evaluation keeps only the latch that it sets.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int point = 0; point < POINTS; point++) latched_q[point] <= '0;
      bank_q <= '0;
    end else begin
      for (int point = 0; point < POINTS; point++) begin
        if (evaluating[point]) begin
          latched_q[point] <= cfg_failover_clear_i ? newly : latched | newly;
          bank_q[point]    <= aln_bank_i;
        end else if (cfg_failover_clear_i) begin
          latched_q[point] <= '0;
        end
      end
    end
  end

  assign ref_latched_o = latched;
  assign ref_newly_o   = newly;

  // --------------------------------------------------------------------------
  // Failover counts
  // --------------------------------------------------------------------------
  // A main-point latch counts on its primary lane two cycles later. The
  // history is kept in flops, because Verilator samples $past of a per-lane
  // slice inside a generate loop wrongly.
  logic                running_q;
  logic [         1:0] count_q;
  logic [         4:0] count_lane_q [2];
  logic [   LANES-1:0] past_clear_q;
  logic [LANES*16-1:0] past_cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q   <= 2'b00;
    end else begin
      running_q <= 1'b1;
      count_q   <= {count_q[0], evaluating[0] && newly != '0};
    end
  end

  always_ff @(posedge clk) begin
    count_lane_q[0] <= newly_lane;
    count_lane_q[1] <= count_lane_q[0];
    past_clear_q    <= cfg_cnt_clear_i;
    past_cnt_q      <= aln_cnt_failover_o;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ref_cnt_failover_o[lane*16+:16] = past_clear_q[lane] ? 16'd0 :
          (count_q[1] && count_lane_q[1] == 5'(lane) && past_cnt_q[lane*16+:16] != COUNT_MAX) ?
          past_cnt_q[lane*16+:16] + 16'd1 : past_cnt_q[lane*16+:16];
    end
  end

  assign ref_running_o = running_q;

endmodule
