// ============================================================================
// epc_maxfind_checker.sv : block maxima order, timing and values
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_maxfind_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         clu_valid_i,
    input logic [  2:0] clu_idx_i,
    input logic [ 11:0] clu_bx_i,
    input logic [639:0] clu_et_i,
    input logic [ 63:0] clu_qual_i,
    input logic [127:0] clu_quad_i,
    input logic [767:0] clu_raw_i,
    input logic [703:0] clu_dx_i,
    input logic [703:0] clu_dy_i,
    input logic         mxf_valid_o,
    input logic [  1:0] mxf_pair_o,
    input logic [ 11:0] mxf_bx_o,
    input logic [ 19:0] mxf_et_o,
    input logic [ 11:0] mxf_addr_o,
    input logic [  3:0] mxf_quad_o,
    input logic [ 23:0] mxf_raw_o,
    input logic [ 21:0] mxf_dx_o,
    input logic [ 21:0] mxf_dy_o
);

  localparam int LATENCY = 2;

  // order checks wait until the group stream has run regularly after a cut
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
  // Group and pair history
  // --------------------------------------------------------------------------
  logic        seen_group_q;
  logic [ 2:0] last_group_q;
  logic [11:0] last_group_bx_q;
  logic        seen_pair_q;
  logic [ 1:0] last_pair_q;
  logic [11:0] last_pair_bx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_group_q    <= 1'b0;
      last_group_q    <= 3'd0;
      last_group_bx_q <= 12'd0;
      seen_pair_q     <= 1'b0;
      last_pair_q     <= 2'd0;
      last_pair_bx_q  <= 12'd0;
    end else begin
      if (clu_valid_i) begin
        seen_group_q    <= 1'b1;
        last_group_q    <= clu_idx_i;
        last_group_bx_q <= clu_bx_i;
      end
      if (mxf_valid_o) begin
        seen_pair_q    <= 1'b1;
        last_pair_q    <= mxf_pair_o;
        last_pair_bx_q <= mxf_bx_o;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input order
  // --------------------------------------------------------------------------
  // an odd group completes the block row that its even group started
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      clu_valid_i && clu_idx_i[0] |->
      seen_group_q && last_group_q == clu_idx_i - 3'd1 && last_group_bx_q == clu_bx_i)
  else $error("maxfind: odd row group without its even group");

  // --------------------------------------------------------------------------
  // One output per block pair
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      clu_valid_i && clu_idx_i[0] |->
      ##LATENCY mxf_valid_o && mxf_pair_o == $past(
      clu_idx_i[2:1], LATENCY
  ) && mxf_bx_o == $past(
      clu_bx_i, LATENCY
  ))
  else $error("maxfind: block pair missing or late");

  assert property (@(posedge clk) disable iff (!rst_n || !steady) mxf_valid_o |-> $past(
      clu_valid_i && clu_idx_i[0], LATENCY
  ))
  else $error("maxfind: block pair without a completed block row");

  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      mxf_valid_o && mxf_pair_o != 2'd0 |->
      seen_pair_q && last_pair_q == mxf_pair_o - 2'd1 && last_pair_bx_q == mxf_bx_o)
  else $error("maxfind: block pairs out of order");

  // --------------------------------------------------------------------------
  // Reference block maxima, a plain scan in address order
  // --------------------------------------------------------------------------
  logic [ 1:0]      group_found;
  logic [ 1:0][9:0] group_et;
  logic [ 1:0][4:0] group_addr;
  logic [ 1:0][1:0] group_quad;
  logic [ 1:0][33:0] group_terms;
  logic [ 1:0]      even_found_q;
  logic [ 1:0][9:0] even_et_q;
  logic [ 1:0][4:0] even_addr_q;
  logic [ 1:0][1:0] even_quad_q;
  logic [ 1:0][33:0] even_terms_q;
  logic [19:0]      ref_et;
  logic [11:0]      ref_addr;
  logic [ 3:0]      ref_quad;
  logic [ 1:0][33:0] ref_terms;

  always_comb begin
    for (int blk = 0; blk < 2; blk++) begin
      group_found[blk] = 1'b0;
      group_et[blk]    = 10'd0;
      group_addr[blk]  = 5'd0;
      group_quad[blk]  = 2'd3;
      group_terms[blk] = '0;
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 8; col++) begin
          int cand;
          cand = row * 16 + blk * 8 + col;
          if (clu_qual_i[cand] && (!group_found[blk] || clu_et_i[cand*10+:10] > group_et[blk])) begin
            group_found[blk] = 1'b1;
            group_et[blk]    = clu_et_i[cand*10+:10];
            group_addr[blk]  = 5'(row * 8 + col);
            group_quad[blk]  = clu_quad_i[cand*2+:2];
            group_terms[blk] = {clu_raw_i[cand*12+:12], clu_dx_i[cand*11+:11], clu_dy_i[cand*11+:11]};
          end
        end
      end

      if (group_found[blk] && (!even_found_q[blk] || group_et[blk] > even_et_q[blk])) begin
        ref_et[blk*10+:10] = group_et[blk];
        ref_addr[blk*6+:6] = {1'b1, group_addr[blk]};
        ref_quad[blk*2+:2] = group_quad[blk];
        ref_terms[blk]     = group_terms[blk];
      end else if (even_found_q[blk]) begin
        ref_et[blk*10+:10] = even_et_q[blk];
        ref_addr[blk*6+:6] = {1'b0, even_addr_q[blk]};
        ref_quad[blk*2+:2] = even_quad_q[blk];
        ref_terms[blk]     = even_terms_q[blk];
      end else begin
        ref_et[blk*10+:10] = 10'd0;
        ref_addr[blk*6+:6] = 6'd0;
        ref_quad[blk*2+:2] = 2'd3;
        ref_terms[blk]     = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_found_q <= '0;
      even_et_q    <= '0;
      even_addr_q  <= '0;
      even_quad_q  <= '0;
      even_terms_q <= '0;
    end else if (clu_valid_i && !clu_idx_i[0]) begin
      even_found_q <= group_found;
      even_et_q    <= group_et;
      even_addr_q  <= group_addr;
      even_quad_q  <= group_quad;
      even_terms_q <= group_terms;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      clu_valid_i && clu_idx_i[0] |->
      ##LATENCY mxf_et_o == $past(
      ref_et, LATENCY
  ) && mxf_addr_o == $past(
      ref_addr, LATENCY
  ) && mxf_quad_o == $past(
      ref_quad, LATENCY
  ))
  else $error("maxfind: block maximum differs from the reference scan");

  // The winner's raw sum and differences travel with it, and a block without
  // a qualified candidate reports zeros.
  wire [67:0] mxf_terms = {
    mxf_raw_o[12+:12], mxf_dx_o[11+:11], mxf_dy_o[11+:11],
    mxf_raw_o[0+:12], mxf_dx_o[0+:11], mxf_dy_o[0+:11]
  };

  a_winner_terms :
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      clu_valid_i && clu_idx_i[0] |-> ##LATENCY mxf_terms == $past(ref_terms, LATENCY))
  else $error("maxfind: raw sum or differences differ from those of the winner");

endmodule

bind epc_maxfind epc_maxfind_checker u_maxfind_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .clu_valid_i(clu_valid_i),
    .clu_idx_i  (clu_idx_i),
    .clu_bx_i   (clu_bx_i),
    .clu_et_i   (clu_et_i),
    .clu_qual_i (clu_qual_i),
    .clu_quad_i (clu_quad_i),
    .clu_raw_i  (clu_raw_i),
    .clu_dx_i   (clu_dx_i),
    .clu_dy_i   (clu_dy_i),
    .mxf_valid_o(mxf_valid_o),
    .mxf_pair_o (mxf_pair_o),
    .mxf_bx_o   (mxf_bx_o),
    .mxf_et_o   (mxf_et_o),
    .mxf_addr_o (mxf_addr_o),
    .mxf_quad_o (mxf_quad_o),
    .mxf_raw_o  (mxf_raw_o),
    .mxf_dx_o   (mxf_dx_o),
    .mxf_dy_o   (mxf_dy_o)
);

/* verilator lint_on SYNCASYNCNET */
