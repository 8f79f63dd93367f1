// ============================================================================
// epc_topn_checker.sv : top-n selector stream and result checks
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_topn_checker #(
    parameter int NUM_SOURCES = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sel_in_valid_i,
    input logic [               2:0] sel_in_idx_i,
    input logic [NUM_SOURCES*32-1:0] sel_in_data_i,
    input logic [              11:0] sel_in_bx_i,
    input logic [               3:0] sel_in_epoch_i,
    input logic                      sel_in_degraded_i,
    input logic [ 2*NUM_SOURCES-1:0] cfg_source_kind_i,
    input logic [              89:0] cfg_sel_slot_i,
    input logic                      sel_valid_o,
    input logic [             255:0] sel_max_payload_o,
    input logic [             255:0] sel_cand_payload_o,
    input logic [              11:0] sel_bx_o,
    input logic [               3:0] sel_epoch_o,
    input logic                      sel_degraded_o,
    input logic                      pair_write,
    input logic [NUM_SOURCES*80-1:0] cap_pair,
    input logic [NUM_SOURCES*24-1:0] cap_eligible
);

  localparam int LATENCY = 27;
  localparam int PERIOD = 10;
  localparam int BLOCKS = 8;
  localparam int INPUTS = NUM_SOURCES * BLOCKS;
  localparam int SLOTS = 3;
  localparam int WORDS = 4;
  localparam int DEPTH = 4;
  localparam int QUIET = LATENCY + PERIOD;
  localparam logic [1:0] HADRON = 2'd2;
  localparam logic [1:0] ELECTRON = 2'd1;
  localparam logic [1:0] PHOTON = 2'd0;
  localparam logic [1:0] PION = 2'd3;
  localparam int ET_MAX = 1023;

  // --------------------------------------------------------------------------
  // Input stream
  // --------------------------------------------------------------------------
  // A crossing is eight words with index 0 to 7, and the next one starts ten
  // cycles or more after it. A cut stream, which a timeline restart causes at
  // the top level, holds the result checks off until every crossing in
  // flight has left.
  wire        first = sel_in_valid_i && sel_in_idx_i == 3'd0;
  logic       mid_q;
  logic [2:0] idx_q;
  logic [4:0] gap_q;
  logic [5:0] quiet_q;
  logic       started_q;

  wire        cut = mid_q && !(sel_in_valid_i && sel_in_idx_i == idx_q + 3'd1);
  wire        stray = sel_in_valid_i && !first && !mid_q;
  wire        early = first && started_q && gap_q < 5'(PERIOD - 1);
  wire        irregular = cut || stray || early;
  wire        steady = quiet_q == 6'(QUIET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q     <= 1'b0;
      idx_q     <= 3'd0;
      gap_q     <= 5'd31;
      quiet_q   <= 6'd0;
      started_q <= 1'b0;
    end else begin
      mid_q <= sel_in_valid_i && sel_in_idx_i != 3'd7;
      idx_q <= sel_in_idx_i;
      if (first) begin
        gap_q     <= 5'd0;
        started_q <= 1'b1;
      end else if (gap_q != 5'd31) gap_q <= gap_q + 5'd1;
      if (irregular) quiet_q <= 6'd0;
      else if (!steady) quiet_q <= quiet_q + 6'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Result strobe
  // --------------------------------------------------------------------------
  logic [LATENCY-1:0] first_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_history_q <= '0;
    else first_history_q <= {first_history_q[LATENCY-2:0], first};
  end

  assert property (@(posedge clk) disable iff (!rst_n) sel_valid_o == first_history_q[LATENCY-1])
  else $error("topn: result strobe not exactly %0d cycles after the first word", LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n)
      steady && sel_valid_o |-> first_history_q[LATENCY-2:LATENCY-PERIOD] == '0)
  else $error("topn: two result strobes less than %0d cycles apart", PERIOD);

  // --------------------------------------------------------------------------
  // Result header
  // --------------------------------------------------------------------------
  // The header of every result, also one that an early crossing spoils, is
  // that of the index-0 word of its own crossing.
  logic [16:0] header_history_q[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) header_history_q[stage] <= '0;
    end else begin
      header_history_q[0] <= {sel_in_bx_i, sel_in_epoch_i, sel_in_degraded_i};
      for (int stage = 1; stage < LATENCY; stage++)
      header_history_q[stage] <= header_history_q[stage-1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid_o |-> {sel_bx_o, sel_epoch_o, sel_degraded_o} == header_history_q[LATENCY-1])
  else $error("topn: result header is not that of its own crossing");

  // --------------------------------------------------------------------------
  // Inputs held per crossing
  // --------------------------------------------------------------------------
  // Bits 29:0 of input 8 * source + block are kept per entry.
  logic [29:0] held_input_q                                  [  DEPTH] [INPUTS];
  logic [11:0] held_bx_q                                     [  DEPTH];
  logic [ 3:0] held_epoch_q                                  [  DEPTH];
  logic        held_degr_q                                   [  DEPTH];
  logic [ 1:0] write_q;
  logic [ 1:0] entry_history_q                               [LATENCY];
  wire  [ 1:0] read_entry = entry_history_q[LATENCY-1];
  wire  [ 1:0] fill_entry = first ? write_q : write_q - 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 2'd0;
      for (int stage = 0; stage < LATENCY; stage++) entry_history_q[stage] <= 2'd0;
    end else begin
      if (first) write_q <= write_q + 2'd1;
      entry_history_q[0] <= write_q;
      for (int stage = 1; stage < LATENCY; stage++)
      entry_history_q[stage] <= entry_history_q[stage-1];
    end
  end

  // In cycle k + 1 of a crossing, entry_history_q[k] names the entry that its
  // index-0 word opened.
  always_ff @(posedge clk) begin
    if (first) begin
      held_bx_q[write_q]    <= sel_in_bx_i;
      held_epoch_q[write_q] <= sel_in_epoch_i;
      held_degr_q[write_q]  <= sel_in_degraded_i;
    end
    if (sel_in_valid_i) begin
      for (int source = 0; source < NUM_SOURCES; source++)
      held_input_q[fill_entry][source*BLOCKS+int'(sel_in_idx_i)] <= sel_in_data_i[source*32+:30];
    end
  end

  // --------------------------------------------------------------------------
  // Result checks
  // --------------------------------------------------------------------------
  // Each check is evaluated at the strobe and reported one cycle later.
  typedef enum int {
    BAD_HEADER,
    BAD_COUNT,
    BAD_GAP,
    BAD_ORDER,
    BAD_TYPE,
    BAD_MIN_ET,
    BAD_SOURCE,
    BAD_BX,
    BAD_SPARE_WORDS,
    BAD_OFFSET,
    BAD_MISSING,
    BAD_BEATEN,
    CHECKS
  } check_t;

  logic [CHECKS-1:0] fail_q;
  logic [       1:0] fail_slot_q;

  function automatic logic [1:0] input_type(input logic kind, input logic [1:0] flags,
                                            output logic typed);
    typed = 1'b1;
    if (kind) return HADRON;
    if (flags[1]) return ELECTRON;
    if (flags[0]) return PHOTON;
    typed = 1'b0;
    return PHOTON;
  endfunction

  // ET of the lead plus that of the word its bits 29:27 name, saturated
  function automatic logic [9:0] pair_et(input logic [1:0] entry, input int index);
    logic [2:0] partner;
    int         sum;
    partner = held_input_q[entry][index][29:27];
    sum = int'(held_input_q[entry][index][9:0]) +
        int'(held_input_q[entry][index/BLOCKS*BLOCKS+int'(partner)][9:0]);
    return sum > ET_MAX ? 10'(ET_MAX) : 10'(sum);
  endfunction

  // Whether an input has the slot's type, and the ET the slot ranks it by
  function automatic logic slot_member(input logic [1:0] slot_type, input logic bank,
                                       input logic [1:0] entry, input int index,
                                       output logic [9:0] et);
    logic       kind;
    logic       typed;
    logic [1:0] kind_type;
    kind = cfg_source_kind_i[bank*NUM_SOURCES+index/BLOCKS];
    if (slot_type == PION) begin
      et = pair_et(entry, index);
      return !kind && held_input_q[entry][index][26];
    end
    et = held_input_q[entry][index][9:0];
    kind_type = input_type(kind, held_input_q[entry][index][17:16], typed);
    return typed && kind_type == slot_type;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    logic [CHECKS-1:0] fail;
    logic              bank;
    logic [      14:0] slot_cfg;
    logic [       2:0] count;
    logic [       1:0] slot_type;
    logic [       9:0] min_et;
    logic [      31:0] word;
    logic [      22:0] prev_key;
    logic [       9:0] et;
    logic [       9:0] input_et;
    int                index;
    logic [       5:0] address;
    logic [       7:0] offset;
    logic              member;
    logic [INPUTS-1:0] taken;
    int                used;
    int                eligible;
    logic              gap;

    if (!rst_n) begin
      fail_q      <= '0;
      fail_slot_q <= 2'd0;
    end else begin
      fail = '0;
      if (sel_valid_o && steady) begin
        bank = sel_epoch_o[0];
        if (sel_bx_o != held_bx_q[read_entry] || sel_epoch_o != held_epoch_q[read_entry] ||
            sel_degraded_o != held_degr_q[read_entry])
          fail[BAD_HEADER] = 1'b1;
        if (sel_max_payload_o[255:224] != '0) fail[BAD_SPARE_WORDS] = 1'b1;

        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_cfg = cfg_sel_slot_i[bank*45+slot*15+:15];
          count = slot_cfg[14:12];
          slot_type = slot_cfg[11:10];
          min_et = slot_cfg[9:0];
          used = 0;
          gap = 1'b0;
          taken = '0;

          for (int pos = 0; pos < WORDS; pos++) begin
            word = slot == 2 ? sel_max_payload_o[pos*32+:32] : sel_cand_payload_o[(slot*WORDS+pos)*32+:32];
            offset = sel_max_payload_o[(WORDS+slot)*32+pos*8+:8];
            if (word == '0) begin
              if (offset != '0) fail[BAD_OFFSET] = 1'b1;
              gap = 1'b1;
              continue;
            end
            if (gap) fail[BAD_GAP] = 1'b1;
            used++;
            et = word[31:22];
            index = int'(word[19:13]);
            if (pos > 0) begin
              prev_key = slot == 2 ? {sel_max_payload_o[(pos-1)*32+22+:10], sel_max_payload_o[(pos-1)*32+7+:13]} :
                  {sel_cand_payload_o[(slot*WORDS+pos-1)*32+22+:10], sel_cand_payload_o[(slot*WORDS+pos-1)*32+7+:13]};
              if (prev_key[22:13] < et || (prev_key[22:13] == et && prev_key[12:0] >= word[19:7]))
                fail[BAD_ORDER] = 1'b1;
            end
            if (word[21:20] != slot_type) fail[BAD_TYPE] = 1'b1;
            if (et <= min_et) fail[BAD_MIN_ET] = 1'b1;
            if (word[6:0] != sel_bx_o[6:0]) fail[BAD_BX] = 1'b1;
            if (index >= INPUTS) begin
              fail[BAD_SOURCE] = 1'b1;
            end else begin
              address = held_input_q[read_entry][index][15:10];
              member  = slot_member(slot_type, bank, read_entry, index, input_et);
              if (input_et != et || address != word[12:7] || !member) fail[BAD_SOURCE] = 1'b1;
              if (held_input_q[read_entry][index][25:18] != offset) fail[BAD_OFFSET] = 1'b1;
              taken[index] = 1'b1;
            end
          end
          if (used > int'(count)) fail[BAD_COUNT] = 1'b1;

          // exactly the highest: no input left out beats the last word sent
          eligible = 0;
          for (int in = 0; in < (count == 3'd0 ? 0 : INPUTS); in++) begin
            member = slot_member(slot_type, bank, read_entry, in, input_et);
            if (!member || input_et <= min_et) continue;
            eligible++;
            if (taken[in] || used == 0) continue;
            word = slot == 2 ? sel_max_payload_o[(used-1)*32+:32] :
                sel_cand_payload_o[(slot*WORDS+used-1)*32+:32];
            if (input_et > word[31:22] || (input_et == word[31:22] && 7'(in) < word[19:13]))
              fail[BAD_BEATEN] = 1'b1;
          end
          if (used != (eligible < int'(count) ? eligible : int'(count))) fail[BAD_MISSING] = 1'b1;
          if (fail != '0 && fail_q == '0) fail_slot_q <= 2'(slot);
        end
      end
      fail_q <= fail;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_HEADER])
  else $error("topn: result header is not the one of its crossing");
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_COUNT])
  else $error("topn: slot %0d sent more words than its COUNT", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_GAP])
  else $error("topn: slot %0d has a zero word before a used one", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_ORDER])
  else $error("topn: slot %0d words not in descending ET with ties by address", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_TYPE])
  else $error("topn: slot %0d word carries another type", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_MIN_ET])
  else $error("topn: slot %0d word not above MIN_ET", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_SOURCE])
  else $error("topn: slot %0d word does not match an eligible input", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_BX])
  else $error("topn: slot %0d word carries another BX ID", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_SPARE_WORDS])
  else $error("topn: maxima lane word 8 not zero");
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_OFFSET])
  else $error("topn: slot %0d offset byte differs from its input's bits 25:18", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_MISSING])
  else
    $error("topn: slot %0d sent fewer words than COUNT with enough eligible inputs", fail_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) !fail_q[BAD_BEATEN])
  else $error("topn: slot %0d left out an input that beats a word it sent", fail_slot_q);

  cover property (@(posedge clk) disable iff (!rst_n) sel_valid_o && steady);

  // --------------------------------------------------------------------------
  // Pair-ET and eligibility planes
  // --------------------------------------------------------------------------
  // The pair-ET planes are written at the end of cycle 8 only. In cycle 9 they
  // and the eligibility planes of every slot hold the values of the inputs
  // of the crossing, bit k of input i at k * INPUTS + i.
  wire  [          1:0] plane_entry = entry_history_q[8];
  wire                  plane_bank = held_epoch_q[plane_entry][0];
  wire                  plane_check = steady && first_history_q[8];
  logic [10*INPUTS-1:0] want_pair;
  logic [ 3*INPUTS-1:0] want_eligible;
  logic                 pion_eligible;

  always_comb begin
    logic [1:0] slot_type;
    logic [9:0] min_et;
    logic [9:0] pair;
    logic [9:0] input_et;
    logic       member;
    pion_eligible = 1'b0;
    for (int in = 0; in < INPUTS; in++) begin
      pair = pair_et(plane_entry, in);
      for (int k = 0; k < 10; k++) want_pair[k*INPUTS+in] = pair[k];
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_type = cfg_sel_slot_i[plane_bank*45+slot*15+10+:2];
        min_et = cfg_sel_slot_i[plane_bank*45+slot*15+:10];
        member = slot_member(slot_type, plane_bank, plane_entry, in, input_et);
        want_eligible[slot*INPUTS+in] = member && input_et > min_et;
        if (slot_type == PION && want_eligible[slot*INPUTS+in]) pion_eligible = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) steady |-> pair_write == first_history_q[7])
  else $error("topn: pair-ET planes not written exactly in cycle 8");

  assert property (@(posedge clk) disable iff (!rst_n) !pair_write |=> $stable(cap_pair))
  else $error("topn: pair-ET planes changed outside cycle 8");

  assert property (@(posedge clk) disable iff (!rst_n) plane_check |-> cap_pair == want_pair)
  else $error("topn: pair-ET planes differ from the inputs in cycle 9");

  assert property (@(posedge clk) disable iff (!rst_n) plane_check |-> cap_eligible == want_eligible)
  else $error("topn: eligibility planes differ from the inputs in cycle 9");

  cover property (@(posedge clk) disable iff (!rst_n) plane_check && pion_eligible);

endmodule

bind epc_topn epc_topn_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_topn_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .sel_in_valid_i    (sel_in_valid_i),
    .sel_in_idx_i      (sel_in_idx_i),
    .sel_in_data_i     (sel_in_data_i),
    .sel_in_bx_i       (sel_in_bx_i),
    .sel_in_epoch_i    (sel_in_epoch_i),
    .sel_in_degraded_i (sel_in_degraded_i),
    .cfg_source_kind_i (cfg_source_kind_i),
    .cfg_sel_slot_i    (cfg_sel_slot_i),
    .sel_valid_o       (sel_valid_o),
    .sel_max_payload_o (sel_max_payload_o),
    .sel_cand_payload_o(sel_cand_payload_o),
    .sel_bx_o          (sel_bx_o),
    .sel_epoch_o       (sel_epoch_o),
    .sel_degraded_o    (sel_degraded_o),
    .pair_write        (sel_pair_write_s8),
    .cap_pair          (sel_cap_pair_q),
    .cap_eligible      (sel_cap_eligible_q)
);

/* verilator lint_on SYNCASYNCNET */
