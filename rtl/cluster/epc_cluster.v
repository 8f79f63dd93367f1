// ============================================================================
// epc_cluster.v : masked 2x2 and 3x3 cluster sums
// ============================================================================

module epc_cluster #(
    parameter integer NUM_COLS = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // row groups
    input  wire                        twr_valid_i,
    input  wire [                 2:0] twr_idx_i,
    input  wire [6*8*(NUM_COLS+1)-1:0] twr_rows_i,
    input  wire [      5*NUM_COLS-1:0] twr_join_right_i,
    input  wire [      5*NUM_COLS-1:0] twr_join_up_i,
    input  wire [                11:0] twr_bx_i,
    input  wire [                 3:0] twr_epoch_i,
    input  wire                        twr_degraded_i,
    // banked configuration
    input  wire [                 1:0] cfg_cluster3_i,
    input  wire [                11:0] cfg_fraction_i,
    // candidates
    output reg                         clu_valid_o,
    output reg  [                 2:0] clu_idx_o,
    output reg  [   4*10*NUM_COLS-1:0] clu_et_o,
    output reg  [      4*NUM_COLS-1:0] clu_qual_o,
    output reg  [    4*2*NUM_COLS-1:0] clu_quad_o,
    output reg  [   4*12*NUM_COLS-1:0] clu_raw_o,
    output reg  [   4*11*NUM_COLS-1:0] clu_dx_o,
    output reg  [   4*11*NUM_COLS-1:0] clu_dy_o,
    output reg  [                11:0] clu_bx_o,
    output reg  [                 3:0] clu_epoch_o,
    output reg                         clu_degraded_o
);

  `include "epc_defs.vh"

  // verilog_format: off
  localparam integer              ROW_W        = (NUM_COLS + 1) * EPC_ET_W;
  localparam integer              ANCHOR_ROWS  = 5;
  localparam integer              ANCHORS      = ANCHOR_ROWS * NUM_COLS;
  localparam integer              CANDS        = EPC_ROWS_PER_WORD * NUM_COLS;
  localparam integer              SIDE_W       = EPC_ET_W + 3;
  localparam integer              PROD_W       = EPC_FRAC_W + EPC_RAW3_W;
  localparam integer              DIFF_W       = EPC_COG_DIFF_W;
  localparam integer              CENTER_SHIFT = 6;
  localparam [EPC_QUAD_W-1:0]     QUAD_OWN     = 2'd3;
  localparam [EPC_WORD_IDX_W-1:0] FIRST_GROUP  = {EPC_WORD_IDX_W{1'b0}};
  // verilog_format: on

  genvar slot;
  genvar col;
  genvar item;

  // --------------------------------------------------------------------------
  // Pipeline control and bank selection
  // --------------------------------------------------------------------------
  reg clu_valid_s1;
  reg clu_valid_s2;
  reg clu_valid_s3;
  reg [2:0] clu_idx_s1;
  reg [2:0] clu_idx_s2;
  reg [2:0] clu_idx_s3;
  reg [11:0] clu_bx_s1;
  reg [11:0] clu_bx_s2;
  reg [11:0] clu_bx_s3;
  reg [3:0] clu_epoch_s1;
  reg [3:0] clu_epoch_s2;
  reg [3:0] clu_epoch_s3;
  reg clu_degraded_s1;
  reg clu_degraded_s2;
  reg clu_degraded_s3;
  reg clu_mode3_s1;
  reg clu_mode3_s2;
  reg clu_mode3_s3;

  reg [EPC_FRAC_W-1:0] clu_fraction_s1;
  reg [EPC_FRAC_W-1:0] clu_fraction_s2;

  wire clu_bank = twr_epoch_i[0];
  wire clu_mode3_in = clu_bank ? cfg_cluster3_i[1] : cfg_cluster3_i[0];
  wire [EPC_FRAC_W-1:0] clu_fraction_in = clu_bank ?
      cfg_fraction_i[EPC_FRAC_W+:EPC_FRAC_W] : cfg_fraction_i[0+:EPC_FRAC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clu_valid_s1    <= 1'b0;
      clu_valid_s2    <= 1'b0;
      clu_valid_s3    <= 1'b0;
      clu_valid_o     <= 1'b0;
      clu_idx_s1      <= 3'd0;
      clu_idx_s2      <= 3'd0;
      clu_idx_s3      <= 3'd0;
      clu_idx_o       <= 3'd0;
      clu_bx_s1       <= 12'd0;
      clu_bx_s2       <= 12'd0;
      clu_bx_s3       <= 12'd0;
      clu_bx_o        <= 12'd0;
      clu_epoch_s1    <= 4'd0;
      clu_epoch_s2    <= 4'd0;
      clu_epoch_s3    <= 4'd0;
      clu_epoch_o     <= 4'd0;
      clu_degraded_s1 <= 1'b0;
      clu_degraded_s2 <= 1'b0;
      clu_degraded_s3 <= 1'b0;
      clu_degraded_o  <= 1'b0;
      clu_mode3_s1    <= 1'b0;
      clu_mode3_s2    <= 1'b0;
      clu_mode3_s3    <= 1'b0;
      clu_fraction_s1 <= {EPC_FRAC_W{1'b0}};
      clu_fraction_s2 <= {EPC_FRAC_W{1'b0}};
    end else begin
      clu_valid_s1    <= twr_valid_i;
      clu_valid_s2    <= clu_valid_s1;
      clu_valid_s3    <= clu_valid_s2;
      clu_valid_o     <= clu_valid_s3;
      clu_idx_s1      <= twr_idx_i;
      clu_idx_s2      <= clu_idx_s1;
      clu_idx_s3      <= clu_idx_s2;
      clu_idx_o       <= clu_idx_s3;
      clu_bx_s1       <= twr_bx_i;
      clu_bx_s2       <= clu_bx_s1;
      clu_bx_s3       <= clu_bx_s2;
      clu_bx_o        <= clu_bx_s3;
      clu_epoch_s1    <= twr_epoch_i;
      clu_epoch_s2    <= clu_epoch_s1;
      clu_epoch_s3    <= clu_epoch_s2;
      clu_epoch_o     <= clu_epoch_s3;
      clu_degraded_s1 <= twr_degraded_i;
      clu_degraded_s2 <= clu_degraded_s1;
      clu_degraded_s3 <= clu_degraded_s2;
      clu_degraded_o  <= clu_degraded_s3;
      clu_mode3_s1    <= clu_mode3_in;
      clu_mode3_s2    <= clu_mode3_s1;
      clu_mode3_s3    <= clu_mode3_s2;
      clu_fraction_s1 <= clu_fraction_in;
      clu_fraction_s2 <= clu_fraction_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: 2x2 sums
  // --------------------------------------------------------------------------
  // Anchor row slot a is tower row 4k-1+a. Slot 0 only feeds the quadrant
  // choice of the lowest candidate row.
  wire [ANCHORS*EPC_SUM_W-1:0] clu_sum2_c1;
  wire [          ANCHORS-1:0] clu_sat2_c1;
  reg  [ANCHORS*EPC_SUM_W-1:0] clu_sum2_s1;
  reg  [          ANCHORS-1:0] clu_sat2_s1;

  // column and row pairs of each candidate's own 2x2, shared with the offsets
  wire [  CANDS*EPC_SUM_W-1:0] clu_col_low_c1;
  wire [  CANDS*EPC_SUM_W-1:0] clu_col_high_c1;
  wire [  CANDS*EPC_SUM_W-1:0] clu_row_high_c1;

  generate
    for (slot = 0; slot < ANCHOR_ROWS; slot = slot + 1) begin : g_anchor_row
      for (col = 0; col < NUM_COLS; col = col + 1) begin : g_anchor
        localparam integer ANCHOR = slot * NUM_COLS + col;
        localparam integer LOW_LSB = slot * ROW_W + col * EPC_ET_W;
        localparam integer HIGH_LSB = LOW_LSB + ROW_W;

        wire [ EPC_ET_W-1:0] clu_base = twr_rows_i[LOW_LSB+:EPC_ET_W];
        wire [ EPC_ET_W-1:0] clu_right = twr_rows_i[LOW_LSB+EPC_ET_W+:EPC_ET_W];
        wire [ EPC_ET_W-1:0] clu_up = twr_rows_i[HIGH_LSB+:EPC_ET_W];
        wire [ EPC_ET_W-1:0] clu_diag = twr_rows_i[HIGH_LSB+EPC_ET_W+:EPC_ET_W];
        wire                 clu_join_right = twr_join_right_i[ANCHOR];
        wire                 clu_join_up = twr_join_up_i[ANCHOR];
        wire                 clu_join_diag = clu_join_right & clu_join_up;

        wire [EPC_SUM_W-1:0] clu_base_x = {2'b00, clu_base};
        wire [EPC_SUM_W-1:0] clu_right_x = {2'b00, clu_right & {EPC_ET_W{clu_join_right}}};
        wire [EPC_SUM_W-1:0] clu_up_x = {2'b00, clu_up & {EPC_ET_W{clu_join_up}}};
        wire [EPC_SUM_W-1:0] clu_diag_x = {2'b00, clu_diag & {EPC_ET_W{clu_join_diag}}};

        wire [EPC_SUM_W-1:0] clu_col_low = clu_base_x + clu_up_x;
        wire [EPC_SUM_W-1:0] clu_col_high = clu_right_x + clu_diag_x;

        assign clu_sum2_c1[ANCHOR*EPC_SUM_W+:EPC_SUM_W] = clu_col_low + clu_col_high;
        assign clu_sat2_c1[ANCHOR] = (clu_base == EPC_ET_SAT) |
            (clu_join_right & (clu_right == EPC_ET_SAT)) |
            (clu_join_up & (clu_up == EPC_ET_SAT)) |
            (clu_join_diag & (clu_diag == EPC_ET_SAT));

        if (slot > 0) begin : g_own
          localparam integer CAND = ANCHOR - NUM_COLS;

          assign clu_col_low_c1[CAND*EPC_SUM_W+:EPC_SUM_W]  = clu_col_low;
          assign clu_col_high_c1[CAND*EPC_SUM_W+:EPC_SUM_W] = clu_col_high;
          assign clu_row_high_c1[CAND*EPC_SUM_W+:EPC_SUM_W] = clu_up_x + clu_diag_x;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 1: 3x3 side sums, local maximum and position differences
  // --------------------------------------------------------------------------
  // The center, right, up and up-right towers are exactly the 2x2 cluster at
  // the center, so only the five towers left and below are summed here.
  // Every comparison is written as later tower > earlier tower, so the two
  // centers that share a pair share one comparator after synthesis.
  wire [CANDS*EPC_ET_W-1:0] clu_center_c1;
  wire [  CANDS*SIDE_W-1:0] clu_side_c1;
  wire [         CANDS-1:0] clu_side_sat_c1;
  wire [         CANDS-1:0] clu_local_max_c1;
  wire [  CANDS*DIFF_W-1:0] clu_dx_c1;
  wire [  CANDS*DIFF_W-1:0] clu_dy_c1;
  reg  [CANDS*EPC_ET_W-1:0] clu_center_s1;
  reg  [  CANDS*SIDE_W-1:0] clu_side_s1;
  reg  [         CANDS-1:0] clu_side_sat_s1;
  reg  [         CANDS-1:0] clu_local_max_s1;
  reg  [  CANDS*DIFF_W-1:0] clu_dx_s1;
  reg  [  CANDS*DIFF_W-1:0] clu_dy_s1;

  generate
    for (slot = 1; slot <= EPC_ROWS_PER_WORD; slot = slot + 1) begin : g_center_row
      for (col = 0; col < NUM_COLS; col = col + 1) begin : g_center
        localparam integer CAND = (slot - 1) * NUM_COLS + col;
        localparam integer MID_LSB = slot * ROW_W + col * EPC_ET_W;
        localparam integer LOW_LSB = MID_LSB - ROW_W;
        localparam integer HIGH_LSB = MID_LSB + ROW_W;
        localparam integer MID_MASK = slot * NUM_COLS + col;
        localparam integer LOW_MASK = MID_MASK - NUM_COLS;

        wire [EPC_ET_W-1:0] clu_center = twr_rows_i[MID_LSB+:EPC_ET_W];
        wire [EPC_ET_W-1:0] clu_down = twr_rows_i[LOW_LSB+:EPC_ET_W];
        wire [EPC_ET_W-1:0] clu_down_right = twr_rows_i[LOW_LSB+EPC_ET_W+:EPC_ET_W];
        wire [EPC_ET_W-1:0] clu_right = twr_rows_i[MID_LSB+EPC_ET_W+:EPC_ET_W];
        wire [EPC_ET_W-1:0] clu_up = twr_rows_i[HIGH_LSB+:EPC_ET_W];
        wire [EPC_ET_W-1:0] clu_up_right = twr_rows_i[HIGH_LSB+EPC_ET_W+:EPC_ET_W];

        wire clu_in_down = twr_join_up_i[LOW_MASK];
        wire clu_in_down_right = twr_join_right_i[LOW_MASK] & twr_join_up_i[LOW_MASK];
        wire clu_in_right = twr_join_right_i[MID_MASK];
        wire clu_in_up = twr_join_up_i[MID_MASK];
        wire clu_in_up_right = twr_join_right_i[MID_MASK] & twr_join_up_i[MID_MASK];

        // center column and right column
        wire [SIDE_W-1:0] clu_down_x = {3'b000, clu_down & {EPC_ET_W{clu_in_down}}};
        wire [SIDE_W-1:0] clu_down_right_x = {
          3'b000, clu_down_right & {EPC_ET_W{clu_in_down_right}}
        };
        wire clu_near_sat = (clu_in_down & (clu_down == EPC_ET_SAT)) |
            (clu_in_down_right & (clu_down_right == EPC_ET_SAT));

        // strictly above the neighbours before it, not below those after it
        wire clu_near_pass = (~clu_in_down | (clu_center > clu_down)) &
            (~clu_in_down_right | (clu_center > clu_down_right)) &
            (~clu_in_right | ~(clu_right > clu_center)) &
            (~clu_in_up | ~(clu_up > clu_center)) &
            (~clu_in_up_right | ~(clu_up_right > clu_center));

        // left column
        wire [SIDE_W-1:0] clu_left_sum;
        wire [SIDE_W-1:0] clu_up_left_term;
        wire [SIDE_W-1:0] clu_down_left_term;
        wire clu_left_sat;
        wire clu_left_pass;

        if (col == 0) begin : g_edge
          // Column 0 lacks its left neighbours on this chip and is never a maximum.
          assign clu_left_sum       = {SIDE_W{1'b0}};
          assign clu_up_left_term   = {SIDE_W{1'b0}};
          assign clu_down_left_term = {SIDE_W{1'b0}};
          assign clu_left_sat       = 1'b0;
          assign clu_left_pass      = 1'b0;
        end else begin : g_inner
          wire [EPC_ET_W-1:0] clu_left = twr_rows_i[MID_LSB-EPC_ET_W+:EPC_ET_W];
          wire [EPC_ET_W-1:0] clu_up_left = twr_rows_i[HIGH_LSB-EPC_ET_W+:EPC_ET_W];
          wire [EPC_ET_W-1:0] clu_down_left = twr_rows_i[LOW_LSB-EPC_ET_W+:EPC_ET_W];
          wire clu_in_left = twr_join_right_i[MID_MASK-1];
          wire clu_in_up_left = twr_join_right_i[MID_MASK-1] & twr_join_up_i[MID_MASK-1];
          wire clu_in_down_left = twr_join_right_i[LOW_MASK-1] & twr_join_up_i[LOW_MASK-1];

          wire [SIDE_W-1:0] clu_left_x = {3'b000, clu_left & {EPC_ET_W{clu_in_left}}};
          wire [SIDE_W-1:0] clu_up_left_x = {3'b000, clu_up_left & {EPC_ET_W{clu_in_up_left}}};
          wire [SIDE_W-1:0] clu_down_left_x = {
            3'b000, clu_down_left & {EPC_ET_W{clu_in_down_left}}
          };

          assign clu_left_sum = (clu_left_x + clu_up_left_x) + clu_down_left_x;
          assign clu_up_left_term = clu_up_left_x;
          assign clu_down_left_term = clu_down_left_x;
          assign clu_left_sat = (clu_in_left & (clu_left == EPC_ET_SAT)) |
              (clu_in_up_left & (clu_up_left == EPC_ET_SAT)) |
              (clu_in_down_left & (clu_down_left == EPC_ET_SAT));
          assign clu_left_pass = (~clu_in_down_left | (clu_center > clu_down_left)) &
              (~clu_in_left | (clu_center > clu_left)) &
              (~clu_in_up_left | ~(clu_up_left > clu_center));
        end

        wire [SIDE_W-1:0] clu_near_sum = clu_down_x + clu_down_right_x;

        assign clu_side_c1[CAND*SIDE_W+:SIDE_W] = clu_left_sum + clu_near_sum;
        assign clu_side_sat_c1[CAND] = clu_left_sat | clu_near_sat;
        assign clu_local_max_c1[CAND] = clu_left_pass & clu_near_pass;
        assign clu_center_c1[CAND*EPC_ET_W+:EPC_ET_W] = clu_center;

        // column and row differences
        // The crossing's mode is applied here, so only one pair of differences
        // is registered and carried to the outputs. The 2x2 pairs come from
        // the candidate's own anchor. In 3x3 mode the outer column and row add
        // the down-right and up-left towers, and the inner side moves from
        // column c and row r to column c-1 and row r-1.
        wire [EPC_SUM_W-1:0] clu_col_low = clu_col_low_c1[CAND*EPC_SUM_W+:EPC_SUM_W];
        wire [EPC_SUM_W-1:0] clu_col_high = clu_col_high_c1[CAND*EPC_SUM_W+:EPC_SUM_W];
        wire [EPC_SUM_W-1:0] clu_row_high = clu_row_high_c1[CAND*EPC_SUM_W+:EPC_SUM_W];
        wire [SIDE_W-1:0] clu_right_x = {3'b000, clu_right & {EPC_ET_W{clu_in_right}}};
        wire [SIDE_W-1:0] clu_center_x = {3'b000, clu_center};

        wire [DIFF_W-1:0] clu_east = {1'b0, clu_col_high} +
            (clu_down_right_x & {SIDE_W{clu_mode3_in}});
        wire [DIFF_W-1:0] clu_west = clu_mode3_in ? clu_left_sum : {1'b0, clu_col_low};
        wire [DIFF_W-1:0] clu_north = {1'b0, clu_row_high} +
            (clu_up_left_term & {SIDE_W{clu_mode3_in}});
        wire [DIFF_W-1:0] clu_south = (clu_mode3_in ? clu_near_sum : clu_center_x) +
            (clu_mode3_in ? clu_down_left_term : clu_right_x);

        assign clu_dx_c1[CAND*DIFF_W+:DIFF_W] = clu_east - clu_west;
        assign clu_dy_c1[CAND*DIFF_W+:DIFF_W] = clu_north - clu_south;
      end
    end
  endgenerate

  always @(posedge clk) begin
    clu_sum2_s1      <= clu_sum2_c1;
    clu_sat2_s1      <= clu_sat2_c1;
    clu_center_s1    <= clu_center_c1;
    clu_side_s1      <= clu_side_c1;
    clu_side_sat_s1  <= clu_side_sat_c1;
    clu_local_max_s1 <= clu_local_max_c1;
    clu_dx_s1        <= clu_dx_c1;
    clu_dy_s1        <= clu_dy_c1;
  end

  // --------------------------------------------------------------------------
  // Stage 2: saturated 2x2 ET and raw sum
  // --------------------------------------------------------------------------
  // The raw sum of the crossing's mode is formed by gating the side sum, so
  // the 3x3 raw register also carries the 2x2 raw sum. The 3x3 ET and the
  // fraction test are not used in 2x2 mode.
  wire [ANCHORS*EPC_SUM_W-1:0] clu_et2_c2;
  wire [ CANDS*EPC_RAW3_W-1:0] clu_raw_c2;
  wire [  CANDS*EPC_SUM_W-1:0] clu_et3_c2;
  reg  [ANCHORS*EPC_SUM_W-1:0] clu_et2_s2;
  reg  [ CANDS*EPC_RAW3_W-1:0] clu_raw_s2;
  reg  [  CANDS*EPC_SUM_W-1:0] clu_et3_s2;
  reg  [   CANDS*EPC_ET_W-1:0] clu_center_s2;
  reg  [            CANDS-1:0] clu_local_max_s2;
  reg  [     CANDS*DIFF_W-1:0] clu_dx_s2;
  reg  [     CANDS*DIFF_W-1:0] clu_dy_s2;

  generate
    for (item = 0; item < ANCHORS; item = item + 1) begin : g_et2
      assign clu_et2_c2[item*EPC_SUM_W+:EPC_SUM_W] = clu_sat2_s1[item] ?
          EPC_SUM_SAT : clu_sum2_s1[item*EPC_SUM_W+:EPC_SUM_W];
    end

    for (item = 0; item < CANDS; item = item + 1) begin : g_raw3
      localparam integer ANCHOR = item + NUM_COLS;

      wire [EPC_RAW3_W-1:0] clu_own_x = {2'b00, clu_sum2_s1[ANCHOR*EPC_SUM_W+:EPC_SUM_W]};
      wire [EPC_RAW3_W-1:0] clu_side_x = {
        1'b0, clu_side_s1[item*SIDE_W+:SIDE_W] & {SIDE_W{clu_mode3_s1}}
      };
      wire [EPC_RAW3_W-1:0] clu_raw = clu_own_x + clu_side_x;
      wire clu_sat = clu_sat2_s1[ANCHOR] | clu_side_sat_s1[item] | (clu_raw > {2'b00, EPC_SUM_SAT});

      assign clu_raw_c2[item*EPC_RAW3_W+:EPC_RAW3_W] = clu_raw;
      assign clu_et3_c2[item*EPC_SUM_W+:EPC_SUM_W] = clu_sat ? EPC_SUM_SAT : clu_raw[EPC_SUM_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    clu_et2_s2       <= clu_et2_c2;
    clu_raw_s2       <= clu_raw_c2;
    clu_et3_s2       <= clu_et3_c2;
    clu_center_s2    <= clu_center_s1;
    clu_local_max_s2 <= clu_local_max_s1;
    clu_dx_s2        <= clu_dx_s1;
    clu_dy_s2        <= clu_dy_s1;
  end

  // --------------------------------------------------------------------------
  // Stage 3: fraction test, quadrant and mode selection
  // --------------------------------------------------------------------------
  // The product and the center are compared in the stage that forms the
  // product, so only the one-bit result is registered per candidate. A
  // saturated center always passes, because its true energy is unknown.
  wire [ CANDS*EPC_SUM_W-1:0] clu_et_c3;
  wire [CANDS*EPC_QUAD_W-1:0] clu_quad_c3;
  wire [           CANDS-1:0] clu_candidate_c3;
  wire [           CANDS-1:0] clu_fraction_ok_c3;
  reg  [ CANDS*EPC_SUM_W-1:0] clu_et_s3;
  reg  [CANDS*EPC_QUAD_W-1:0] clu_quad_s3;
  reg  [           CANDS-1:0] clu_candidate_s3;
  reg  [           CANDS-1:0] clu_fraction_ok_s3;
  reg  [CANDS*EPC_RAW3_W-1:0] clu_raw_s3;
  reg  [    CANDS*DIFF_W-1:0] clu_dx_s3;
  reg  [    CANDS*DIFF_W-1:0] clu_dy_s3;

  wire                        clu_lowest_row_s2 = (clu_idx_s2 == FIRST_GROUP);

  generate
    for (slot = 1; slot <= EPC_ROWS_PER_WORD; slot = slot + 1) begin : g_select_row
      for (col = 0; col < NUM_COLS; col = col + 1) begin : g_select
        localparam integer CAND = (slot - 1) * NUM_COLS + col;
        localparam integer OWN = slot * NUM_COLS + col;

        wire [EPC_SUM_W-1:0] clu_own_et2 = clu_et2_s2[OWN*EPC_SUM_W+:EPC_SUM_W];
        wire [EPC_SUM_W-1:0] clu_et3 = clu_et3_s2[CAND*EPC_SUM_W+:EPC_SUM_W];
        wire [EPC_RAW3_W-1:0] clu_raw = clu_raw_s2[CAND*EPC_RAW3_W+:EPC_RAW3_W];
        wire clu_edge_row = (slot == 1) & clu_lowest_row_s2;

        wire [EPC_ET_W-1:0] clu_center = clu_center_s2[CAND*EPC_ET_W+:EPC_ET_W];
        wire [PROD_W-1:0] clu_center_x = {
          {(PROD_W - EPC_ET_W - CENTER_SHIFT) {1'b0}}, clu_center, {CENTER_SHIFT{1'b0}}
        };
        wire [PROD_W-1:0] clu_product = clu_fraction_s2 * clu_raw;

        assign clu_fraction_ok_c3[CAND] = (clu_center == EPC_ET_SAT) |
            (clu_center_x >= clu_product);
        assign clu_et_c3[CAND*EPC_SUM_W+:EPC_SUM_W] = clu_mode3_s2 ? clu_et3 : clu_own_et2;

        assign clu_candidate_c3[CAND] = clu_local_max_s2[CAND] & ~clu_edge_row;

        if (col == 0) begin : g_edge
          assign clu_quad_c3[CAND*EPC_QUAD_W+:EPC_QUAD_W] = QUAD_OWN;
        end else begin : g_inner
          // highest of the four 2x2 clusters holding the center, ties low
          wire [EPC_SUM_W-1:0] clu_et_0 = clu_et2_s2[(OWN-NUM_COLS-1)*EPC_SUM_W+:EPC_SUM_W];
          wire [EPC_SUM_W-1:0] clu_et_1 = clu_et2_s2[(OWN-NUM_COLS)*EPC_SUM_W+:EPC_SUM_W];
          wire [EPC_SUM_W-1:0] clu_et_2 = clu_et2_s2[(OWN-1)*EPC_SUM_W+:EPC_SUM_W];
          wire [EPC_SUM_W-1:0] clu_et_3 = clu_own_et2;
          wire clu_pick_1 = clu_et_1 > clu_et_0;
          wire clu_pick_3 = clu_et_3 > clu_et_2;
          wire [EPC_SUM_W-1:0] clu_low_best = clu_pick_1 ? clu_et_1 : clu_et_0;
          wire [EPC_SUM_W-1:0] clu_high_best = clu_pick_3 ? clu_et_3 : clu_et_2;
          wire [EPC_QUAD_W-1:0] clu_quad = (clu_high_best > clu_low_best) ?
              {1'b1, clu_pick_3} : {1'b0, clu_pick_1};

          assign clu_quad_c3[CAND*EPC_QUAD_W+:EPC_QUAD_W] =
              (clu_mode3_s2 & ~clu_edge_row) ? clu_quad : QUAD_OWN;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    clu_et_s3          <= clu_et_c3;
    clu_quad_s3        <= clu_quad_c3;
    clu_candidate_s3   <= clu_candidate_c3;
    clu_fraction_ok_s3 <= clu_fraction_ok_c3;
    clu_raw_s3         <= clu_raw_s2;
    clu_dx_s3          <= clu_dx_s2;
    clu_dy_s3          <= clu_dy_s2;
  end

  // --------------------------------------------------------------------------
  // Stage 4: qualification and outputs
  // --------------------------------------------------------------------------
  wire [CANDS-1:0] clu_qual_c4 = {CANDS{~clu_mode3_s3}} | (clu_candidate_s3 & clu_fraction_ok_s3);

  always @(posedge clk) begin
    clu_et_o   <= clu_et_s3;
    clu_qual_o <= clu_qual_c4;
    clu_quad_o <= clu_quad_s3;
    clu_raw_o  <= clu_raw_s3;
    clu_dx_o   <= clu_dx_s3;
    clu_dy_o   <= clu_dy_s3;
  end

endmodule
