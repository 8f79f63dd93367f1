// ============================================================================
// epc_position_checker.sv : maximum finder to divider hand-off
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_position_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        clu_valid_i,
    input logic [ 2:0] clu_idx_i,
    input logic [11:0] clu_bx_i,
    input logic        mxf_valid_i,
    input logic [19:0] mxf_et_i,
    input logic [23:0] mxf_raw_i,
    input logic [21:0] mxf_dx_i,
    input logic [21:0] mxf_dy_i,
    // only the bank bit of the epoch is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 3:0] mxf_epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ 1:0] cfg_cluster3_i,
    input logic        cog_valid_i,
    input logic [ 2:0] cog_block_i,
    input logic [ 7:0] cog_pos_i
);

  localparam logic [9:0] SUM_SAT = 10'd1023;
  localparam logic [11:0] TOWER_SAT = 12'd255;
  // block 2p leaves the divider six cycles after its pair, block 2p + 1 seven
  localparam int EVEN_DELAY = 6;
  localparam int ODD_DELAY = 7;
  localparam int LIMIT_2X2 = 4;
  localparam int LIMIT_3X3 = 6;

  // A restart can join row groups of two crossings in one pair, each under
  // its own mode, so the mode-dependent range waits for a regular stream.
  logic steady;

  epc_stream_watch u_watch (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (clu_valid_i),
      .idx   (clu_idx_i),
      .bx    (clu_bx_i),
      .steady(steady)
  );

  // --------------------------------------------------------------------------
  // Terms of each block maximum
  // --------------------------------------------------------------------------
  // The raw sum belongs to the reported maximum, so it equals the ET unless
  // a tower of the cluster is saturated, and each difference is bounded by it.
  // The divider relies on the bound for |N| <= 8S.
  for (genvar blk = 0; blk < 2; blk++) begin : g_block
    wire        [ 9:0] et = mxf_et_i[blk*10+:10];
    wire        [11:0] raw = mxf_raw_i[blk*12+:12];
    wire signed [11:0] dx = 12'(signed'(mxf_dx_i[blk*11+:11]));
    wire signed [11:0] dy = 12'(signed'(mxf_dy_i[blk*11+:11]));
    wire        [11:0] dx_size = dx < 0 ? 12'(-dx) : 12'(dx);
    wire        [11:0] dy_size = dy < 0 ? 12'(-dy) : 12'(dy);

    a_raw_matches_et :
    assert property (@(posedge clk) disable iff (!rst_n)
        mxf_valid_i |-> (et != SUM_SAT && raw == 12'(et)) || (et == SUM_SAT && raw >= TOWER_SAT))
    else $error("position: block %0d raw sum %0d for ET %0d", blk, raw, et);

    a_differences_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        mxf_valid_i |-> dx_size <= raw && dy_size <= raw)
    else $error("position: block %0d differences %0d, %0d beyond raw sum %0d", blk, dx, dy, raw);
  end

  // --------------------------------------------------------------------------
  // Offsets handed to the particle ID unit
  // --------------------------------------------------------------------------
  // A qualified 3x3 maximum holds at least as much as each included
  // neighbour, which keeps both offsets within 6 eighths, and a 2x2 cluster
  // stays within 4.
  logic [ODD_DELAY-1:0] mode3_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mode3_history_q <= '0;
    else mode3_history_q <= {mode3_history_q[ODD_DELAY-2:0], cfg_cluster3_i[mxf_epoch_i[0]]};
  end

  wire mode3_block = mode3_history_q[cog_block_i[0] ? ODD_DELAY - 1 : EVEN_DELAY - 1];
  wire signed [4:0] offset_x = 5'(signed'(cog_pos_i[3:0]));
  wire signed [4:0] offset_y = 5'(signed'(cog_pos_i[7:4]));
  wire signed [4:0] limit = mode3_block ? 5'(LIMIT_3X3) : 5'(LIMIT_2X2);

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      cog_valid_i |-> offset_x <= limit && offset_x >= -limit && offset_y <= limit
      && offset_y >= -limit)
  else $error("position: block %0d offsets %0d, %0d beyond +-%0d", cog_block_i, offset_x, offset_y,
              limit);

  cover property (@(posedge clk) disable iff (!rst_n || !steady)
      cog_valid_i && mode3_block && (offset_x == 5'sd6 || offset_y == -5'sd6));
  cover property (@(posedge clk) disable iff (!rst_n || !steady)
      cog_valid_i && !mode3_block && (offset_x == -5'sd4 || offset_y == 5'sd4));

endmodule

bind epc_top epc_position_checker u_position_checker (
    .clk           (clk),
    .rst_n         (rst_cog_n),
    .clu_valid_i   (clu_valid),
    .clu_idx_i     (clu_idx),
    .clu_bx_i      (clu_bx),
    .mxf_valid_i   (mxf_valid),
    .mxf_et_i      (mxf_et),
    .mxf_raw_i     (mxf_raw),
    .mxf_dx_i      (mxf_dx),
    .mxf_dy_i      (mxf_dy),
    .mxf_epoch_i   (mxf_epoch),
    .cfg_cluster3_i(cfg_cluster3),
    .cog_valid_i   (cog_valid),
    .cog_block_i   (cog_block),
    .cog_pos_i     (cog_pos)
);

/* verilator lint_on SYNCASYNCNET */
