// ============================================================================
// epc_hcal_comb_checker.sv : HCAL combiner order and result checks
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_hcal_comb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        aln_main_valid_i,
    input logic [ 2:0] aln_main_idx_i,
    input logic [11:0] hcb_ecal0_bx_q,
    input logic [11:0] hcb_ecal1_bx_q,
    input logic        hcb_ecal_entry_q,
    input logic        hcb_ecal_entry_h1,
    input logic        hcb_take_h2,
    input logic        hcb_hcal_h1,
    input logic        hcb_odd_h2,
    input logic [ 1:0] hcb_pair_h1,
    input logic [11:0] hcb_bx_h1,
    input logic [ 3:0] hcb_lookup_h4,
    input logic [ 3:0] hcb_hit_h4,
    input logic [39:0] hcb_eet_h4,
    input logic        hcb_valid_h6,
    input logic [ 9:0] hcb_het_h6,
    input logic [ 9:0] hcb_best_h6,
    input logic [ 9:0] hcb_comb_et_h6,
    input logic        hcb_added_h6,
    input logic [ 2:0] hcb_block_h6,
    input logic        hcb_par_err_h6,
    input logic        pid_degraded_i,
    input logic        hcb_degraded_o,
    input logic [255:0] pid_max_payload_i,
    input logic [255:0] hcb_max_payload_o,
    input logic        pid_valid_i,
    input logic [11:0] pid_bx_i,
    input logic        hcb_hcal_out,
    input logic [11:0] hcb_done_bx_q,
    input logic        hcb_parity_err_o,
    input logic        bxt_restart_i
);

  localparam int SLOTS = 4;
  localparam logic [9:0] ET_SAT = 10'd1023;
  localparam int BLOCK0_CYCLE = 14;
  localparam int STROBE_CYCLE = 27;
  // a block enters the lookups in h2, four cycles before h6
  localparam int LOOKUP0_CYCLE = BLOCK0_CYCLE - 4;
  localparam int LAST_WORD_CYCLE = 7;
  localparam int LOAD_AGE0 = LOOKUP0_CYCLE - LAST_WORD_CYCLE;
  localparam int LOAD_DEPTH = LOAD_AGE0 + 7;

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

  // --------------------------------------------------------------------------
  // Block order and crossing alignment
  // --------------------------------------------------------------------------
  // Blocks enter the lookups one per cycle, 0 to 7, with the ECAL maxima of
  // their own crossing. Block 0 shows whether the crossing before it ended
  // with block 7, so its order check skips a cut crossing before it.
  wire  [ 2:0] block_h2 = {hcb_pair_h1, hcb_odd_h2};
  wire  [11:0] ecal_bx_h2 = hcb_ecal_entry_h1 ? hcb_ecal1_bx_q : hcb_ecal0_bx_q;
  wire         cut_h2 = int'(restart_age) <= LOOKUP0_CYCLE + CUT_LEAD + int'(block_h2);
  wire         cut_result = int'(restart_age) <= STROBE_CYCLE + CUT_LEAD;
  logic [ 2:0] last_block_q;
  logic        last_take_q;
  logic        last_cut_q;
  wire         order_cut = block_h2 == 3'd0 ? last_cut_q || bxt_restart_i : cut_h2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_block_q <= 3'd7;
      last_take_q  <= 1'b0;
      last_cut_q   <= 1'b1;
    end else begin
      last_take_q <= hcb_take_h2;
      if (hcb_take_h2) last_block_q <= block_h2;
      if (hcb_take_h2) last_cut_q <= cut_h2;
      else if (bxt_restart_i) last_cut_q <= 1'b1;
    end
  end

  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !order_cut && hcb_take_h2 |-> block_h2 == last_block_q + 3'd1)
  else $error("hcal: block %0d follows block %0d", block_h2, last_block_q);

  a_blocks_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_h2 && hcb_take_h2 && block_h2 != 3'd0 |-> last_take_q)
  else $error("hcal: gap between the lookups of one crossing");

  a_ecal_same_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_h2 && hcb_take_h2 && hcb_hcal_h1 |-> ecal_bx_h2 == hcb_bx_h1)
  else $error("hcal: ECAL maxima of BX %0d used for BX %0d", ecal_bx_h2, hcb_bx_h1);

  a_result_same_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_result && pid_valid_i && hcb_hcal_out |-> hcb_done_bx_q == pid_bx_i)
  else $error("hcal: combined BX %0d sent for BX %0d", hcb_done_bx_q, pid_bx_i);

  // --------------------------------------------------------------------------
  // ECAL entry loaded by the crossing's own stream
  // --------------------------------------------------------------------------
  // Two crossings can hold the same BX ID after a restart, so the BX check
  // above cannot tell their entries apart. The own stream's last word comes
  // LOAD_AGE0 + b cycles before block b enters the lookups, and no later
  // load may have written the entry that the block reads.
  wire                   main_last = aln_main_valid_i && aln_main_idx_i == 3'd7;
  logic [LOAD_DEPTH-1:0] load_history_q;
  logic [LOAD_DEPTH-1:0] load_entry_history_q;
  logic                  own_load_h2;
  logic                  own_entry_h2;
  logic                  entry_reloaded_h2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_history_q       <= '0;
      load_entry_history_q <= '0;
    end else begin
      load_history_q       <= {load_history_q[LOAD_DEPTH-2:0], main_last};
      load_entry_history_q <= {load_entry_history_q[LOAD_DEPTH-2:0], hcb_ecal_entry_q};
    end
  end

  always_comb begin
    own_load_h2       = load_history_q[LOAD_AGE0-1+int'(block_h2)];
    own_entry_h2      = load_entry_history_q[LOAD_AGE0-1+int'(block_h2)];
    entry_reloaded_h2 = 1'b0;
    for (int age = 0; age < LOAD_DEPTH; age++) begin
      if (age < LOAD_AGE0 - 1 + int'(block_h2) && load_history_q[age] &&
          load_entry_history_q[age] == own_entry_h2)
        entry_reloaded_h2 = 1'b1;
    end
  end

  a_ecal_own_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_h2 && hcb_take_h2 && hcb_hcal_h1 |->
      own_load_h2 && hcb_ecal_entry_h1 == own_entry_h2 && !entry_reloaded_h2)
  else $error("hcal: block %0d of BX %0d reads ECAL entry %0d, its own stream loaded entry %0d",
              block_h2, hcb_bx_h1, hcb_ecal_entry_h1, own_entry_h2);

  // --------------------------------------------------------------------------
  // Matches and combined ET
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_hit_has_energy :
    assert property (@(posedge clk) disable iff (!rst_n)
        hcb_hit_h4[slot] |-> hcb_lookup_h4[slot] && hcb_eet_h4[slot*10+:10] != 10'd0)
    else $error("hcal: slot %0d matched without a lookup or with ET 0", slot);
  end

  wire [10:0] sum_h6 = {1'b0, hcb_het_h6} + {1'b0, hcb_best_h6};

  a_never_below_hcal :
  assert property (@(posedge clk) disable iff (!rst_n)
      hcb_valid_h6 |-> hcb_comb_et_h6 >= hcb_het_h6)
  else $error("hcal: combined ET %0d below HCAL ET %0d", hcb_comb_et_h6, hcb_het_h6);

  a_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      hcb_valid_h6 |-> hcb_comb_et_h6 == (sum_h6 > 11'(ET_SAT) ? ET_SAT : sum_h6[9:0]))
  else $error("hcal: combined ET %0d for %0d + %0d", hcb_comb_et_h6, hcb_het_h6, hcb_best_h6);

  a_flag_when_added :
  assert property (@(posedge clk) disable iff (!rst_n)
      hcb_valid_h6 |-> hcb_added_h6 == (hcb_best_h6 != 10'd0))
  else $error("hcal: added flag disagrees with the ECAL ET");

  a_nothing_added_to_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      hcb_valid_h6 && hcb_het_h6 == 10'd0 |-> !hcb_added_h6)
  else $error("hcal: ECAL energy added to an HCAL maximum of ET 0");

  cover property (@(posedge clk) disable iff (!rst_n) hcb_valid_h6 && hcb_added_h6);
  cover property (@(posedge clk) disable iff (!rst_n)
      hcb_valid_h6 && hcb_added_h6 && sum_h6 > 11'(ET_SAT));
  cover property (@(posedge clk) disable iff (!rst_n) hcb_parity_err_o);

  // --------------------------------------------------------------------------
  // Degraded bit of the crossing at its strobe
  // --------------------------------------------------------------------------
  // Block b is in stage h6 exactly BLOCK0_CYCLE + b cycles after its index-0
  // word, also in a crossing cut short by a restart, which is what ties each
  // parity error to its own crossing. In HCAL mode an uncut crossing is sent
  // degraded exactly when the particle ID result is or one of its blocks met a
  // parity error.
  wire                     main_first = aln_main_valid_i && aln_main_idx_i == 3'd0;
  logic [STROBE_CYCLE-1:0] first_history_q;
  logic                    parity_work_q;
  logic                    parity_done_q;
  wire                     parity_next = hcb_par_err_h6 ||
      (parity_work_q && hcb_block_h6 != 3'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_history_q <= '0;
      parity_work_q   <= 1'b0;
      parity_done_q   <= 1'b0;
    end else begin
      first_history_q <= {first_history_q[STROBE_CYCLE-2:0], main_first};
      if (hcb_valid_h6) parity_work_q <= parity_next;
      if (hcb_valid_h6 && hcb_block_h6 == 3'd7) parity_done_q <= parity_next;
    end
  end

  a_block_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      hcb_valid_h6 |-> first_history_q[BLOCK0_CYCLE+int'(hcb_block_h6)-1])
  else $error("hcal: block %0d not in its fixed cycle after an index-0 word", hcb_block_h6);

  a_strobe_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_i |-> first_history_q[STROBE_CYCLE-1])
  else $error("hcal: result strobe not %0d cycles after an index-0 word", STROBE_CYCLE);

  a_result_degraded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_result && pid_valid_i && hcb_hcal_out |->
      hcb_degraded_o == (pid_degraded_i || parity_done_q))
  else $error("hcal: degraded bit %0d of an uncut crossing", hcb_degraded_o);

  // --------------------------------------------------------------------------
  // Offsets and free bits
  // --------------------------------------------------------------------------
  // The combiner replaces bits 17:0 only, and only in HCAL mode, so bits
  // 31:18 of the particle ID result pass in every mode.
  for (genvar word = 0; word < 8; word++) begin : g_word
    wire [31:0] pid_word = pid_max_payload_i[word*32+:32];
    wire [31:0] hcb_word = hcb_max_payload_o[word*32+:32];

    a_upper_bits_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        pid_valid_i |-> hcb_word[31:18] == pid_word[31:18])
    else $error("hcal: bits 31:18 of word %0d changed by the combiner", word);

    a_other_modes_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        pid_valid_i && !hcb_hcal_out |-> hcb_word[17:0] == pid_word[17:0])
    else $error("hcal: word %0d changed outside HCAL mode", word);
  end

  a_degraded_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pid_degraded_i |-> hcb_degraded_o)
  else $error("hcal: degraded particle ID result sent clean");

endmodule

bind epc_hcal_comb epc_hcal_comb_checker u_hcal_comb_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .aln_main_valid_i (aln_main_valid_i),
    .aln_main_idx_i   (aln_main_idx_i),
    .hcb_ecal0_bx_q   (hcb_ecal0_bx_q),
    .hcb_ecal1_bx_q   (hcb_ecal1_bx_q),
    .hcb_ecal_entry_q (hcb_ecal_entry_q),
    .hcb_ecal_entry_h1(hcb_ecal_entry_h1),
    .hcb_take_h2      (hcb_take_h2),
    .hcb_hcal_h1      (hcb_hcal_h1),
    .hcb_odd_h2       (hcb_odd_h2),
    .hcb_pair_h1      (hcb_pair_h1),
    .hcb_bx_h1        (hcb_bx_h1),
    .hcb_lookup_h4    (hcb_lookup_h4),
    .hcb_hit_h4       (hcb_hit_h4),
    .hcb_eet_h4       (hcb_eet_h4),
    .hcb_valid_h6     (hcb_valid_h6),
    .hcb_het_h6       (hcb_het_h6),
    .hcb_best_h6      (hcb_best_h6),
    .hcb_comb_et_h6   (hcb_comb_et_h6),
    .hcb_added_h6     (hcb_added_h6),
    .hcb_block_h6     (hcb_block_h6),
    .hcb_par_err_h6   (hcb_par_err_h6),
    .pid_degraded_i   (pid_degraded_i),
    .hcb_degraded_o   (hcb_degraded_o),
    .pid_max_payload_i(pid_max_payload_i),
    .hcb_max_payload_o(hcb_max_payload_o),
    .pid_valid_i      (pid_valid_i),
    .pid_bx_i         (pid_bx_i),
    .hcb_hcal_out     (hcb_hcal_out),
    .hcb_done_bx_q    (hcb_done_bx_q),
    .hcb_parity_err_o (hcb_parity_err_o),
    // epc_hcal_comb has no port for the restart, so the timer's output is reached upward
    // through its instance name. The chain build refuses a path through epc_top.
    .bxt_restart_i    (u_bx_timer.bxt_restart_o)
);

/* verilator lint_on SYNCASYNCNET */
