// ============================================================================
// epc_pi0_checker.sv : neutral-pion tag timing, pair and window
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_pi0_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        pid_pair_valid_i,
    input logic [ 1:0] pid_pair_i,
    input logic        pid_pair_bank_i,
    input logic [19:0] pid_pair_et_i,
    input logic [11:0] pid_pair_addr_i,
    input logic [ 3:0] pid_pair_flags_i,
    input logic [ 1:0] cfg_pi0_enable_i,
    input logic [19:0] cfg_pi0_min_et_i,
    input logic [61:0] cfg_pi0_mass_lo_i,
    input logic [61:0] cfg_pi0_mass_hi_i,
    input logic        pi0_valid_o,
    input logic [ 6:0] pi0_tag_o
);

  // pair 3 enters at offset 21 and the tag leaves at offset 25
  localparam int OUT_DELAY = 4;
  localparam int BLOCKS = 8;
  localparam logic [1:0] PHOTON = 2'b01;

  // --------------------------------------------------------------------------
  // Reference tag, written from the photon and window rules
  // --------------------------------------------------------------------------
  function automatic int mass_of(input logic [BLOCKS-1:0][9:0] et,
                                 input logic [BLOCKS-1:0][5:0] addr, input int lead,
                                 input int partner);
    int dcol;
    int drow;
    dcol = 8 * (lead % 2) + int'(addr[lead][2:0]) - 8 * (partner % 2) - int'(addr[partner][2:0]);
    drow = 8 * (lead / 2) + int'(addr[lead][5:3]) - 8 * (partner / 2) - int'(addr[partner][5:3]);
    return int'(et[lead]) * int'(et[partner]) * (dcol * dcol + drow * drow);
  endfunction

  function automatic logic [6:0] tag_of(input logic [BLOCKS-1:0] photon,
                                        input logic [BLOCKS-1:0][9:0] et,
                                        input logic [BLOCKS-1:0][5:0] addr, input logic enable,
                                        input logic [30:0] low, input logic [30:0] high);
    int lead;
    int partner;
    int mass;
    lead = -1;
    partner = -1;
    for (int block = 0; block < BLOCKS; block++) begin
      if (!photon[block]) continue;
      if (lead < 0 || et[block] > et[lead]) begin
        partner = lead;
        lead = block;
      end else if (partner < 0 || et[block] > et[partner]) begin
        partner = block;
      end
    end
    if (!enable || partner < 0) return 7'd0;
    mass = mass_of(et, addr, lead, partner);
    if (mass < int'(low) || mass > int'(high)) return 7'd0;
    return {1'b1, 3'(lead), 3'(partner)};
  endfunction

  // --------------------------------------------------------------------------
  // Photons of the crossing, restarted on pair 0
  // --------------------------------------------------------------------------
  wire                    pair_last = pid_pair_valid_i && pid_pair_i == 2'd3;
  wire  [       9:0]      min_et = cfg_pi0_min_et_i[pid_pair_bank_i*10+:10];

  logic [BLOCKS-1:0]      photon_q;
  logic [BLOCKS-1:0][9:0] et_q;
  logic [BLOCKS-1:0][5:0] addr_q;
  logic [       1:0]      next_pair_q;
  logic                   in_order_q;

  logic [BLOCKS-1:0]      photon_now;
  logic [BLOCKS-1:0][9:0] et_now;
  logic [BLOCKS-1:0][5:0] addr_now;
  logic                   in_order_now;

  always_comb begin
    photon_now = pid_pair_i == 2'd0 ? '0 : photon_q;
    et_now     = et_q;
    addr_now   = addr_q;
    for (int half = 0; half < 2; half++) begin
      photon_now[2*pid_pair_i+half] = pid_pair_flags_i[2*half+:2] == PHOTON &&
          pid_pair_et_i[10*half+:10] > min_et;
      et_now[2*pid_pair_i+half] = pid_pair_et_i[10*half+:10];
      addr_now[2*pid_pair_i+half] = pid_pair_addr_i[6*half+:6];
    end
    in_order_now = pid_pair_i == 2'd0 || (in_order_q && pid_pair_i == next_pair_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      photon_q    <= '0;
      et_q        <= '0;
      addr_q      <= '0;
      next_pair_q <= 2'd0;
      in_order_q  <= 1'b0;
    end else if (pid_pair_valid_i) begin
      photon_q    <= photon_now;
      et_q        <= et_now;
      addr_q      <= addr_now;
      next_pair_q <= pid_pair_i + 2'd1;
      in_order_q  <= in_order_now;
    end
  end

  // --------------------------------------------------------------------------
  // Crossing taken at pair 3
  // --------------------------------------------------------------------------
  // The bank registers of a crossing hold from its first pair to its tag, so
  // the window is read with pair 3. The next pair 3 comes at least seven
  // cycles later, after the tag.
  logic [BLOCKS-1:0]      snap_photon_q;
  logic [BLOCKS-1:0][9:0] snap_et_q;
  logic [BLOCKS-1:0][5:0] snap_addr_q;
  logic                   snap_enable_q;
  logic [      30:0]      snap_low_q;
  logic [      30:0]      snap_high_q;
  logic                   snap_regular_q;
  logic [       6:0]      snap_tag_q;

  wire  [      30:0]      low_now = cfg_pi0_mass_lo_i[pid_pair_bank_i*31+:31];
  wire  [      30:0]      high_now = cfg_pi0_mass_hi_i[pid_pair_bank_i*31+:31];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_photon_q  <= '0;
      snap_et_q      <= '0;
      snap_addr_q    <= '0;
      snap_enable_q  <= 1'b0;
      snap_low_q     <= '0;
      snap_high_q    <= '0;
      snap_regular_q <= 1'b0;
      snap_tag_q     <= '0;
    end else if (pair_last) begin
      snap_photon_q <= photon_now;
      snap_et_q <= et_now;
      snap_addr_q <= addr_now;
      snap_enable_q <= cfg_pi0_enable_i[pid_pair_bank_i];
      snap_low_q <= low_now;
      snap_high_q <= high_now;
      snap_regular_q <= in_order_now;
      snap_tag_q <= tag_of(
          photon_now, et_now, addr_now, cfg_pi0_enable_i[pid_pair_bank_i], low_now, high_now
      );
    end
  end

  wire [ 2:0] tag_lead = pi0_tag_o[5:3];
  wire [ 2:0] tag_partner = pi0_tag_o[2:0];
  wire        tag_set = pi0_valid_o && pi0_tag_o[6];
  wire [31:0] tag_mass = 32'(mass_of(snap_et_q, snap_addr_q, int'(tag_lead), int'(tag_partner)));

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------
  a_tag_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pair_last |-> ##OUT_DELAY pi0_valid_o)
  else $error("pi0: no tag %0d cycles after pair 3", OUT_DELAY);

  a_no_extra_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pi0_valid_o |-> $past(pair_last, OUT_DELAY))
  else $error("pi0: tag without a pair 3 %0d cycles earlier", OUT_DELAY);

  // --------------------------------------------------------------------------
  // Tag contents
  // --------------------------------------------------------------------------
  a_untagged_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi0_valid_o && !pi0_tag_o[6] |-> pi0_tag_o == 7'd0)
  else $error("pi0: untagged crossing with blocks %0d and %0d", tag_lead, tag_partner);

  a_blocks_differ :
  assert property (@(posedge clk) disable iff (!rst_n) tag_set |-> tag_lead != tag_partner)
  else $error("pi0: lead and partner both in block %0d", tag_lead);

  a_tag_photons :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_set |-> snap_photon_q[tag_lead] && snap_photon_q[tag_partner] &&
      (snap_et_q[tag_lead] > snap_et_q[tag_partner] ||
       (snap_et_q[tag_lead] == snap_et_q[tag_partner] && tag_lead < tag_partner)))
  else $error("pi0: blocks %0d and %0d are not a photon pair in order", tag_lead, tag_partner);

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_set |-> snap_enable_q && tag_mass >= 32'(snap_low_q) && tag_mass <= 32'(snap_high_q))
  else
    $error(
        "pi0: tag with M %0d outside %0d to %0d or ENABLE clear", tag_mass, snap_low_q, snap_high_q
    );

  a_tag_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi0_valid_o && snap_regular_q |-> pi0_tag_o == snap_tag_q)
  else $error("pi0: tag %02x, the rule gives %02x", pi0_tag_o, snap_tag_q);

  cover property (@(posedge clk) disable iff (!rst_n) tag_set && snap_regular_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      tag_set && tag_mass == 32'(snap_low_q) && snap_low_q != snap_high_q);
  cover property (@(posedge clk) disable iff (!rst_n)
      pi0_valid_o && !pi0_tag_o[6] && snap_enable_q && snap_photon_q != '0);

endmodule

// The result checker shares this file with the unit checker.
/* verilator lint_off DECLFILENAME */
module epc_pi0_result_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         pi0_valid_i,
    input logic [  6:0] pi0_tag_i,
    input logic         pid_valid_o,
    input logic [255:0] pid_max_payload_o,
    input logic [255:0] pid_unerased_payload_o,
    input logic         bxt_restart_i
);

  // the tag leaves epc_pi0 at offset 25 and the result at offset 30
  localparam int RESULT_DELAY = 5;
  // the index-0 word at offset 3 and the result strobe at offset 30
  localparam int STROBE_DELAY = 27;
  localparam int BLOCKS = 8;
  localparam logic [1:0] PHOTON = 2'b01;

  // --------------------------------------------------------------------------
  // Crossings cut by a restart
  // --------------------------------------------------------------------------
  // Inside the window of section 5.1 the tag may belong to another crossing.
  // The result of a crossing lies in that window when the timer restarted at
  // most STROBE_DELAY + 2 cycles before its strobe, and the pairing is checked
  // on every other result. Reset counts as a restart.
  localparam logic [4:0] CUT_AGE = 5'(STROBE_DELAY + 2);

  logic [4:0] restart_age_q;
  wire  [4:0] restart_age = bxt_restart_i ? 5'd0 : restart_age_q;
  wire        cut_result = restart_age <= CUT_AGE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_age_q <= 5'd0;
    else if (restart_age <= CUT_AGE) restart_age_q <= restart_age + 5'd1;
  end

  // --------------------------------------------------------------------------
  // Tag bits of the words
  // --------------------------------------------------------------------------
  // tags from epc_pi0, entry k from k + 1 cycles ago, {valid, tag}
  logic [RESULT_DELAY-1:0][7:0] tag_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_history_q <= '0;
    else tag_history_q <= {tag_history_q[RESULT_DELAY-2:0], pi0_valid_i, pi0_tag_i};
  end

  logic [BLOCKS-1:0] lead_words;
  logic [BLOCKS-1:0] fields_ok;
  logic [       2:0] lead_block;
  logic [       2:0] partner_block;

  always_comb begin
    lead_block = 3'd0;
    partner_block = 3'd0;
    for (int word = 0; word < BLOCKS; word++) begin
      lead_words[word] = pid_unerased_payload_o[32*word+26];
      fields_ok[word] = pid_unerased_payload_o[32*word+30+:2] == 2'd0 &&
          pid_max_payload_o[32*word+26+:6] == pid_unerased_payload_o[32*word+26+:6] &&
          (lead_words[word] || pid_unerased_payload_o[32*word+27+:3] == 3'd0);
      if (lead_words[word]) begin
        lead_block = 3'(word);
        partner_block = pid_unerased_payload_o[32*word+27+:3];
      end
    end
  end

  wire [9:0] lead_et = pid_unerased_payload_o[32*lead_block+:10];
  wire [9:0] partner_et = pid_unerased_payload_o[32*partner_block+:10];
  wire [1:0] lead_flags = pid_unerased_payload_o[32*lead_block+16+:2];
  wire [1:0] partner_flags = pid_unerased_payload_o[32*partner_block+16+:2];
  wire [6:0] own_tag = tag_history_q[RESULT_DELAY-1][6:0];
  wire [6:0] result_tag = lead_words == '0 ? 7'd0 : {1'b1, lead_block, partner_block};

  a_tag_fields :
  assert property (@(posedge clk) disable iff (!rst_n) pid_valid_o |-> fields_ok == '1 && $onehot0(
      lead_words
  ))
  else $error("pid: tag bits of the words are malformed, leads %08b", lead_words);

  a_tag_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_o && lead_words != '0 |-> partner_block != lead_block)
  else $error("pid: word %0d names itself as partner", lead_block);

  a_tag_own_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_result && pid_valid_o |-> tag_history_q[RESULT_DELAY-1][7] && result_tag == own_tag)
  else $error("pid: result tag %02x, its crossing's tag was %02x", result_tag, own_tag);

  a_tag_on_photons :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut_result && pid_valid_o && lead_words != '0 |-> lead_flags == PHOTON &&
      partner_flags == PHOTON && (lead_et > partner_et ||
      (lead_et == partner_et && lead_block < partner_block)))
  else
    $error(
        "pid: tag on words %0d and %0d, which are not a photon pair in order",
        lead_block,
        partner_block
    );

  cover property (@(posedge clk) disable iff (!rst_n) !cut_result && pid_valid_o && lead_words != '0);

endmodule
/* verilator lint_on DECLFILENAME */

bind epc_pi0 epc_pi0_checker u_pi0_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .pid_pair_valid_i (pid_pair_valid_i),
    .pid_pair_i       (pid_pair_i),
    .pid_pair_bank_i  (pid_pair_bank_i),
    .pid_pair_et_i    (pid_pair_et_i),
    .pid_pair_addr_i  (pid_pair_addr_i),
    .pid_pair_flags_i (pid_pair_flags_i),
    .cfg_pi0_enable_i (cfg_pi0_enable_i),
    .cfg_pi0_min_et_i (cfg_pi0_min_et_i),
    .cfg_pi0_mass_lo_i(cfg_pi0_mass_lo_i),
    .cfg_pi0_mass_hi_i(cfg_pi0_mass_hi_i),
    .pi0_valid_o      (pi0_valid_o),
    .pi0_tag_o        (pi0_tag_o)
);

bind epc_pid epc_pi0_result_checker u_pi0_result_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pi0_valid_i           (pi0_valid_i),
    .pi0_tag_i             (pi0_tag_i),
    .pid_valid_o           (pid_valid_o),
    .pid_max_payload_o     (pid_max_payload_o),
    .pid_unerased_payload_o(pid_unerased_payload_o),
    // epc_pid has no port for the restart, so the timer's output is reached upward
    // through its instance name. The chain build refuses a path through epc_top.
    .bxt_restart_i         (u_bx_timer.bxt_restart_o)
);

/* verilator lint_on SYNCASYNCNET */
