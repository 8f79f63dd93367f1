// ============================================================================
// epc_cluster_checker.sv : tower image and cluster former assertions
// ============================================================================

// ----------------------------------------------------------------------------
// Stream regularity
// ----------------------------------------------------------------------------
// A BCR that moves the timeline cuts a stream short or starts the next one
// early. Order checks downstream of such a cut are held off until the stream
// has run regularly for HOLD cycles, because the crossings in flight are
// flagged degraded and carry no defined content.
/* verilator lint_off DECLFILENAME */
module epc_stream_watch #(
    parameter int HOLD = 40
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic        valid,
    input  logic [ 2:0] idx,
    input  logic [11:0] bx,
    output logic        steady
);

  logic        mid_q;
  logic [ 2:0] idx_q;
  logic [11:0] bx_q;
  logic [3:0] gap_q;
  logic [5:0] hold_q;

  wire first = valid && idx == 3'd0;
  wire cut = mid_q && !(valid && idx == idx_q + 3'd1);
  wire early = first && gap_q != 4'd9;
  wire mixed = valid && !first && bx != bx_q;
  wire irregular = cut || early || mixed || (valid && !first && !mid_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q  <= 1'b0;
      idx_q  <= 3'd0;
      bx_q   <= 12'd0;
      gap_q  <= 4'd15;
      hold_q <= 6'(HOLD);
    end else begin
      mid_q <= valid && idx != 3'd7;
      idx_q <= idx;
      if (valid) bx_q <= bx;
      if (first) gap_q <= 4'd0;
      else if (gap_q != 4'd15) gap_q <= gap_q + 4'd1;
      if (irregular) hold_q <= 6'(HOLD);
      else if (hold_q != 6'd0) hold_q <= hold_q - 6'd1;
    end
  end

  assign steady = hold_q == 6'd0 && !irregular;

endmodule
/* verilator lint_on DECLFILENAME */

// ----------------------------------------------------------------------------
// Tower image
// ----------------------------------------------------------------------------
// Both checkers of the cluster path live in this file.
/* verilator lint_off DECLFILENAME */
module epc_tower_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         aln_main_valid_i,
    input logic [  2:0] aln_main_idx_i,
    input logic         twr_last_q,
    input logic         twr_valid_o,
    input logic [  2:0] twr_idx_o,
    input logic [135:0] twr_row_below,
    input logic [ 15:0] twr_right_below,
    input logic [ 15:0] twr_up_below,
    input logic [ 11:0] twr_bx_o,
    input logic [  3:0] twr_epoch_o,
    input logic         twr_degraded_o,
    input logic         twr_ps_valid_o,
    input logic [626:0] twr_ps_o,
    input logic [626:0] twr_bp_o,
    input logic [ 11:0] twr_ps_bx_o
);

  localparam logic [2:0] LAST_IDX = 3'd7;

  // Checks run from the first cycle after reset. Verilator samples a disable
  // condition like data, so rst_n itself would also be a synchronous input.
  // The flag starts clear because the first edge can come before any reset
  // edge when rst_n powers up low.
  logic active_q;

  initial active_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  logic steady;

  epc_stream_watch u_watch (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (aln_main_valid_i),
      .idx   (aln_main_idx_i),
      .bx    (12'd0),
      .steady(steady)
  );

  // input stream order
  a_in_first :
  assert property (@(posedge clk) disable iff (!active_q) $rose(
      aln_main_valid_i
  ) |-> aln_main_idx_i == 3'd0);

  // A BCR that moves the timeline may cut a stream short or start the next
  // one at once, so a word is followed by its successor, by a new first word
  // or by an idle cycle, never by a skipped index.
  a_in_next :
  assert property (@(posedge clk) disable iff (!active_q)
      aln_main_valid_i && aln_main_idx_i != LAST_IDX
      |=> !aln_main_valid_i || aln_main_idx_i == 3'd0 || aln_main_idx_i == $past(
      aln_main_idx_i
  ) + 3'd1);

  // The last group is emitted in the cycle after word 8, which is idle or
  // the first word of a restarted stream.
  a_in_gap :
  assert property (@(posedge clk) disable iff (!active_q)
      twr_last_q |-> !aln_main_valid_i || aln_main_idx_i == 3'd0);

  // output groups
  a_out_first :
  assert property (@(posedge clk) disable iff (!active_q || !steady) $rose(twr_valid_o) |-> twr_idx_o == 3'd0);

  a_out_next :
  assert property (@(posedge clk) disable iff (!active_q || !steady)
      twr_valid_o && twr_idx_o != LAST_IDX
      |=> twr_valid_o && twr_idx_o == $past(
      twr_idx_o
  ) + 3'd1);

  a_out_end :
  assert property (@(posedge clk) disable iff (!active_q || !steady)
      twr_valid_o && twr_idx_o == LAST_IDX |=> !twr_valid_o);

  a_out_meta :
  assert property (@(posedge clk) disable iff (!active_q || !steady)
      twr_valid_o && twr_idx_o != 3'd0
      |-> $stable(
      twr_bx_o
  ) && $stable(
      twr_epoch_o
  ) && $stable(
      twr_degraded_o
  ));

  a_row_below_zero :
  assert property (@(posedge clk) disable iff (!active_q)
      twr_valid_o && twr_idx_o == 3'd0
      |-> twr_row_below == '0 && twr_right_below == '0 && twr_up_below == '0);

  // preshower image, one pulse per crossing
  a_ps_with_group :
  assert property (@(posedge clk) disable iff (!active_q || !steady)
      twr_ps_valid_o |-> twr_valid_o && twr_idx_o == 3'd6 && twr_ps_bx_o == twr_bx_o);

  a_ps_per_crossing :
  assert property (@(posedge clk) disable iff (!active_q || !steady)
      twr_valid_o && twr_idx_o == LAST_IDX |-> $past(
      twr_ps_valid_o
  ));

  a_ps_hold :
  assert property (@(posedge clk) disable iff (!active_q) !twr_ps_valid_o |-> $stable(
      twr_ps_o
  ) && $stable(
      twr_bp_o
  ) && $stable(
      twr_ps_bx_o
  ));

endmodule
/* verilator lint_on DECLFILENAME */

// ----------------------------------------------------------------------------
// Cluster former
// ----------------------------------------------------------------------------
module epc_cluster_checker #(
    parameter int NUM_COLS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     twr_valid_i,
    input logic [              2:0] twr_idx_i,
    input logic [             11:0] twr_bx_i,
    input logic [              3:0] twr_epoch_i,
    input logic                     twr_degraded_i,
    input logic [              1:0] cfg_cluster3_i,
    input logic                     clu_valid_s2,
    input logic [4*12*NUM_COLS-1:0] clu_raw_s2,
    input logic [4*10*NUM_COLS-1:0] clu_et3_s2,
    input logic                     clu_valid_o,
    input logic [              2:0] clu_idx_o,
    input logic [4*10*NUM_COLS-1:0] clu_et_o,
    input logic [   4*NUM_COLS-1:0] clu_qual_o,
    input logic [ 4*2*NUM_COLS-1:0] clu_quad_o,
    input logic [4*12*NUM_COLS-1:0] clu_raw_o,
    input logic [4*11*NUM_COLS-1:0] clu_dx_o,
    input logic [4*11*NUM_COLS-1:0] clu_dy_o,
    input logic [             11:0] clu_bx_o,
    input logic [              3:0] clu_epoch_o,
    input logic                     clu_degraded_o
);

  localparam int LATENCY = 4;
  localparam int CANDS = 4 * NUM_COLS;
  localparam logic [2:0] LAST_IDX = 3'd7;
  localparam logic [9:0] SUM_SAT = 10'd1023;
  localparam logic [9:0] SUM2_MAX = 10'd1016;
  localparam logic [11:0] RAW_SAT = 12'd1023;
  localparam logic [11:0] RAW2_MAX = 12'd1020;
  localparam logic [11:0] RAW_TOWER_SAT = 12'd255;

  // Checks run from the first cycle after reset, and the latency checks
  // wait until the pipeline holds only inputs from after reset.
  logic [2:0] settle_q;
  wire        active = settle_q != 3'd0;

  initial settle_q = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != 3'(LATENCY)) begin
      settle_q <= settle_q + 3'd1;
    end
  end

  logic steady;

  epc_stream_watch u_watch (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (twr_valid_i),
      .idx   (twr_idx_i),
      .bx    (twr_bx_i),
      .steady(steady)
  );

  // mode of the crossing on the outputs
  wire mode3_o = cfg_cluster3_i[clu_epoch_o[0]];

  // output groups
  a_out_first :
  assert property (@(posedge clk) disable iff (!active || !steady) $rose(clu_valid_o) |-> clu_idx_o == 3'd0);

  a_out_next :
  assert property (@(posedge clk) disable iff (!active || !steady)
      clu_valid_o && clu_idx_o != LAST_IDX
      |=> clu_valid_o && clu_idx_o == $past(
      clu_idx_o
  ) + 3'd1);

  a_out_end :
  assert property (@(posedge clk) disable iff (!active || !steady)
      clu_valid_o && clu_idx_o == LAST_IDX |=> !clu_valid_o);

  a_out_meta :
  assert property (@(posedge clk) disable iff (!active || !steady)
      clu_valid_o && clu_idx_o != 3'd0
      |-> $stable(
      clu_bx_o
  ) && $stable(
      clu_epoch_o
  ) && $stable(
      clu_degraded_o
  ));

  // fixed latency
  a_latency_valid :
  assert property (@(posedge clk) disable iff (!active || !steady)
      settle_q == 3'(LATENCY) |-> clu_valid_o == $past(
      twr_valid_i, LATENCY
  ));

  a_latency_group :
  assert property (@(posedge clk) disable iff (!active || !steady)
      settle_q == 3'(LATENCY) && clu_valid_o
      |-> clu_idx_o == $past(
      twr_idx_i, LATENCY
  ) && clu_bx_o == $past(
      twr_bx_i, LATENCY
  ) && clu_epoch_o == $past(
      twr_epoch_i, LATENCY
  ) && clu_degraded_o == $past(
      twr_degraded_i, LATENCY
  ));

  // 2x2 mode, every candidate qualified with quadrant 3
  a_sum2_flags :
  assert property (@(posedge clk) disable iff (!active)
      clu_valid_o && !mode3_o |-> clu_qual_o == '1 && clu_quad_o == '1);

  // 3x3 mode, no maximum in column 0 or row 0
  a_sum3_edges :
  assert property (@(posedge clk) disable iff (!active)
      clu_valid_o && mode3_o |-> clu_qual_o[0] == 1'b0
          && clu_qual_o[NUM_COLS] == 1'b0
          && clu_qual_o[2*NUM_COLS] == 1'b0
          && clu_qual_o[3*NUM_COLS] == 1'b0
          && (clu_idx_o != 3'd0 || clu_qual_o[NUM_COLS-1:0] == '0));

  // per candidate
  for (genvar cand = 0; cand < CANDS; cand++) begin : g_cand
    wire [ 9:0] et = clu_et_o[cand*10+:10];
    wire [ 1:0] quad = clu_quad_o[cand*2+:2];
    wire [11:0] raw3 = clu_raw_s2[cand*12+:12];
    wire [ 9:0] et3 = clu_et3_s2[cand*10+:10];
    wire        edge_cand = (cand % NUM_COLS == 0) || (cand < NUM_COLS && clu_idx_o == 3'd0);

    // a 2x2 sum tops out at 1016 unless saturated
    a_sum2_range :
    assert property (@(posedge clk) disable iff (!active)
        clu_valid_o && !mode3_o |-> et <= SUM2_MAX || et == SUM_SAT);

    a_sum3_clip :
    assert property (@(posedge clk) disable iff (!active)
        clu_valid_s2 && raw3 > RAW_SAT |-> et3 == SUM_SAT);

    a_sum3_quad_edge :
    assert property (@(posedge clk) disable iff (!active)
        clu_valid_o && mode3_o && edge_cand |-> quad == 2'd3);

    // position terms against the ET of the same candidate
    wire        [11:0] raw = clu_raw_o[cand*12+:12];
    wire signed [11:0] dx = 12'(signed'(clu_dx_o[cand*11+:11]));
    wire signed [11:0] dy = 12'(signed'(clu_dy_o[cand*11+:11]));
    wire        [11:0] dx_size = dx < 0 ? 12'(-dx) : 12'(dx);
    wire        [11:0] dy_size = dy < 0 ? 12'(-dy) : 12'(dy);

    // The ET is the raw sum unless a tower of the cluster is saturated.
    a_terms_et :
    assert property (@(posedge clk) disable iff (!active)
        clu_valid_o |-> 12'(et) == raw || (et == SUM_SAT && raw >= RAW_TOWER_SAT));

    // Every difference is made of towers that the raw sum holds.
    a_terms_bound :
    assert property (@(posedge clk) disable iff (!active)
        clu_valid_o |-> dx_size <= raw && dy_size <= raw);

    // In 2x2 mode each difference and the raw sum split the same four towers.
    a_terms_2x2 :
    assert property (@(posedge clk) disable iff (!active)
        clu_valid_o && !mode3_o |-> raw <= RAW2_MAX && dx[0] == raw[0] && dy[0] == raw[0]);
  end

endmodule

bind epc_tower epc_tower_checker u_tower_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .aln_main_valid_i(aln_main_valid_i),
    .aln_main_idx_i  (aln_main_idx_i),
    .twr_last_q      (twr_last_q),
    .twr_valid_o     (twr_valid_o),
    .twr_idx_o       (twr_idx_o),
    .twr_row_below   (twr_rows_o[135:0]),
    .twr_right_below (twr_join_right_o[15:0]),
    .twr_up_below    (twr_join_up_o[15:0]),
    .twr_bx_o        (twr_bx_o),
    .twr_epoch_o     (twr_epoch_o),
    .twr_degraded_o  (twr_degraded_o),
    .twr_ps_valid_o  (twr_ps_valid_o),
    .twr_ps_o        (twr_ps_o),
    .twr_bp_o        (twr_bp_o),
    .twr_ps_bx_o     (twr_ps_bx_o)
);

bind epc_cluster epc_cluster_checker #(
    .NUM_COLS(NUM_COLS)
) u_cluster_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .twr_valid_i   (twr_valid_i),
    .twr_idx_i     (twr_idx_i),
    .twr_bx_i      (twr_bx_i),
    .twr_epoch_i   (twr_epoch_i),
    .twr_degraded_i(twr_degraded_i),
    .cfg_cluster3_i(cfg_cluster3_i),
    .clu_valid_s2  (clu_valid_s2),
    .clu_raw_s2   (clu_raw_s2),
    .clu_et3_s2    (clu_et3_s2),
    .clu_valid_o   (clu_valid_o),
    .clu_idx_o     (clu_idx_o),
    .clu_et_o      (clu_et_o),
    .clu_qual_o    (clu_qual_o),
    .clu_quad_o    (clu_quad_o),
    .clu_raw_o     (clu_raw_o),
    .clu_dx_o      (clu_dx_o),
    .clu_dy_o      (clu_dy_o),
    .clu_bx_o      (clu_bx_o),
    .clu_epoch_o   (clu_epoch_o),
    .clu_degraded_o(clu_degraded_o)
);
