// ============================================================================
// epc_maxfind.v : highest qualified cluster per 8x8 block
// ============================================================================

module epc_maxfind (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clu_valid_i,
    input  wire [  2:0] clu_idx_i,
    input  wire [639:0] clu_et_i,
    input  wire [ 63:0] clu_qual_i,
    input  wire [127:0] clu_quad_i,
    input  wire [767:0] clu_raw_i,
    input  wire [703:0] clu_dx_i,
    input  wire [703:0] clu_dy_i,
    input  wire [ 11:0] clu_bx_i,
    input  wire [  3:0] clu_epoch_i,
    input  wire         clu_degraded_i,
    output reg          mxf_valid_o,
    output reg  [  1:0] mxf_pair_o,
    output reg  [ 19:0] mxf_et_o,
    output reg  [ 11:0] mxf_addr_o,
    output reg  [  3:0] mxf_quad_o,
    output reg  [ 23:0] mxf_raw_o,
    output reg  [ 21:0] mxf_dx_o,
    output reg  [ 21:0] mxf_dy_o,
    output reg  [ 11:0] mxf_bx_o,
    output reg  [  3:0] mxf_epoch_o,
    output reg          mxf_degraded_o
);

  `include "epc_defs.vh"

  // --------------------------------------------------------------------------
  // Tree entry {qual, et, index, quad, raw, dx, dy}, compared on {qual, et}
  // --------------------------------------------------------------------------
  localparam integer IDX_W = 5;
  localparam integer KEY_W = 1 + EPC_SUM_W;
  localparam integer DIFF_W = EPC_COG_DIFF_W;
  localparam integer RAW_W = EPC_COG_RAW_W;
  localparam integer TERMS_W = RAW_W + 2 * DIFF_W;
  localparam integer ENT_W = KEY_W + IDX_W + EPC_QUAD_W + TERMS_W;
  localparam integer DY_LSB = 0;
  localparam integer DX_LSB = DY_LSB + DIFF_W;
  localparam integer RAW_LSB = DX_LSB + DIFF_W;
  localparam integer QUAD_LSB = RAW_LSB + RAW_W;
  localparam integer IDX_LSB = QUAD_LSB + EPC_QUAD_W;
  localparam integer ET_LSB = IDX_LSB + IDX_W;
  localparam integer KEY_LSB = ET_LSB;
  localparam integer QUAL_BIT = ENT_W - 1;

  localparam integer GROUP_CANDS = EPC_CANDS_PER_WORD / 2;
  localparam integer PARTIALS = 4;
  localparam integer BLOCK_COLS = 2;
  localparam [EPC_QUAD_W-1:0] QUAD_NONE = 2'd3;

  // the lower-addressed entry keeps a tie
  function automatic [ENT_W-1:0] pick;
    input [ENT_W-1:0] lower;
    input [ENT_W-1:0] upper;
    begin
      if (upper[KEY_LSB+:KEY_W] > lower[KEY_LSB+:KEY_W]) pick = upper;
      else pick = lower;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: 32 candidates to 4 per block
  // --------------------------------------------------------------------------
  reg [BLOCK_COLS*GROUP_CANDS*ENT_W-1:0] mxf_cand_s0;
  reg [BLOCK_COLS*PARTIALS*ENT_W-1:0] mxf_part_s0;
  reg [BLOCK_COLS*GROUP_CANDS*ENT_W/2-1:0] mxf_lvl1_s0;
  reg [BLOCK_COLS*GROUP_CANDS*ENT_W/4-1:0] mxf_lvl2_s0;

  integer blk;
  integer row;
  integer col;
  integer cand;
  integer ent;

  always @* begin
    for (blk = 0; blk < BLOCK_COLS; blk = blk + 1) begin
      for (row = 0; row < EPC_ROWS_PER_WORD; row = row + 1) begin
        for (col = 0; col < EPC_BLOCK_DIM; col = col + 1) begin
          cand = row * EPC_COLS + blk * EPC_BLOCK_DIM + col;
          ent = blk * GROUP_CANDS + row * EPC_BLOCK_DIM + col;
          mxf_cand_s0[ent*ENT_W+:ENT_W] = {
            clu_qual_i[cand],
            clu_et_i[cand*EPC_SUM_W+:EPC_SUM_W],
            row[1:0],
            col[2:0],
            clu_quad_i[cand*EPC_QUAD_W+:EPC_QUAD_W],
            clu_raw_i[cand*RAW_W+:RAW_W],
            clu_dx_i[cand*DIFF_W+:DIFF_W],
            clu_dy_i[cand*DIFF_W+:DIFF_W]
          };
        end
      end
    end

    for (ent = 0; ent < BLOCK_COLS * GROUP_CANDS / 2; ent = ent + 1) begin
      mxf_lvl1_s0[ent*ENT_W+:ENT_W] =
          pick(mxf_cand_s0[(2*ent)*ENT_W+:ENT_W], mxf_cand_s0[(2*ent+1)*ENT_W+:ENT_W]);
    end
    for (ent = 0; ent < BLOCK_COLS * GROUP_CANDS / 4; ent = ent + 1) begin
      mxf_lvl2_s0[ent*ENT_W+:ENT_W] =
          pick(mxf_lvl1_s0[(2*ent)*ENT_W+:ENT_W], mxf_lvl1_s0[(2*ent+1)*ENT_W+:ENT_W]);
    end
    for (ent = 0; ent < BLOCK_COLS * PARTIALS; ent = ent + 1) begin
      mxf_part_s0[ent*ENT_W+:ENT_W] =
          pick(mxf_lvl2_s0[(2*ent)*ENT_W+:ENT_W], mxf_lvl2_s0[(2*ent+1)*ENT_W+:ENT_W]);
    end
  end

  reg                                 mxf_valid_s1;
  reg [                          2:0] mxf_group_s1;
  reg [BLOCK_COLS*PARTIALS*ENT_W-1:0] mxf_part_s1;
  reg [                 EPC_BX_W-1:0] mxf_bx_s1;
  reg [              EPC_EPOCH_W-1:0] mxf_epoch_s1;
  reg                                 mxf_degraded_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxf_valid_s1 <= 1'b0;
      mxf_group_s1 <= 3'd0;
    end else begin
      mxf_valid_s1 <= clu_valid_i;
      if (clu_valid_i) mxf_group_s1 <= clu_idx_i;
    end
  end

  always @(posedge clk) begin
    if (clu_valid_i) begin
      mxf_part_s1     <= mxf_part_s0;
      mxf_bx_s1       <= clu_bx_i;
      mxf_epoch_s1    <= clu_epoch_i;
      mxf_degraded_s1 <= clu_degraded_i;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: 4 to 1 per block, then join the two groups of a block row
  // --------------------------------------------------------------------------
  reg [BLOCK_COLS*ENT_W-1:0] mxf_group_best_s1;
  reg [BLOCK_COLS*ENT_W-1:0] mxf_even_q;
  reg                        mxf_even_degraded_q;
  reg [BLOCK_COLS*ENT_W-1:0] mxf_best_s1;
  reg [      BLOCK_COLS-1:0] mxf_upper_win_s1;
  reg [BLOCK_COLS*ENT_W-1:0] mxf_lower_s1;
  reg [BLOCK_COLS*ENT_W-1:0] mxf_upper_s1;

  always @* begin
    for (blk = 0; blk < BLOCK_COLS; blk = blk + 1) begin
      mxf_lower_s1[blk*ENT_W+:ENT_W] = pick(mxf_part_s1[(blk*PARTIALS+0)*ENT_W+:ENT_W],
                                            mxf_part_s1[(blk*PARTIALS+1)*ENT_W+:ENT_W]);
      mxf_upper_s1[blk*ENT_W+:ENT_W] = pick(mxf_part_s1[(blk*PARTIALS+2)*ENT_W+:ENT_W],
                                            mxf_part_s1[(blk*PARTIALS+3)*ENT_W+:ENT_W]);
      mxf_group_best_s1[blk*ENT_W+:ENT_W] =
          pick(mxf_lower_s1[blk*ENT_W+:ENT_W], mxf_upper_s1[blk*ENT_W+:ENT_W]);

      // the even group holds the lower four rows, so it keeps a tie
      mxf_upper_win_s1[blk] = mxf_group_best_s1[blk*ENT_W+KEY_LSB+:KEY_W] >
          mxf_even_q[blk*ENT_W+KEY_LSB+:KEY_W];
      mxf_best_s1[blk*ENT_W+:ENT_W] = mxf_upper_win_s1[blk] ?
          mxf_group_best_s1[blk*ENT_W+:ENT_W] : mxf_even_q[blk*ENT_W+:ENT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxf_even_q          <= {BLOCK_COLS * ENT_W{1'b0}};
      mxf_even_degraded_q <= 1'b0;
    end else if (mxf_valid_s1 && !mxf_group_s1[0]) begin
      mxf_even_q          <= mxf_group_best_s1;
      mxf_even_degraded_q <= mxf_degraded_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Block pair output
  // --------------------------------------------------------------------------
  reg [ BLOCK_COLS*EPC_SUM_W-1:0] mxf_et_s1;
  reg [BLOCK_COLS*EPC_ADDR_W-1:0] mxf_addr_s1;
  reg [BLOCK_COLS*EPC_QUAD_W-1:0] mxf_quad_s1;
  reg [     BLOCK_COLS*RAW_W-1:0] mxf_raw_s1;
  reg [    BLOCK_COLS*DIFF_W-1:0] mxf_dx_s1;
  reg [    BLOCK_COLS*DIFF_W-1:0] mxf_dy_s1;
  reg [                ENT_W-1:0] mxf_win_s1;

  // no qualified candidate reads as ET 0, address 0, quadrant 3, zero terms
  always @* begin
    for (blk = 0; blk < BLOCK_COLS; blk = blk + 1) begin
      mxf_win_s1 = mxf_best_s1[blk*ENT_W+:ENT_W];
      if (mxf_win_s1[QUAL_BIT]) begin
        mxf_et_s1[blk*EPC_SUM_W+:EPC_SUM_W] = mxf_win_s1[ET_LSB+:EPC_SUM_W];
        mxf_addr_s1[blk*EPC_ADDR_W+:EPC_ADDR_W] = {
          mxf_upper_win_s1[blk], mxf_win_s1[IDX_LSB+:IDX_W]
        };
        mxf_quad_s1[blk*EPC_QUAD_W+:EPC_QUAD_W] = mxf_win_s1[QUAD_LSB+:EPC_QUAD_W];
        mxf_raw_s1[blk*RAW_W+:RAW_W] = mxf_win_s1[RAW_LSB+:RAW_W];
        mxf_dx_s1[blk*DIFF_W+:DIFF_W] = mxf_win_s1[DX_LSB+:DIFF_W];
        mxf_dy_s1[blk*DIFF_W+:DIFF_W] = mxf_win_s1[DY_LSB+:DIFF_W];
      end else begin
        mxf_et_s1[blk*EPC_SUM_W+:EPC_SUM_W]     = {EPC_SUM_W{1'b0}};
        mxf_addr_s1[blk*EPC_ADDR_W+:EPC_ADDR_W] = {EPC_ADDR_W{1'b0}};
        mxf_quad_s1[blk*EPC_QUAD_W+:EPC_QUAD_W] = QUAD_NONE;
        mxf_raw_s1[blk*RAW_W+:RAW_W]            = {RAW_W{1'b0}};
        mxf_dx_s1[blk*DIFF_W+:DIFF_W]           = {DIFF_W{1'b0}};
        mxf_dy_s1[blk*DIFF_W+:DIFF_W]           = {DIFF_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mxf_valid_o    <= 1'b0;
      mxf_pair_o     <= 2'd0;
      mxf_et_o       <= {BLOCK_COLS * EPC_SUM_W{1'b0}};
      mxf_addr_o     <= {BLOCK_COLS * EPC_ADDR_W{1'b0}};
      mxf_quad_o     <= {BLOCK_COLS{QUAD_NONE}};
      mxf_raw_o      <= {BLOCK_COLS * RAW_W{1'b0}};
      mxf_dx_o       <= {BLOCK_COLS * DIFF_W{1'b0}};
      mxf_dy_o       <= {BLOCK_COLS * DIFF_W{1'b0}};
      mxf_bx_o       <= {EPC_BX_W{1'b0}};
      mxf_epoch_o    <= {EPC_EPOCH_W{1'b0}};
      mxf_degraded_o <= 1'b0;
    end else begin
      mxf_valid_o <= mxf_valid_s1 && mxf_group_s1[0];
      if (mxf_valid_s1 && mxf_group_s1[0]) begin
        mxf_pair_o     <= mxf_group_s1[2:1];
        mxf_et_o       <= mxf_et_s1;
        mxf_addr_o     <= mxf_addr_s1;
        mxf_quad_o     <= mxf_quad_s1;
        mxf_raw_o      <= mxf_raw_s1;
        mxf_dx_o       <= mxf_dx_s1;
        mxf_dy_o       <= mxf_dy_s1;
        mxf_bx_o       <= mxf_bx_s1;
        mxf_epoch_o    <= mxf_epoch_s1;
        mxf_degraded_o <= mxf_degraded_s1 | mxf_even_degraded_q;
      end
    end
  end

endmodule
