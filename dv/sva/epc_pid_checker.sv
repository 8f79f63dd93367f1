// ============================================================================
// epc_pid_checker.sv : crossing result and image alignment checks
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_pid_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        twr_ps_valid_i,
    input logic [11:0] twr_ps_bx_i,
    input logic        pid_valid_s1,
    input logic [ 1:0] pid_pair_s1,
    input logic [ 1:0] pid_mode_s1,
    input logic [11:0] pid_bx_s1,
    input logic        pid_valid_s2,
    input logic [ 1:0] pid_pair_s2,
    input logic [11:0] pid_bx_s2,
    input logic        pid_strobe_next,
    input logic        main_first_i,
    input logic [11:0] main_bx_i,
    input logic [ 3:0] main_epoch_i,
    input logic        main_degraded_i,
    input logic        pid_degraded_s2,
    input logic [ 1:0] pid_par_err_s2,
    input logic        cog_valid_i,
    input logic [ 2:0] cog_block_i,
    input logic [ 7:0] cog_pos_i,
    input logic        pid_valid_o,
    input logic [255:0] pid_max_payload_o,
    input logic [255:0] pid_unerased_payload_o,
    input logic [11:0] pid_bx_o,
    input logic [ 3:0] pid_epoch_o,
    input logic        pid_degraded_o,
    input logic        pid_parity_err_o,
    input logic        bxt_restart_i
);

  localparam logic [1:0] MODE_ECAL = 2'd0;
  localparam int STROBE_DELAY = 27;
  localparam int PAIR0_CYCLE = 11;
  // block b of epc_cog at offset 18 + b, the index-0 word at offset 3
  localparam int COG0_CYCLE = 15;
  localparam int BLOCKS = 8;

  // --------------------------------------------------------------------------
  // Crossings cut by a restart
  // --------------------------------------------------------------------------
  // The maxima header leaves 29 cycles after the index-0 word, so by section
  // 5.1 a crossing is cut by every restart from 2 cycles before that word to
  // its strobe. A check made k cycles after the index-0 word therefore skips
  // its crossing when the last restart came at most k + 2 cycles ago. Reset
  // counts as a restart.
  localparam int CUT_LEAD = 2;
  localparam logic [4:0] AGE_MAX = 5'd31;

  logic [4:0] restart_age_q;
  wire  [4:0] restart_age = bxt_restart_i ? 5'd0 : restart_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_age_q <= 5'd0;
    else if (restart_age != AGE_MAX) restart_age_q <= restart_age + 5'd1;
  end

  wire cut_s1 = int'(restart_age) <= PAIR0_CYCLE - 1 + CUT_LEAD + 2 * int'(pid_pair_s1);
  wire cut_s2 = int'(restart_age) <= PAIR0_CYCLE + CUT_LEAD + 2 * int'(pid_pair_s2);
  wire cut_cog = int'(restart_age) <= COG0_CYCLE + CUT_LEAD + int'(cog_block_i);
  wire cut_next = int'(restart_age) <= STROBE_DELAY - 1 + CUT_LEAD;
  wire cut_result = int'(restart_age) <= STROBE_DELAY + CUT_LEAD;

  // --------------------------------------------------------------------------
  // Preshower image of the crossing being looked up
  // --------------------------------------------------------------------------
  // The tower unit loads the image and its BX in the cycle before it raises
  // twr_ps_valid, and the PID unit reads the image without a copy. Every
  // lookup must see its own crossing's BX on the image, and no image may be
  // loaded while the pairs of one crossing are being read, unless a restart
  // cut the crossing being read.
  logic image_seen_q;
  logic reading_q;
  logic read_cut_q;
  wire  read_cut = read_cut_q || bxt_restart_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_seen_q <= 1'b0;
      reading_q    <= 1'b0;
      read_cut_q   <= 1'b1;
    end else begin
      if (twr_ps_valid_i) image_seen_q <= 1'b1;
      if (pid_valid_s1 && pid_pair_s1 == 2'd0) reading_q <= 1'b1;
      else if (pid_valid_s1 && pid_pair_s1 == 2'd3) reading_q <= 1'b0;
      if (pid_valid_s1 && pid_pair_s1 == 2'd0) read_cut_q <= cut_s1;
      else if (bxt_restart_i) read_cut_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_s1 && pid_valid_s1 && pid_mode_s1 == MODE_ECAL |->
      image_seen_q && twr_ps_bx_i == pid_bx_s1)
  else $error("pid: preshower image belongs to another crossing");

  assert property (@(posedge clk) disable iff (!rst_n) !read_cut && twr_ps_valid_i |-> !reading_q)
  else $error("pid: preshower image reloaded while a crossing was being read");

  // --------------------------------------------------------------------------
  // Crossing completeness
  // --------------------------------------------------------------------------
  // A crossing is complete when pairs 0 to 3 of one BX arrive in order.
  // Pair 3 reaches stage 2 nine cycles before pid_strobe_next of its own
  // crossing, so each completion is delayed by that much and met by that
  // strobe. After a restart two complete crossings can wait for their
  // strobes at once, which one pending flag cleared by any strobe would miss.
  localparam int PAIR3_CYCLE = PAIR0_CYCLE + 6;
  localparam int PAIR3_TO_NEXT = STROBE_DELAY - 1 - PAIR3_CYCLE;

  logic [1:0] next_pair_q;
  logic [11:0] work_bx_q;
  logic in_order_q;
  wire         pair_in_order = pid_pair_s2 == 2'd0 ||
      (in_order_q && pid_pair_s2 == next_pair_q && pid_bx_s2 == work_bx_q);
  wire         pair3 = pid_valid_s2 && pid_pair_s2 == 2'd3;

  // completed crossings, entry k from k + 1 cycles ago
  logic [PAIR3_TO_NEXT-1:0] complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pair_q <= 2'd0;
      work_bx_q   <= 12'd0;
      in_order_q  <= 1'b0;
      complete_q  <= '0;
    end else begin
      if (pid_valid_s2) begin
        next_pair_q <= pid_pair_s2 + 2'd1;
        work_bx_q   <= pid_bx_s2;
        in_order_q  <= pair_in_order;
      end
      complete_q <= {complete_q[PAIR3_TO_NEXT-2:0], pair3 && pair_in_order};
    end
  end

  // complete uncut crossings whose strobe is still to come
  logic [PAIR3_TO_NEXT-2:0] waiting_uncut;

  always_comb begin
    for (int entry = 0; entry < PAIR3_TO_NEXT - 1; entry++)
    waiting_uncut[entry] = complete_q[entry] &&
        int'(restart_age) > PAIR3_CYCLE + 1 + entry + CUT_LEAD;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !cut_s2 && pid_valid_s2 |-> pair_in_order)
  else $error("pid: block pairs of a crossing missing or out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_next && pid_strobe_next |-> complete_q[PAIR3_TO_NEXT-1])
  else $error("pid: result strobe before its crossing was complete");

  assert property (@(posedge clk) disable iff (!rst_n) pair3 |-> waiting_uncut == '0)
  else $error("pid: completed crossing overwritten before its strobe");

  // --------------------------------------------------------------------------
  // Result strobe
  // --------------------------------------------------------------------------
  // The strobe follows the main stream, whose spacing a BCR can break. Its
  // ten-cycle period is checked on the output lanes.
  logic [STROBE_DELAY-1:0] first_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_history_q <= '0;
    else first_history_q <= {first_history_q[STROBE_DELAY-2:0], main_first_i};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_o == first_history_q[STROBE_DELAY-1])
  else $error("pid: result strobe not exactly %0d cycles after the main stream", STROBE_DELAY);

  // --------------------------------------------------------------------------
  // Result header
  // --------------------------------------------------------------------------
  // Every pair reaches stage 2 in its fixed cycle after an index-0 word, also
  // in a crossing cut short by a restart. The BX ID and epoch of every result,
  // a cut crossing's included, are those of its own index-0 word, and so is
  // its degraded bit unless a pair of the crossing was degraded or met a
  // parity error. In an uncut crossing that is exactly the OR of the four.
  logic [16:0] header_history_q[STROBE_DELAY];
  logic        bad_work_q;
  logic        bad_done_q;
  wire         pair_bad = pid_degraded_s2 || pid_par_err_s2 != 2'd0;
  wire         bad_next = pair_bad || (bad_work_q && pid_pair_s2 != 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STROBE_DELAY; stage++) header_history_q[stage] <= '0;
      bad_work_q <= 1'b0;
      bad_done_q <= 1'b0;
    end else begin
      header_history_q[0] <= {main_bx_i, main_epoch_i, main_degraded_i};
      for (int stage = 1; stage < STROBE_DELAY; stage++)
      header_history_q[stage] <= header_history_q[stage-1];
      if (pid_valid_s2) bad_work_q <= bad_next;
      if (pid_valid_s2 && pid_pair_s2 == 2'd3) bad_done_q <= bad_next;
    end
  end

  wire [16:0] own_header = header_history_q[STROBE_DELAY-1];

  a_pair_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_s2 |-> first_history_q[PAIR0_CYCLE+2*pid_pair_s2-1])
  else $error("pid: pair %0d not in its fixed cycle after an index-0 word", pid_pair_s2);

  a_result_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_o |-> {pid_bx_o, pid_epoch_o} == own_header[16:1] &&
      (pid_degraded_o || !own_header[0]))
  else $error("pid: result header BX %0d epoch %0d, its crossing has BX %0d epoch %0d",
              pid_bx_o, pid_epoch_o, own_header[16:5], own_header[4:1]);

  a_result_degraded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_result && pid_valid_o |-> pid_degraded_o == (own_header[0] || bad_done_q))
  else $error("pid: degraded bit %0d of an uncut crossing", pid_degraded_o);

  // --------------------------------------------------------------------------
  // Offsets from epc_cog
  // --------------------------------------------------------------------------
  // Block b comes in its fixed cycle after an index-0 word, also in a cut
  // crossing, and the blocks of a crossing come back to back from 0 to 7.
  // Block 7 must land before the strobe takes the result at offset 30, and
  // in an uncut crossing the result carries exactly the offsets that its
  // own blocks brought.
  localparam int STROBE_TO_BLOCK0 = STROBE_DELAY - COG0_CYCLE;

  // offsets of the last blocks, entry k from k + 1 cycles ago
  logic [STROBE_TO_BLOCK0-1:0][11:0] cog_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cog_history_q <= '0;
    else cog_history_q <= {cog_history_q[STROBE_TO_BLOCK0-2:0], cog_valid_i, cog_block_i, cog_pos_i};
  end

  // Block 7 is delayed to the cycle ahead of the strobe like pair 3 above.
  localparam int BLOCK7_CYCLE = COG0_CYCLE + BLOCKS - 1;
  localparam int BLOCK7_TO_NEXT = STROBE_DELAY - 1 - BLOCK7_CYCLE;

  wire                       cog_last = cog_valid_i && cog_block_i == 3'd7;
  logic [               2:0] last_cog_block_q;
  logic                      last_cog_valid_q;
  logic [BLOCK7_TO_NEXT-1:0] cog_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cog_block_q <= 3'd7;
      last_cog_valid_q <= 1'b0;
      cog_done_q       <= '0;
    end else begin
      last_cog_valid_q <= cog_valid_i;
      if (cog_valid_i) last_cog_block_q <= cog_block_i;
      cog_done_q <= {cog_done_q[BLOCK7_TO_NEXT-2:0], cog_last};
    end
  end

  logic [BLOCK7_TO_NEXT-2:0] cog_waiting_uncut;

  always_comb begin
    for (int entry = 0; entry < BLOCK7_TO_NEXT - 1; entry++)
    cog_waiting_uncut[entry] = cog_done_q[entry] &&
        int'(restart_age) > BLOCK7_CYCLE + 1 + entry + CUT_LEAD;
  end

  a_cog_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cog_valid_i |-> first_history_q[COG0_CYCLE+int'(cog_block_i)-1])
  else $error("pid: offsets of block %0d not in their fixed cycle after an index-0 word",
              cog_block_i);

  a_cog_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_cog && cog_valid_i && cog_block_i != 3'd0 |->
      last_cog_valid_q && last_cog_block_q == cog_block_i - 3'd1)
  else $error("pid: offsets of block %0d do not follow block %0d", cog_block_i, last_cog_block_q);

  a_cog_before_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_next && pid_strobe_next |-> cog_done_q[BLOCK7_TO_NEXT-1])
  else $error("pid: result strobe before the offsets of block 7");

  a_cog_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      cog_last |-> cog_waiting_uncut == '0)
  else $error("pid: offsets of a crossing overwritten before its strobe");

  for (genvar word = 0; word < BLOCKS; word++) begin : g_word
    localparam int AGE = STROBE_TO_BLOCK0 - word;

    wire [31:0] max_word = pid_max_payload_o[word*32+:32];
    wire [31:0] unerased_word = pid_unerased_payload_o[word*32+:32];
    wire [11:0] own_block = cog_history_q[AGE-1];

    a_own_offsets :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cut_result && pid_valid_o |-> own_block[11:8] == {1'b1, 3'(word)} &&
        unerased_word[25:18] == own_block[7:0])
    else $error("pid: word %0d offsets %02x are not those of its own crossing", word,
                unerased_word[25:18]);

    a_free_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
        pid_valid_o |-> max_word[31:30] == 2'd0 && unerased_word[31:30] == 2'd0)
    else $error("pid: word %0d has bits 31:30 set", word);

    a_same_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        pid_valid_o |-> max_word[29:26] == unerased_word[29:26])
    else $error("pid: word %0d carries different tags in its two payloads", word);

    a_same_address_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        pid_valid_o |-> max_word[17:10] == unerased_word[17:10])
    else $error("pid: word %0d address or flags differ between the two payloads", word);

    // An erased maximum loses its offsets and any other keeps them. Erase is
    // not seen at the ports when the maximum had ET 0 already.
    wire erased = max_word[9:0] == 10'd0 && unerased_word[9:0] != 10'd0;
    wire kept = max_word[9:0] != 10'd0;

    a_erased_offsets :
    assert property (@(posedge clk) disable iff (!rst_n)
        pid_valid_o |-> (!erased || max_word[25:18] == 8'd0) &&
        (!kept || max_word[25:18] == unerased_word[25:18]) &&
        (max_word[25:18] == 8'd0 || max_word[25:18] == unerased_word[25:18]))
    else $error("pid: word %0d offsets %02x in the maxima payload, %02x unerased", word,
                max_word[25:18], unerased_word[25:18]);
  end

  cover property (@(posedge clk) disable iff (!rst_n)
      pid_valid_o && pid_max_payload_o[25:18] != 8'd0);

  cover property (@(posedge clk) disable iff (!rst_n) pid_parity_err_o);
  cover property (@(posedge clk) disable iff (!rst_n) pid_valid_o && cut_result);

endmodule

bind epc_pid epc_pid_checker u_pid_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .twr_ps_valid_i  (twr_ps_valid_i),
    .twr_ps_bx_i     (twr_ps_bx_i),
    .pid_valid_s1    (pid_valid_s1),
    .pid_pair_s1     (pid_pair_s1),
    .pid_mode_s1     (pid_mode_s1),
    .pid_bx_s1       (pid_bx_s1),
    .pid_valid_s2    (pid_valid_s2),
    .pid_pair_s2     (pid_pair_s2),
    .pid_bx_s2       (pid_bx_s2),
    .pid_strobe_next (pid_strobe_next),
    .main_first_i    (main_first_i),
    .main_bx_i       (main_bx_i),
    .main_epoch_i    (main_epoch_i),
    .main_degraded_i (main_degraded_i),
    .pid_degraded_s2 (pid_degraded_s2),
    .pid_par_err_s2  (pid_par_err_s2),
    .cog_valid_i     (cog_valid_i),
    .cog_block_i     (cog_block_i),
    .cog_pos_i       (cog_pos_i),
    .pid_valid_o     (pid_valid_o),
    .pid_max_payload_o(pid_max_payload_o),
    .pid_unerased_payload_o(pid_unerased_payload_o),
    .pid_bx_o        (pid_bx_o),
    .pid_epoch_o     (pid_epoch_o),
    .pid_degraded_o  (pid_degraded_o),
    .pid_parity_err_o(pid_parity_err_o),
    // epc_pid has no port for the restart, so the timer's output is reached upward
    // through its instance name. The chain build refuses a path through epc_top.
    .bxt_restart_i   (u_bx_timer.bxt_restart_o)
);

/* verilator lint_on SYNCASYNCNET */
