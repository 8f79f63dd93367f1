// ============================================================================
// epc_topn.v : top-n selector over the source maxima
// ============================================================================

module epc_topn #(
    parameter integer NUM_SOURCES = 16
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      sel_in_valid_i,
    input  wire [               2:0] sel_in_idx_i,
    input  wire [NUM_SOURCES*32-1:0] sel_in_data_i,
    input  wire [              11:0] sel_in_bx_i,
    input  wire [               3:0] sel_in_epoch_i,
    input  wire                      sel_in_degraded_i,
    input  wire [ 2*NUM_SOURCES-1:0] cfg_source_kind_i,
    input  wire [              89:0] cfg_sel_slot_i,
    output reg                       sel_valid_o,
    output wire [             255:0] sel_max_payload_o,
    output wire [             255:0] sel_cand_payload_o,
    output wire [              11:0] sel_bx_o,
    output wire [               3:0] sel_epoch_o,
    output wire                      sel_degraded_o
);

  `include "epc_defs.vh"

  localparam integer NS = NUM_SOURCES;
  localparam integer NI = NUM_SOURCES * EPC_NUM_BLOCKS;
  localparam integer ET_W = EPC_SUM_W;
  localparam integer ADDR_W = EPC_ADDR_W;
  localparam integer POS_W = EPC_MAX_POS_W;
  localparam integer IDX_W = EPC_SEL_IDX_W;
  localparam integer SLOTS = EPC_SEL_SLOTS;
  localparam integer WORDS = EPC_SEL_CAND_WORDS;
  localparam integer BANK_W = SLOTS * EPC_SEL_SLOT_W;
  localparam integer META_W = EPC_BX_W + EPC_EPOCH_W + 1;
  localparam integer TAG_W = EPC_MAX_PI0_W;
  localparam integer PARTNER_W = TAG_W - 1;
  localparam integer TAG_BLOCKS = EPC_NUM_BLOCKS - 1;

  // --------------------------------------------------------------------------
  // Crossing timeline
  // --------------------------------------------------------------------------
  // Cycles are counted from the index-0 word, which is cycle 0, and a stage
  // suffix names the cycle in which a value is present. The next crossing can
  // start in cycle 10 and writes its first capture column at the end of
  // cycle 11, so the capture is valid up to CYC_SNAP and the snapshot from
  // CYC_SNAP + 1 to CYC_SNAP + 10.
  localparam integer CYC_CAPTURE = EPC_PAYLOAD_WORDS;
  localparam integer CYC_SEARCH = CYC_CAPTURE + 1;
  localparam integer CYC_SNAP = EPC_PHASES + 1;
  localparam integer CYC_SELECT = CYC_SEARCH + ET_W;
  localparam integer CYC_RESULT = CYC_SELECT + 3;
  localparam integer AGE_W = EPC_SEL_LAT - 1;

  integer             src;
  integer             slot;
  integer             word;
  integer             k;
  integer             blk;
  integer             entry;

  // --------------------------------------------------------------------------
  // Crossing age
  // --------------------------------------------------------------------------
  // Bit c - 1 is set in cycle c of a crossing.
  wire                sel_first = sel_in_valid_i & (sel_in_idx_i == 3'd0);
  reg     [AGE_W-1:0] sel_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_age_q   <= {AGE_W{1'b0}};
      sel_valid_o <= 1'b0;
    end else begin
      sel_age_q   <= {sel_age_q[AGE_W-2:0], sel_first};
      sel_valid_o <= sel_age_q[AGE_W-1];
    end
  end

  // --------------------------------------------------------------------------
  // Crossing header
  // --------------------------------------------------------------------------
  // After a timeline restart the next crossing can start fewer than ten cycles
  // after this one and would overwrite a held header before the result is
  // strobed. The header therefore shifts down a chain every cycle, and entry
  // c - 1 holds it in cycle c of its crossing. The bank bits are held from
  // the chain for the stages that read configuration over several cycles.
  localparam integer HDR_DEPTH = EPC_SEL_LAT;

  reg [HDR_DEPTH*META_W-1:0] sel_header_q;
  reg                        sel_bank_s1;
  reg                        sel_bank_s9;
  reg                        sel_bank_s19;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_header_q <= {HDR_DEPTH * META_W{1'b0}};
      sel_bank_s1  <= 1'b0;
      sel_bank_s9  <= 1'b0;
      sel_bank_s19 <= 1'b0;
    end else begin
      sel_header_q <= {
        sel_header_q[0+:(HDR_DEPTH-1)*META_W], sel_in_bx_i, sel_in_epoch_i, sel_in_degraded_i
      };
      if (sel_first) sel_bank_s1 <= sel_in_epoch_i[0];
      if (sel_age_q[CYC_CAPTURE-1]) sel_bank_s9 <= sel_header_q[(CYC_CAPTURE-1)*META_W+1];
      if (sel_age_q[CYC_SELECT-2]) sel_bank_s19 <= sel_header_q[(CYC_SELECT-2)*META_W+1];
    end
  end

  wire [EPC_CAND_BX_W-1:0] sel_cand_bx_s22 =
      sel_header_q[(CYC_RESULT-1)*META_W+1+EPC_EPOCH_W+:EPC_CAND_BX_W];
  wire [META_W-1:0] sel_header_s27 = sel_header_q[(HDR_DEPTH-1)*META_W+:META_W];

  assign sel_bx_o       = sel_header_s27[META_W-1-:EPC_BX_W];
  assign sel_epoch_o    = sel_header_s27[1+:EPC_EPOCH_W];
  assign sel_degraded_o = sel_header_s27[0];

  // --------------------------------------------------------------------------
  // Input words
  // --------------------------------------------------------------------------
  reg                         sel_valid_s1;
  reg [                  2:0] sel_idx_s1;
  reg [NS*EPC_MAX_WORD_W-1:0] sel_word_s1;
  reg [         NS*POS_W-1:0] sel_pos_s1;
  reg [         NS*TAG_W-1:0] sel_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_s1 <= 1'b0;
      sel_idx_s1   <= 3'd0;
    end else begin
      sel_valid_s1 <= sel_in_valid_i;
      sel_idx_s1   <= sel_in_idx_i;
    end
  end

  always @(posedge clk) begin
    for (src = 0; src < NS; src = src + 1) begin
      sel_word_s1[src*EPC_MAX_WORD_W+:EPC_MAX_WORD_W] <= sel_in_data_i[src*EPC_WORD_W+:EPC_MAX_WORD_W];
      sel_pos_s1[src*POS_W+:POS_W] <= sel_in_data_i[src*EPC_WORD_W+EPC_MAX_POS_LSB+:POS_W];
      sel_tag_s1[src*TAG_W+:TAG_W] <= sel_in_data_i[src*EPC_WORD_W+EPC_MAX_PI0_LSB+:TAG_W];
    end
  end

  // --------------------------------------------------------------------------
  // Type and eligibility
  // --------------------------------------------------------------------------
  reg [          ET_W-1:0] sel_min_et_s1;
  reg [EPC_SEL_TYPE_W-1:0] sel_slot_type_s1;
  reg [          ET_W-1:0] sel_et_s1;
  reg [    EPC_FLAG_W-1:0] sel_flags_s1;
  reg [EPC_SEL_TYPE_W-1:0] sel_type_s1;
  reg                      sel_typed_s1;
  reg [      NS*SLOTS-1:0] sel_eligible_s1;

  always @* begin
    for (src = 0; src < NS; src = src + 1) begin
      sel_et_s1    = sel_word_s1[src*EPC_MAX_WORD_W+EPC_MAX_ET_LSB+:ET_W];
      sel_flags_s1 = sel_word_s1[src*EPC_MAX_WORD_W+EPC_MAX_FLAG_LSB+:EPC_FLAG_W];
      sel_typed_s1 = 1'b1;
      if (cfg_source_kind_i[sel_bank_s1*NS+src]) sel_type_s1 = EPC_PT_HADRON;
      else if (sel_flags_s1[EPC_FLAG_ELECTRON]) sel_type_s1 = EPC_PT_ELECTRON;
      else if (sel_flags_s1[EPC_FLAG_PHOTON]) sel_type_s1 = EPC_PT_PHOTON;
      else begin
        sel_type_s1  = EPC_PT_PHOTON;
        sel_typed_s1 = 1'b0;
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        sel_min_et_s1 = cfg_sel_slot_i[sel_bank_s1*BANK_W+slot*EPC_SEL_SLOT_W+EPC_SEL_MIN_LSB+:ET_W];
        sel_slot_type_s1 =
            cfg_sel_slot_i[sel_bank_s1*BANK_W+slot*EPC_SEL_SLOT_W+EPC_SEL_TYPE_LSB+:EPC_SEL_TYPE_W];
        sel_eligible_s1[slot*NS+src] = sel_typed_s1 && sel_type_s1 == sel_slot_type_s1 &&
            sel_et_s1 > sel_min_et_s1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Capture and snapshot planes
  // --------------------------------------------------------------------------
  // Values are held as bit planes, bit k of input i at k * NI + i, with input
  // i = 8 * source + block.
  reg [  ET_W*NI-1:0] sel_cap_et_q;
  reg [ADDR_W*NI-1:0] sel_cap_addr_q;
  reg [ SLOTS*NI-1:0] sel_cap_eligible_q;
  reg [ POS_W*NI-1:0] sel_cap_pos_q;
  reg [  ET_W*NI-1:0] sel_cap_pair_q;
  reg [  ET_W*NI-1:0] sel_snap_et_q;
  reg [ADDR_W*NI-1:0] sel_snap_addr_q;
  reg [ POS_W*NI-1:0] sel_snap_pos_q;
  reg [  ET_W*NI-1:0] sel_snap_pair_q;

  // Every source field is spread over the eight block positions of its
  // source, and the block mask picks the column being written.
  localparam integer POS_PLANE = ET_W + ADDR_W + SLOTS;
  localparam integer CAP_W = POS_PLANE + POS_W;

  reg [CAP_W*NI-1:0] sel_spread_s1;
  reg [      NI-1:0] sel_block_mask_s1;

  always @* begin
    for (src = 0; src < NS; src = src + 1) begin
      sel_block_mask_s1[src*EPC_NUM_BLOCKS+:EPC_NUM_BLOCKS] = 8'd1 << sel_idx_s1;
      for (k = 0; k < ET_W; k = k + 1)
      sel_spread_s1[k*NI+src*EPC_NUM_BLOCKS+:EPC_NUM_BLOCKS] =
            {EPC_NUM_BLOCKS{sel_word_s1[src*EPC_MAX_WORD_W+EPC_MAX_ET_LSB+k]}};
      for (k = 0; k < ADDR_W; k = k + 1)
      sel_spread_s1[(ET_W+k)*NI+src*EPC_NUM_BLOCKS+:EPC_NUM_BLOCKS] =
            {EPC_NUM_BLOCKS{sel_word_s1[src*EPC_MAX_WORD_W+EPC_MAX_ADDR_LSB+k]}};
      for (slot = 0; slot < SLOTS; slot = slot + 1)
      sel_spread_s1[(ET_W+ADDR_W+slot)*NI+src*EPC_NUM_BLOCKS+:EPC_NUM_BLOCKS] =
            {EPC_NUM_BLOCKS{sel_eligible_s1[slot*NS+src]}};
      for (k = 0; k < POS_W; k = k + 1)
      sel_spread_s1[(POS_PLANE+k)*NI+src*EPC_NUM_BLOCKS+:EPC_NUM_BLOCKS] =
            {EPC_NUM_BLOCKS{sel_pos_s1[src*POS_W+k]}};
    end
  end

  // --------------------------------------------------------------------------
  // Pair ET
  // --------------------------------------------------------------------------
  // The partner of a lead can be any block, so the pair ET of every input is
  // formed in cycle 8 from the capture of blocks 0 to 6 and the input
  // register of block 7. Forming it later would push the search past cycle
  // 18, and the extraction would then read the next crossing's snapshot.
  reg [NS*TAG_BLOCKS*TAG_W-1:0] sel_cap_tag_q;

  always @(posedge clk) begin
    for (src = 0; src < NS; src = src + 1)
    for (blk = 0; blk < TAG_BLOCKS; blk = blk + 1)
    if (sel_valid_s1 && sel_block_mask_s1[src*EPC_NUM_BLOCKS+blk])
      sel_cap_tag_q[(src*TAG_BLOCKS+blk)*TAG_W+:TAG_W] <= sel_tag_s1[src*TAG_W+:TAG_W];
  end

  wire                      sel_pair_write_s8 = sel_valid_s1 & (sel_idx_s1 == 3'd7);
  reg  [       NI*ET_W-1:0] sel_block_et_s8;
  reg  [      NI*TAG_W-1:0] sel_block_tag_s8;
  reg  [EPC_NUM_BLOCKS-1:0] sel_partner_hot_s8;
  reg  [       NI*ET_W-1:0] sel_partner_et_s8;
  reg  [            ET_W:0] sel_pair_sum_s8;
  reg  [       NI*ET_W-1:0] sel_pair_et_s8;
  reg  [       ET_W*NI-1:0] sel_pair_plane_s8;
  reg  [            NS-1:0] sel_ecal_s8;
  reg  [    SLOTS*ET_W-1:0] sel_pion_min_et_s8;
  reg  [      SLOTS*NI-1:0] sel_pion_eligible_s8;
  reg  [         SLOTS-1:0] sel_pion_write_s8;

  // Each step below keeps a full vector, and the bank is selected once per
  // slot. The mutant equivalence proofs cut the design at named vectors, and
  // with per-input bank selects in one block the proof ran past its limit.

  // ET and tag of every block
  always @* begin
    for (src = 0; src < NS; src = src + 1)
    for (blk = 0; blk < EPC_NUM_BLOCKS; blk = blk + 1) begin
      entry = src * EPC_NUM_BLOCKS + blk;
      if (blk == TAG_BLOCKS) begin
        sel_block_et_s8[entry*ET_W+:ET_W] = sel_word_s1[src*EPC_MAX_WORD_W+EPC_MAX_ET_LSB+:ET_W];
        sel_block_tag_s8[entry*TAG_W+:TAG_W] = sel_tag_s1[src*TAG_W+:TAG_W];
      end else begin
        for (k = 0; k < ET_W; k = k + 1) sel_block_et_s8[entry*ET_W+k] = sel_cap_et_q[k*NI+entry];
        sel_block_tag_s8[entry*TAG_W+:TAG_W] = sel_cap_tag_q[(src*TAG_BLOCKS+blk)*TAG_W+:TAG_W];
      end
    end
  end

  // Partner select
  always @* begin
    for (src = 0; src < NS; src = src + 1)
    for (blk = 0; blk < EPC_NUM_BLOCKS; blk = blk + 1) begin
      entry = src * EPC_NUM_BLOCKS + blk;
      sel_partner_hot_s8 = {{(EPC_NUM_BLOCKS - 1) {1'b0}}, 1'b1} <<
          sel_block_tag_s8[entry*TAG_W+1+:PARTNER_W];
      sel_partner_et_s8[entry*ET_W+:ET_W] = {ET_W{1'b0}};
      for (k = 0; k < EPC_NUM_BLOCKS; k = k + 1)
      sel_partner_et_s8[entry*ET_W+:ET_W] = sel_partner_et_s8[entry*ET_W+:ET_W] |
          ({ET_W{sel_partner_hot_s8[k]}} & sel_block_et_s8[(src*EPC_NUM_BLOCKS+k)*ET_W+:ET_W]);
    end
  end

  // Saturating add
  always @* begin
    for (entry = 0; entry < NI; entry = entry + 1) begin
      sel_pair_sum_s8 = {1'b0, sel_block_et_s8[entry*ET_W+:ET_W]} +
          {1'b0, sel_partner_et_s8[entry*ET_W+:ET_W]};
      sel_pair_et_s8[entry*ET_W+:ET_W] = sel_pair_sum_s8[ET_W] ? EPC_SUM_SAT :
          sel_pair_sum_s8[ET_W-1:0];
      for (k = 0; k < ET_W; k = k + 1) sel_pair_plane_s8[k*NI+entry] = sel_pair_et_s8[entry*ET_W+k];
    end
  end

  // Source kinds and slot fields of the crossing's bank
  always @* begin
    sel_ecal_s8 = ~cfg_source_kind_i[sel_bank_s1*NS+:NS];
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      sel_pion_min_et_s8[slot*ET_W+:ET_W] =
          cfg_sel_slot_i[sel_bank_s1*BANK_W+slot*EPC_SEL_SLOT_W+EPC_SEL_MIN_LSB+:ET_W];
      sel_pion_write_s8[slot] = sel_pair_write_s8 &&
          cfg_sel_slot_i[sel_bank_s1*BANK_W+slot*EPC_SEL_SLOT_W+EPC_SEL_TYPE_LSB+:EPC_SEL_TYPE_W] ==
          EPC_PT_PI0;
    end
  end

  // MIN_ET compare per slot
  always @* begin
    for (src = 0; src < NS; src = src + 1)
    for (blk = 0; blk < EPC_NUM_BLOCKS; blk = blk + 1) begin
      entry = src * EPC_NUM_BLOCKS + blk;
      for (slot = 0; slot < SLOTS; slot = slot + 1)
      sel_pion_eligible_s8[slot*NI+entry] = sel_block_tag_s8[entry*TAG_W] && sel_ecal_s8[src] &&
          sel_pair_et_s8[entry*ET_W+:ET_W] > sel_pion_min_et_s8[slot*ET_W+:ET_W];
    end
  end

  // --------------------------------------------------------------------------
  // Capture and snapshot writes
  // --------------------------------------------------------------------------
  // A neutral-pion slot gets no column from the type check, which never gives
  // type 3, and takes its whole eligibility plane in cycle 8.
  reg [SLOTS*NI-1:0] sel_pion_mask_s8;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1)
    sel_pion_mask_s8[slot*NI+:NI] = {NI{sel_pion_write_s8[slot]}};
  end

  always @(posedge clk) begin
    if (sel_valid_s1) begin
      sel_cap_et_q <= (sel_cap_et_q & ~{ET_W{sel_block_mask_s1}}) |
          (sel_spread_s1[0+:ET_W*NI] & {ET_W{sel_block_mask_s1}});
      sel_cap_addr_q <= (sel_cap_addr_q & ~{ADDR_W{sel_block_mask_s1}}) |
          (sel_spread_s1[ET_W*NI+:ADDR_W*NI] & {ADDR_W{sel_block_mask_s1}});
      sel_cap_eligible_q <= (sel_cap_eligible_q & ~{SLOTS{sel_block_mask_s1}} & ~sel_pion_mask_s8) |
          (sel_spread_s1[(ET_W+ADDR_W)*NI+:SLOTS*NI] & {SLOTS{sel_block_mask_s1}}) |
          (sel_pion_eligible_s8 & sel_pion_mask_s8);
      sel_cap_pos_q <= (sel_cap_pos_q & ~{POS_W{sel_block_mask_s1}}) |
          (sel_spread_s1[POS_PLANE*NI+:POS_W*NI] & {POS_W{sel_block_mask_s1}});
    end

    if (sel_pair_write_s8) sel_cap_pair_q <= sel_pair_plane_s8;

    if (sel_age_q[CYC_SNAP-1]) begin
      sel_snap_et_q   <= sel_cap_et_q;
      sel_snap_addr_q <= sel_cap_addr_q;
      sel_snap_pos_q  <= sel_cap_pos_q;
      sel_snap_pair_q <= sel_cap_pair_q;
    end
  end

  // The search stage of bit k runs in cycle CYC_SEARCH + 9 - k and reads the
  // capture while it is still valid, the snapshot after that.
  reg [ET_W*NI-1:0] sel_search_et;
  reg [ET_W*NI-1:0] sel_search_pair;

  always @* begin
    for (k = 0; k < ET_W; k = k + 1) begin
      if (CYC_SEARCH + ET_W - 1 - k <= CYC_SNAP) begin
        sel_search_et[k*NI+:NI]   = sel_cap_et_q[k*NI+:NI];
        sel_search_pair[k*NI+:NI] = sel_cap_pair_q[k*NI+:NI];
      end else begin
        sel_search_et[k*NI+:NI]   = sel_snap_et_q[k*NI+:NI];
        sel_search_pair[k*NI+:NI] = sel_snap_pair_q[k*NI+:NI];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Type slots
  // --------------------------------------------------------------------------
  wire [  SLOTS*WORDS*ET_W-1:0] sel_et_s22;
  wire [ SLOTS*WORDS*IDX_W-1:0] sel_index_s22;
  wire [SLOTS*WORDS*ADDR_W-1:0] sel_addr_s22;
  wire [ SLOTS*WORDS*POS_W-1:0] sel_pos_s22;

  genvar slot_num;
  generate
    for (slot_num = 0; slot_num < SLOTS; slot_num = slot_num + 1) begin : g_slot
      localparam integer COUNT_BIT = slot_num * EPC_SEL_SLOT_W + EPC_SEL_COUNT_LSB;
      localparam integer TYPE_BIT = slot_num * EPC_SEL_SLOT_W + EPC_SEL_TYPE_LSB;

      // planes by slot type
      wire sel_pion_s9 = cfg_sel_slot_i[sel_bank_s9*BANK_W+TYPE_BIT+:EPC_SEL_TYPE_W] == EPC_PT_PI0;
      wire sel_pion_s19 = cfg_sel_slot_i[sel_bank_s19*BANK_W+TYPE_BIT+:EPC_SEL_TYPE_W] == EPC_PT_PI0;
      wire [ET_W*NI-1:0] sel_slot_search_et = sel_pion_s9 ? sel_search_pair : sel_search_et;
      wire [ET_W*NI-1:0] sel_slot_select_et = sel_pion_s19 ? sel_snap_pair_q : sel_snap_et_q;

      epc_topn_slot #(
          .WIDTH(NI)
      ) u_slot (
          .clk           (clk),
          .eligible_i    (sel_cap_eligible_q[slot_num*NI+:NI]),
          .search_et_i   (sel_slot_search_et),
          .search_count_i(cfg_sel_slot_i[sel_bank_s9*BANK_W+COUNT_BIT+:EPC_SEL_COUNT_W]),
          .select_count_i(cfg_sel_slot_i[sel_bank_s19*BANK_W+COUNT_BIT+:EPC_SEL_COUNT_W]),
          .select_et_i   (sel_slot_select_et),
          .select_addr_i (sel_snap_addr_q),
          .select_pos_i  (sel_snap_pos_q),
          .et_o          (sel_et_s22[slot_num*WORDS*ET_W+:WORDS*ET_W]),
          .index_o       (sel_index_s22[slot_num*WORDS*IDX_W+:WORDS*IDX_W]),
          .addr_o        (sel_addr_s22[slot_num*WORDS*ADDR_W+:WORDS*ADDR_W]),
          .pos_o         (sel_pos_s22[slot_num*WORDS*POS_W+:WORDS*POS_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Candidate words
  // --------------------------------------------------------------------------
  // Slot s fills result words 4s to 4s + 3 and the offsets of slot s fill
  // word 12 + s, one byte per candidate word. A word left empty extracts
  // nothing, so its offset byte is already zero.
  localparam integer CAND_W = SLOTS * WORDS * EPC_WORD_W;
  localparam integer OFS_W = SLOTS * WORDS * POS_W;
  localparam integer RES_W = CAND_W + OFS_W;

  reg [EPC_SEL_TYPE_W-1:0] sel_slot_type_s22;
  reg [          ET_W-1:0] sel_word_et_s22;
  reg [         RES_W-1:0] sel_result_s22;
  reg [         RES_W-1:0] sel_result_q;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      sel_slot_type_s22 =
          cfg_sel_slot_i[sel_bank_s19*BANK_W+slot*EPC_SEL_SLOT_W+EPC_SEL_TYPE_LSB+:EPC_SEL_TYPE_W];
      for (word = 0; word < WORDS; word = word + 1) begin
        sel_word_et_s22 = sel_et_s22[(slot*WORDS+word)*ET_W+:ET_W];
        if (sel_word_et_s22 == {ET_W{1'b0}})
          sel_result_s22[(slot*WORDS+word)*EPC_WORD_W+:EPC_WORD_W] = {EPC_WORD_W{1'b0}};
        else
          sel_result_s22[(slot*WORDS+word)*EPC_WORD_W+:EPC_WORD_W] = {
            sel_word_et_s22,
            sel_slot_type_s22,
            sel_index_s22[(slot*WORDS+word)*IDX_W+:IDX_W],
            sel_addr_s22[(slot*WORDS+word)*ADDR_W+:ADDR_W],
            sel_cand_bx_s22
          };
      end
    end
    sel_result_s22[CAND_W+:OFS_W] = sel_pos_s22;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_result_q <= {RES_W{1'b0}};
    else if (sel_age_q[CYC_RESULT-1]) sel_result_q <= sel_result_s22;
  end

  localparam integer HALF_W = WORDS * EPC_WORD_W;

  assign sel_cand_payload_o = sel_result_q[0+:2*HALF_W];
  assign sel_max_payload_o = {
    {EPC_WORD_W{1'b0}}, sel_result_q[CAND_W+:OFS_W], sel_result_q[2*HALF_W+:HALF_W]
  };

endmodule
