// ============================================================================
// epc_align_failover.v : spare failover latches and counters
// ============================================================================

module epc_align_failover #(
    parameter integer LANES = 24
) (
    input  wire                clk,
    input  wire                rst_n,
    // evaluation cycle of each read point
    input  wire                aln_main_eval_i,
    input  wire                aln_left_eval_i,
    input  wire                aln_down_eval_i,
    input  wire [         3:0] aln_check_offset_i,
    // checks of the point being evaluated
    input  wire                aln_enable_i,
    input  wire                aln_bank_i,
    input  wire [   LANES-1:0] aln_moved_i,
    input  wire [   LANES-1:0] aln_live_i,
    input  wire [   LANES-1:0] aln_primary_pass_i,
    input  wire [   LANES-1:0] aln_spare_pass_i,
    input  wire [ LANES*5-1:0] aln_primary_lane_i,
    // control
    input  wire                cfg_failover_clear_i,
    input  wire [   LANES-1:0] cfg_cnt_clear_i,
    // source choice and counters
    output wire [   LANES-1:0] aln_use_spare_o,
    output wire [LANES*16-1:0] aln_cnt_failover_o
);

  `include "epc_defs.vh"

  localparam integer SEL_W = EPC_LANE_IDX_W;

  localparam [EPC_PHASE_W-1:0] OFS_MAIN_CHECK = EPC_OFS_MAIN_CHECK[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] OFS_LEFT_CHECK = EPC_OFS_LEFT_CHECK[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] OFS_DOWN_CHECK = EPC_OFS_DOWN_CHECK[EPC_PHASE_W-1:0];

  // --------------------------------------------------------------------------
  // Evaluations
  // --------------------------------------------------------------------------
  // A BCR restart in an evaluation cycle moves it to another offset, and the
  // restart cycle can land on the evaluation offset of a point that made no
  // check just before. A point therefore acts only right after its own check.
  reg fov_main_checked_q;
  reg fov_left_checked_q;
  reg fov_down_checked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fov_main_checked_q <= 1'b0;
      fov_left_checked_q <= 1'b0;
      fov_down_checked_q <= 1'b0;
    end else begin
      fov_main_checked_q <= (aln_check_offset_i == OFS_MAIN_CHECK);
      fov_left_checked_q <= (aln_check_offset_i == OFS_LEFT_CHECK);
      fov_down_checked_q <= (aln_check_offset_i == OFS_DOWN_CHECK);
    end
  end

  wire fov_main_eval = aln_main_eval_i & fov_main_checked_q;
  wire fov_left_eval = aln_left_eval_i & fov_left_checked_q;
  wire fov_down_eval = aln_down_eval_i & fov_down_checked_q;

  // --------------------------------------------------------------------------
  // Latches of the evaluated point
  // --------------------------------------------------------------------------
  reg [LANES-1:0] fov_main_q;
  reg [LANES-1:0] fov_left_q;
  reg [LANES-1:0] fov_down_q;

  reg fov_main_bank_q;
  reg fov_left_bank_q;
  reg fov_down_bank_q;

  wire [LANES-1:0] fov_latched = aln_left_eval_i ? fov_left_q :
                                 aln_down_eval_i ? fov_down_q : fov_main_q;
  wire fov_last_bank = aln_left_eval_i ? fov_left_bank_q :
                       aln_down_eval_i ? fov_down_bank_q : fov_main_bank_q;
  wire fov_eval = fov_main_eval | fov_left_eval | fov_down_eval;

  // The first evaluation of a point in the other bank drops the latch of a
  // lane whose REMAP entry or spare lane differs between the banks, because
  // the latch was set for the physical lanes of the old bank. Every
  // evaluation also drops the latch of a lane that is not live, or a lane
  // disabled while latched would hold the spare against the next failover.
  // An evaluation with failover disabled drops every latch, because the
  // spare may carry another lane by the time failover is enabled again.
  wire fov_switch = fov_eval & (aln_bank_i != fov_last_bank);
  wire [LANES-1:0] fov_unused = {LANES{fov_eval}} & ~aln_live_i;
  wire [LANES-1:0] fov_drop = ({LANES{fov_switch}} & aln_moved_i) | fov_unused;
  wire [LANES-1:0] fov_disabled = {LANES{fov_eval & ~aln_enable_i}};
  wire [LANES-1:0] fov_held = fov_latched & ~(fov_drop | fov_disabled);
  wire fov_free = ~|fov_held;

  // A lane takes the spare only while no other lane of the point holds it,
  // and the spare's frame carries one lane ID, so at most one bit sets.
  wire [LANES-1:0] fov_set = {LANES{fov_eval & aln_enable_i & fov_free}} & aln_live_i &
                             ~aln_primary_pass_i & aln_spare_pass_i;

  assign aln_use_spare_o = {LANES{aln_enable_i}} & (fov_held | fov_set);

  // A clear meeting an evaluation keeps the latch that evaluation sets.
  wire [LANES-1:0] fov_keep = {LANES{~cfg_failover_clear_i}};

  // latches and bank of each point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fov_main_q      <= {LANES{1'b0}};
      fov_left_q      <= {LANES{1'b0}};
      fov_down_q      <= {LANES{1'b0}};
      fov_main_bank_q <= 1'b0;
      fov_left_bank_q <= 1'b0;
      fov_down_bank_q <= 1'b0;
    end else begin
      fov_main_q <= ((fov_main_eval ? fov_held : fov_main_q) & fov_keep) |
                    (fov_set & {LANES{fov_main_eval}});
      fov_left_q <= ((fov_left_eval ? fov_held : fov_left_q) & fov_keep) |
                    (fov_set & {LANES{fov_left_eval}});
      fov_down_q <= ((fov_down_eval ? fov_held : fov_down_q) & fov_keep) |
                    (fov_set & {LANES{fov_down_eval}});
      if (fov_main_eval) begin
        fov_main_bank_q <= aln_bank_i;
      end
      if (fov_left_eval) begin
        fov_left_bank_q <= aln_bank_i;
      end
      if (fov_down_eval) begin
        fov_down_bank_q <= aln_bank_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Primary lane of a main-point failover
  // --------------------------------------------------------------------------
  reg                 fov_count_q;
  reg     [SEL_W-1:0] fov_count_lane_q;
  reg     [SEL_W-1:0] fov_primary;

  integer             logical;

  always @(*) begin
    fov_primary = {SEL_W{1'b0}};
    for (logical = 0; logical < LANES; logical = logical + 1) begin
      fov_primary = fov_primary |
          (aln_primary_lane_i[logical*SEL_W+:SEL_W] & {SEL_W{fov_set[logical]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fov_count_q      <= 1'b0;
      fov_count_lane_q <= {SEL_W{1'b0}};
    end else begin
      fov_count_q      <= aln_main_eval_i & (|fov_set);
      fov_count_lane_q <= fov_primary;
    end
  end

  // --------------------------------------------------------------------------
  // Counters per physical lane
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cnt
      localparam [SEL_W-1:0] LANE_CODE = lane;

      epc_rx_counter u_cnt_failover (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear_i(cfg_cnt_clear_i[lane]),
          .incr_i (fov_count_q && fov_count_lane_q == LANE_CODE),
          .count_o(aln_cnt_failover_o[lane*EPC_CNT_W+:EPC_CNT_W])
      );
    end
  endgenerate

endmodule
