// ============================================================================
// epc_align_checker.sv : release schedule and halo strobe assertions
// ============================================================================

module epc_align_checker #(
    parameter int LANES = 24
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] offset,
    input logic [        15:0] offset_copies,
    input logic                offset_odd,
    input logic [         4:0] left_seq,
    input logic [         4:0] down_seq,
    input logic [         4:0] main_seq,
    input logic                buf_re,
    input logic [         6:0] buf_raddr,
    input logic                tag_re,
    input logic [         4:0] tag_raddr,
    input logic                tag_fresh,
    input logic                main_valid,
    input logic [         2:0] main_idx,
    input logic [        11:0] main_bx,
    input logic [         3:0] main_epoch,
    input logic                main_degraded,
    input logic                left_valid,
    input logic [         2:0] left_idx,
    input logic [        11:0] left_bx,
    input logic [         3:0] left_epoch,
    input logic                left_degraded,
    input logic                down_valid,
    input logic                discard,
    input logic [   LANES-1:0] primary_pass,
    input logic [   LANES-1:0] spare_pass,
    input logic [LANES*32-1:0] slot_valid,
    input logic [   LANES-1:0] buf_we,
    input logic [ LANES*7-1:0] buf_waddr,
    input logic [   LANES-1:0] tag_we,
    input logic [ LANES*5-1:0] tag_waddr
);

  default clocking cb @(posedge clk);
  endclocking

  // --------------------------------------------------------------------------
  // Offset copies
  // --------------------------------------------------------------------------
  a_offset_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_copies == {4{offset}} && offset_odd == offset[0]);

  // --------------------------------------------------------------------------
  // Steady timeline
  // --------------------------------------------------------------------------
  // A BCR or a delay change restarts the schedule. The stream shape checks
  // wait two schedule crossings after either.
  localparam int SETTLE = 20;

  logic [3:0] offset_prev_q;
  logic [4:0] main_seq_prev_q;
  logic [4:0] steady_count_q;
  logic       restart;
  logic       steady;

  assign restart = offset != ((offset_prev_q == 4'd9) ? 4'd0 : offset_prev_q + 4'd1) ||
                   (offset == 4'd0 && main_seq != main_seq_prev_q + 5'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_prev_q   <= 4'd9;
      main_seq_prev_q <= '0;
      steady_count_q  <= '0;
    end else begin
      offset_prev_q <= offset;
      if (offset == 4'd0) main_seq_prev_q <= main_seq;
      if (restart) steady_count_q <= '0;
      else if (steady_count_q != 5'(SETTLE)) steady_count_q <= steady_count_q + 5'd1;
    end
  end

  assign steady = (steady_count_q == 5'(SETTLE)) && !restart;

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  // Rows: main at 0, 2, 4, 6, left at 1, 3, 5, 7, down at 8. Tags: main in
  // the cycle before offset 0, left at 0, down at 7.
  function automatic logic [6:0] row_of(logic [3:0] ofs, logic [4:0] main, logic [4:0] left,
                                        logic [4:0] down);
    if (ofs == 4'd8) return {down, 2'd0};
    if (ofs[0]) return {left, ofs[2:1]};
    return {main, ofs[2:1]};
  endfunction

  a_buf_read_offsets :
  assert property (@(posedge clk) disable iff (!rst_n) buf_re == (offset <= 4'd8));

  a_buf_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) buf_re |-> buf_raddr == row_of(
      offset, main_seq, left_seq, down_seq
  ));

  // The main tag is read in the cycle before every offset 0, which after a
  // BCR can be any offset, so the reads are checked a cycle later.
  a_tag_read_offsets :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> $past(
      tag_re
  ) == ($past(
      offset == 4'd0 || offset == 4'd7
  ) || offset == 4'd0));

  a_tag_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && offset != 4'd0 && $past(
      offset == 4'd0 || offset == 4'd7
  ) |-> $past(
      tag_raddr
  ) == $past(
      (offset == 4'd0) ? left_seq : down_seq
  ));

  // Every offset 0 after reset, including the one that a BCR starts in any
  // offset, finds the tag of its own slot read in the cycle before, or fails
  // the tag it read. The second case is the cycle after a DELAY write.
  a_main_tag_every :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd0 && $past(
      rst_n
  ) |-> $past(
      tag_re
  ) && ($past(
      tag_raddr
  ) == main_seq || !tag_fresh));

  a_main_tag_stale :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd0 && $past(
      tag_raddr
  ) != main_seq |-> !tag_fresh);

  a_main_tag_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd0 && $past(
      offset
  ) == 4'd10 |-> $past(
      tag_re
  ) && ($past(
      tag_raddr
  ) == main_seq || !tag_fresh));

  // the tag of a slot is read in the cycle before its first row
  a_main_tag_first :
  assert property (@(posedge clk) disable iff (!rst_n) steady && offset == 4'd0 |-> $past(
      tag_re
  ) && $past(
      tag_raddr
  ) == buf_raddr[6:2]);

  a_left_tag_first :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd1 && $past(
      offset
  ) == 4'd0 |-> $past(
      tag_re
  ) && $past(
      tag_raddr
  ) == buf_raddr[6:2]);

  a_down_tag_first :
  assert property (@(posedge clk) disable iff (!rst_n) offset == 4'd8 && $past(
      offset
  ) == 4'd7 |-> $past(
      tag_re
  ) && $past(
      tag_raddr
  ) == buf_raddr[6:2]);

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  a_main_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !steady) $rose(
      main_valid
  ) |-> main_valid [* 8] ##1 !main_valid [* 2] ##1 main_valid);

  a_main_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady |-> main_valid == (offset >= 4'd3 || offset == 4'd0));

  a_main_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && main_valid && offset == 4'd3 |-> main_idx == 3'd0);

  a_main_index :
  assert property (@(posedge clk) disable iff (!rst_n) main_valid && $past(
      main_valid
  ) && main_idx != 3'd0 |-> main_idx == $past(
      main_idx
  ) + 3'd1);

  a_main_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && main_valid && main_idx != 3'd0
      |-> $stable(
      main_bx
  ) && $stable(
      main_epoch
  ) && $stable(
      main_degraded
  ));

  a_left_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !steady) $rose(
      left_valid
  ) |-> left_valid [* 8] ##1 !left_valid [* 2] ##1 left_valid);

  a_left_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady |-> left_valid == (offset >= 4'd4 || offset <= 4'd1));

  a_left_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && left_valid && offset == 4'd4 |-> left_idx == 3'd0);

  a_left_index :
  assert property (@(posedge clk) disable iff (!rst_n) left_valid && $past(
      left_valid
  ) && left_idx != 3'd0 |-> left_idx == $past(
      left_idx
  ) + 3'd1);

  a_left_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && left_valid && left_idx != 3'd0
      |-> $stable(
      left_bx
  ) && $stable(
      left_epoch
  ) && $stable(
      left_degraded
  ));

  a_down_offset :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> down_valid == (offset == 4'd0));

  // --------------------------------------------------------------------------
  // Discard after a setup write
  // --------------------------------------------------------------------------
  // The checks made in the cycle after a write that moves the timeline find
  // every slot discarded, at every point and for every source.
  a_discard_fails_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard |=> primary_pass == '0 && spare_pass == '0);

  // --------------------------------------------------------------------------
  // Register file writes
  // --------------------------------------------------------------------------
  // A row lands at the end of its write cycle, so a check in that cycle must
  // find the slot invalid. A tag read in the write cycle still returns the old
  // tag, so the check of the next cycle must find it invalid as well.
  logic [  LANES-1:0] tag_we_prev_q;
  logic [LANES*5-1:0] tag_waddr_prev_q;
  logic [  LANES-1:0] buf_write_valid;
  logic [  LANES-1:0] tag_write_valid;
  logic [  LANES-1:0] tag_read_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_we_prev_q    <= '0;
      tag_waddr_prev_q <= '0;
    end else begin
      tag_we_prev_q    <= tag_we;
      tag_waddr_prev_q <= tag_waddr;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      buf_write_valid[lane] = buf_we[lane] && slot_valid[lane*32+int'(buf_waddr[lane*7+2+:5])];
      tag_write_valid[lane] = tag_we[lane] && slot_valid[lane*32+int'(tag_waddr[lane*5+:5])];
      tag_read_valid[lane] = tag_we_prev_q[lane] &&
          slot_valid[lane*32+int'(tag_waddr_prev_q[lane*5+:5])];
    end
  end

  a_buf_write_before_valid :
  assert property (@(posedge clk) disable iff (!rst_n) buf_write_valid == '0);

  a_tag_write_before_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write_valid == '0);

  a_tag_write_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) tag_read_valid == '0);

endmodule

// The failover and halo transmitter checkers share this file with the release
// checker.
/* verilator lint_off DECLFILENAME */
module epc_align_failover_checker #(
    parameter int LANES = 24
) (
    input logic             clk,
    input logic             rst_n,
    input logic             main_eval,
    input logic             left_eval,
    input logic             down_eval,
    input logic             enable,
    input logic             bank,
    input logic [LANES-1:0] moved,
    input logic [LANES-1:0] live,
    input logic [LANES-1:0] primary_pass,
    input logic [LANES-1:0] spare_pass,
    input logic             failover_clear,
    input logic [LANES-1:0] use_spare,
    input logic [LANES-1:0] main_latch,
    input logic [LANES-1:0] left_latch,
    input logic [LANES-1:0] down_latch,
    input logic             count,
    input logic [      4:0] count_lane
);

  default clocking cb @(posedge clk);
  endclocking

  // --------------------------------------------------------------------------
  // Bank of each point's last evaluation
  // --------------------------------------------------------------------------
  logic main_bank;
  logic left_bank;
  logic down_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_bank <= 1'b0;
      left_bank <= 1'b0;
      down_bank <= 1'b0;
    end else begin
      if (main_eval) main_bank <= bank;
      if (left_eval) left_bank <= bank;
      if (down_eval) down_bank <= bank;
    end
  end

  // latches dropped by an evaluation, of lanes that are not live, of lanes
  // moved since an evaluation in the other bank and, with failover disabled,
  // of every lane
  logic [LANES-1:0] disabled;
  logic [LANES-1:0] main_drop;
  logic [LANES-1:0] left_drop;
  logic [LANES-1:0] down_drop;

  assign disabled  = enable ? '0 : '1;
  assign main_drop = main_eval ? ~live | disabled | (bank != main_bank ? moved : '0) : '0;
  assign left_drop = left_eval ? ~live | disabled | (bank != left_bank ? moved : '0) : '0;
  assign down_drop = down_eval ? ~live | disabled | (bank != down_bank ? moved : '0) : '0;

  // --------------------------------------------------------------------------
  // Latch set and clear
  // --------------------------------------------------------------------------
  // A latch may only rise in the cycle after its point's evaluation, on a
  // live lane whose primary failed and whose spare passed, and only while
  // the point held no latch after the drop.
  logic [LANES-1:0] failover_case;
  logic [LANES-1:0] main_allowed;
  logic [LANES-1:0] left_allowed;
  logic [LANES-1:0] down_allowed;

  assign failover_case = enable ? live & ~primary_pass & spare_pass : '0;
  assign main_allowed = (main_eval && (main_latch & ~main_drop) == '0) ? failover_case : '0;
  assign left_allowed = (left_eval && (left_latch & ~left_drop) == '0) ? failover_case : '0;
  assign down_allowed = (down_eval && (down_latch & ~down_drop) == '0) ? failover_case : '0;

  // a latch dropped and set again by one evaluation counts as a new latch
  a_main_latch_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      (main_latch & ~$past(main_latch & ~main_drop) & ~$past(main_allowed)) == '0);

  a_left_latch_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      (left_latch & ~$past(left_latch & ~left_drop) & ~$past(left_allowed)) == '0);

  a_down_latch_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      (down_latch & ~$past(down_latch & ~down_drop) & ~$past(down_allowed)) == '0);

  // a failover found by an evaluation is always taken
  a_failover_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_allowed != '0 |=> (main_latch & $past(main_allowed)) != '0);

  a_latch_falls_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(main_latch) & ~$past(main_drop) & ~main_latch) != '0 ||
      ($past(left_latch) & ~$past(left_drop) & ~left_latch) != '0 ||
      ($past(down_latch) & ~$past(down_drop) & ~down_latch) != '0 |-> $past(failover_clear));

  // --------------------------------------------------------------------------
  // Dropped latches
  // --------------------------------------------------------------------------
  // A crossing reads a dropped lane from the spare only when its own
  // evaluation latches it again, and the old latch does not survive.
  a_dropped_lane_reevaluated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (use_spare & ((main_drop & ~main_allowed) | (left_drop & ~left_allowed) |
                    (down_drop & ~down_allowed))) == '0);

  a_main_latch_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_drop != '0 |=> (main_latch & $past(main_drop & ~main_allowed)) == '0);

  a_left_latch_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_drop != '0 |=> (left_latch & $past(left_drop & ~left_allowed)) == '0);

  a_down_latch_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      down_drop != '0 |=> (down_latch & $past(down_drop & ~down_allowed)) == '0);

  // only a latch set by the evaluation in the clear cycle survives a clear
  a_clear_returns_all :
  assert property (@(posedge clk) disable iff (!rst_n) failover_clear |=>
      (main_latch & ~$past(main_allowed)) == '0 && (left_latch & ~$past(left_allowed)) == '0 &&
      (down_latch & ~$past(down_allowed)) == '0);

  // --------------------------------------------------------------------------
  // One spare user per point
  // --------------------------------------------------------------------------
  a_main_one_latch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(main_latch));

  a_left_one_latch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(left_latch));

  a_down_one_latch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(down_latch));

  a_one_spare_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_eval || left_eval || down_eval |-> $onehot0(use_spare));

  // --------------------------------------------------------------------------
  // Counter pulse
  // --------------------------------------------------------------------------
  a_count_on_main_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      count |-> $past(main_eval) && (main_latch & ~$past(main_latch & ~main_drop)) != '0);

  a_count_every_main_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (main_latch & ~$past(main_latch & ~main_drop)) != '0 |-> count);

  a_count_lane_exists :
  assert property (@(posedge clk) disable iff (!rst_n) count |-> int'(count_lane) < LANES);

endmodule
/* verilator lint_on DECLFILENAME */

// The halo transmitter checker shares this file with the release checker.
/* verilator lint_off DECLFILENAME */
module epc_halo_tx_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         left_in_valid,
    input logic [  2:0] left_in_idx,
    input logic         down_in_valid,
    input logic         left_valid,
    input logic [255:0] left_payload,
    input logic [  2:0] left_type,
    input logic [ 11:0] left_bx,
    input logic [  3:0] left_epoch,
    input logic         left_degraded,
    input logic         down_valid,
    input logic [255:0] down_payload,
    input logic [  2:0] down_type,
    input logic [ 11:0] down_bx,
    input logic [  3:0] down_epoch,
    input logic         down_degraded
);

  default clocking cb @(posedge clk);
  endclocking

  // --------------------------------------------------------------------------
  // Steady input streams
  // --------------------------------------------------------------------------
  // Strobes are due every ten cycles only while the input streams are. Any
  // stream start, left last word or down word off that beat holds the period
  // checks off for 30 cycles. The left last word is tracked on its own
  // because a restart can cut a stream before word 7, and the strobe it
  // loses is due before the next stream starts.
  localparam int SETTLE = 30;

  logic [3:0] left_gap_q;
  logic [3:0] left_last_gap_q;
  logic [3:0] down_gap_q;
  logic [4:0] settle_q;
  logic       left_start;
  logic       left_last;
  logic       left_irregular;
  logic       down_irregular;

  assign left_start = left_in_valid && left_in_idx == 3'd0;
  assign left_last = left_in_valid && left_in_idx == 3'd7;
  assign left_irregular = (left_start ? (left_gap_q != 4'd9) : (left_gap_q == 4'd9)) ||
                          (left_last ? (left_last_gap_q != 4'd9) : (left_last_gap_q == 4'd9));
  assign down_irregular = down_in_valid ? (down_gap_q != 4'd9) : (down_gap_q == 4'd9);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_gap_q      <= 4'd0;
      left_last_gap_q <= 4'd0;
      down_gap_q      <= 4'd0;
      settle_q        <= 5'(SETTLE);
    end else begin
      left_gap_q      <= (left_start || left_gap_q == 4'd9) ? 4'd0 : left_gap_q + 4'd1;
      left_last_gap_q <= (left_last || left_last_gap_q == 4'd9) ? 4'd0 : left_last_gap_q + 4'd1;
      down_gap_q      <= (down_in_valid || down_gap_q == 4'd9) ? 4'd0 : down_gap_q + 4'd1;
      if (left_irregular || down_irregular) settle_q <= 5'(SETTLE);
      else if (settle_q != 5'd0) settle_q <= settle_q - 5'd1;
    end
  end

  // out of reset for one and for two cycles
  logic [1:0] running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 2'b00;
    else running_q <= {running_q[0], 1'b1};
  end

  logic unsteady;
  assign unsteady = left_irregular || down_irregular || settle_q != 5'd0;

  // --------------------------------------------------------------------------
  // Strobes
  // --------------------------------------------------------------------------
  a_left_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n) left_valid == $past(
      left_last
  ) || !running_q[0]);

  a_down_two_after_word :
  assert property (@(posedge clk) disable iff (!rst_n) down_valid == $past(
      down_in_valid, 2
  ) || !running_q[1]);

  a_left_period :
  assert property (@(posedge clk) disable iff (!rst_n || unsteady)
      left_valid |=> !left_valid [* 9] ##1 left_valid);

  a_down_period :
  assert property (@(posedge clk) disable iff (!rst_n || unsteady)
      down_valid |=> !down_valid [* 9] ##1 down_valid);

  a_left_held :
  assert property (@(posedge clk) disable iff (!rst_n) !left_valid && running_q[0] |-> $stable(
      left_payload
  ) && $stable(
      left_type
  ) && $stable(
      left_bx
  ) && $stable(
      left_epoch
  ) && $stable(
      left_degraded
  ));

  a_down_held :
  assert property (@(posedge clk) disable iff (!rst_n) !down_valid && running_q[0] |-> $stable(
      down_payload
  ) && $stable(
      down_type
  ) && $stable(
      down_bx
  ) && $stable(
      down_epoch
  ) && $stable(
      down_degraded
  ));

endmodule
/* verilator lint_on DECLFILENAME */

bind epc_align epc_align_checker #(
    .LANES(LANES)
) u_align_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .offset       (bxt_offsets_i[3:0]),
    .offset_copies(bxt_offsets_i),
    .offset_odd   (bxt_odd_i),
    .left_seq     (bxt_left_seq_i),
    .down_seq     (bxt_down_seq_i),
    .main_seq     (bxt_main_seq_i),
    .buf_re       (aln_buf_re),
    .buf_raddr    (aln_buf_raddr),
    .tag_re       (aln_tag_re),
    .tag_raddr    (aln_tag_raddr),
    .tag_fresh    (aln_tag_fresh),
    .main_valid   (aln_main_valid_o),
    .main_idx     (aln_main_idx_o),
    .main_bx      (aln_main_bx_o),
    .main_epoch   (aln_main_epoch_o),
    .main_degraded(aln_main_degraded_o),
    .left_valid   (aln_left_valid_o),
    .left_idx     (aln_left_idx_o),
    .left_bx      (aln_left_bx_o),
    .left_epoch   (aln_left_epoch_o),
    .left_degraded(aln_left_degraded_o),
    .down_valid   (aln_down_valid_o),
    .discard      (bxt_discard_i),
    .primary_pass (aln_primary_pass),
    .spare_pass   (aln_spare_pass),
    .slot_valid   (rx_slot_valid_i),
    .buf_we       (aln_buf_we_q),
    .buf_waddr    (aln_buf_waddr_q),
    .tag_we       (aln_tag_we_q),
    .tag_waddr    (aln_tag_waddr_q)
);

bind epc_align_failover epc_align_failover_checker #(
    .LANES(LANES)
) u_align_failover_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .main_eval     (fov_main_eval),
    .left_eval     (fov_left_eval),
    .down_eval     (fov_down_eval),
    .enable        (aln_enable_i),
    .bank          (aln_bank_i),
    .moved         (aln_moved_i),
    .live          (aln_live_i),
    .primary_pass  (aln_primary_pass_i),
    .spare_pass    (aln_spare_pass_i),
    .failover_clear(cfg_failover_clear_i),
    .use_spare     (aln_use_spare_o),
    .main_latch    (fov_main_q),
    .left_latch    (fov_left_q),
    .down_latch    (fov_down_q),
    .count         (fov_count_q),
    .count_lane    (fov_count_lane_q)
);

bind epc_halo_tx epc_halo_tx_checker u_halo_tx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .left_in_valid(aln_left_valid_i),
    .left_in_idx  (aln_left_idx_i),
    .down_in_valid(aln_down_valid_i),
    .left_valid   (hal_left_valid_o),
    .left_payload (hal_left_payload_o),
    .left_type    (hal_left_type_o),
    .left_bx      (hal_left_bx_o),
    .left_epoch   (hal_left_epoch_o),
    .left_degraded(hal_left_degraded_o),
    .down_valid   (hal_down_valid_o),
    .down_payload (hal_down_payload_o),
    .down_type    (hal_down_type_o),
    .down_bx      (hal_down_bx_o),
    .down_epoch   (hal_down_epoch_o),
    .down_degraded(hal_down_degraded_o)
);
