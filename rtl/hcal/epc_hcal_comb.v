// ============================================================================
// epc_hcal_comb.v : HCAL combiner, adds matching ECAL energy
// ============================================================================

module epc_hcal_comb (
    input  wire          clk,
    input  wire          rst_n,
    // main release stream, logical lanes 18 to 21
    input  wire          aln_main_valid_i,
    input  wire [   2:0] aln_main_idx_i,
    input  wire [ 127:0] aln_main_data_i,
    input  wire [  11:0] aln_main_bx_i,
    // HCAL block pairs
    input  wire          mxf_valid_i,
    input  wire [   1:0] mxf_pair_i,
    input  wire [  19:0] mxf_et_i,
    input  wire [  11:0] mxf_addr_i,
    input  wire [  11:0] mxf_bx_i,
    input  wire          mxf_bank_i,
    // configuration, both banks
    input  wire [   3:0] cfg_chip_mode_i,
    input  wire [1535:0] cfg_route_i,
    // crossing result of the particle ID unit
    // The result strobe and BX are compared with the combined crossing by the
    // bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire          pid_valid_i,
    input  wire [  11:0] pid_bx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 255:0] pid_max_payload_i,
    input  wire          pid_bank_i,
    input  wire          pid_degraded_i,
    output wire [ 255:0] hcb_max_payload_o,
    output wire          hcb_degraded_o,
    // parity report
    output reg           hcb_parity_err_o,
    output reg  [   1:0] hcb_parity_slot_o,
    output reg           hcb_parity_bank_o,
    output reg  [   6:0] hcb_parity_row_o,
    // APB window
    input  wire          cfg_ext_req_i,
    input  wire          cfg_ext_write_i,
    input  wire [  13:0] cfg_ext_addr_i,
    input  wire          cfg_ext_bank_i,
    input  wire [  31:0] cfg_ext_wdata_i,
    input  wire [   3:0] cfg_ext_strb_i,
    input  wire          cfg_ext_wr_allow_i,
    input  wire          cfg_ext_parity_inject_i,
    output wire          hcb_ext_ready_o,
    output wire [  31:0] hcb_ext_rdata_o
);

  `include "epc_defs.vh"

  localparam integer SLOTS = EPC_HC_SLOTS;
  localparam integer LANES = EPC_NUM_ECALMAX;
  localparam integer MAXIMA = EPC_HC_ECAL_MAXIMA;
  localparam integer ECAL_W = EPC_SUM_W + EPC_ADDR_W;
  localparam integer INDEX_W = 5;
  localparam integer ROUTE_W = EPC_HC_ROUTE_W;
  localparam integer ROUTE_WORD_W = EPC_HC_ROUTE_WORD_W;
  localparam integer ROUTE_VALID_BIT = ROUTE_W - 1;
  localparam integer ROW_W = EPC_HLUT_ADDR_W - 1;
  localparam integer BIT_W = EPC_ADDR_W - 1;
  localparam integer DW = EPC_HLUT_DATA_W;
  localparam integer RW = EPC_HLUT_W;
  localparam integer HALF_W = DW / 2;
  localparam integer PAIR_BLOCKS = 2;
  localparam integer SUM_W = EPC_SUM_W + 1;
  localparam [2:0] LAST_IDX = 3'd7;
  localparam [2:0] LAST_BLOCK = 3'd7;
  localparam integer STAGED_BLOCKS = EPC_NUM_BLOCKS - 1;
  localparam integer STAGED = LANES * STAGED_BLOCKS;
  // block 0 is in stage h6 five cycles after its pair leaves the maximum finder
  localparam integer PARITY_DEPTH = EPC_RES_OFS - (EPC_MXF_PAIR0_OFS + 5);

  integer                     lane;
  integer                     blk;
  integer                     slot;
  integer                     word;

  // --------------------------------------------------------------------------
  // ECAL maxima of the last two crossings
  // --------------------------------------------------------------------------
  // The next crossing's words arrive while this crossing's blocks are still
  // being looked up. Each complete set therefore moves into one of two
  // entries with its last word, and a block pair picks the entry holding its
  // own BX ID. This leaves ten cycles of margin if the cluster path deepens.
  // After a restart both entries can hold the same BX ID, so the pair takes
  // the newer entry when its BX ID matches, which is the one its own stream
  // loaded.
  reg     [STAGED*ECAL_W-1:0] hcb_ecal_stage_q;
  reg     [MAXIMA*ECAL_W-1:0] hcb_ecal_next;
  reg     [MAXIMA*ECAL_W-1:0] hcb_ecal0_q;
  reg     [MAXIMA*ECAL_W-1:0] hcb_ecal1_q;
  reg     [     EPC_BX_W-1:0] hcb_ecal0_bx_q;
  reg     [     EPC_BX_W-1:0] hcb_ecal1_bx_q;
  reg                         hcb_ecal_entry_q;
  wire                        hcb_ecal_last = aln_main_valid_i && aln_main_idx_i == LAST_IDX;
  wire    [             31:0] hcb_word_idx = {29'd0, aln_main_idx_i};
  wire    [     EPC_BX_W-1:0] hcb_ecal_newer_bx;

  assign hcb_ecal_newer_bx = hcb_ecal_entry_q ? hcb_ecal0_bx_q : hcb_ecal1_bx_q;

  // ECAL maximum 8 * lane + block keeps ET and address only
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (blk = 0; blk < STAGED_BLOCKS; blk = blk + 1) begin
        hcb_ecal_next[(lane*EPC_NUM_BLOCKS+blk)*ECAL_W+:ECAL_W] =
            hcb_ecal_stage_q[(lane*STAGED_BLOCKS+blk)*ECAL_W+:ECAL_W];
      end
      hcb_ecal_next[(lane*EPC_NUM_BLOCKS+STAGED_BLOCKS)*ECAL_W+:ECAL_W] =
          aln_main_data_i[lane*EPC_WORD_W+:ECAL_W];
    end
  end

  always @(posedge clk) begin
    if (aln_main_valid_i && aln_main_idx_i != LAST_IDX) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        hcb_ecal_stage_q[(lane*STAGED_BLOCKS+hcb_word_idx)*ECAL_W+:ECAL_W] <=
            aln_main_data_i[lane*EPC_WORD_W+:ECAL_W];
      end
    end
    if (hcb_ecal_last && !hcb_ecal_entry_q) hcb_ecal0_q <= hcb_ecal_next;
    if (hcb_ecal_last && hcb_ecal_entry_q) hcb_ecal1_q <= hcb_ecal_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_ecal_entry_q <= 1'b0;
      hcb_ecal0_bx_q   <= {EPC_BX_W{1'b0}};
      hcb_ecal1_bx_q   <= {EPC_BX_W{1'b0}};
    end else if (hcb_ecal_last) begin
      hcb_ecal_entry_q <= ~hcb_ecal_entry_q;
      if (hcb_ecal_entry_q) hcb_ecal1_bx_q <= aln_main_bx_i;
      else hcb_ecal0_bx_q <= aln_main_bx_i;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: block pair and its routing words
  // --------------------------------------------------------------------------
  reg [PAIR_BLOCKS*ROUTE_WORD_W-1:0] hcb_route_s0;
  reg [4:0] hcb_route_word_s0;

  wire hcb_bank_s0 = mxf_bank_i;
  wire hcb_hcal_s0 = cfg_chip_mode_i[hcb_bank_s0*2+:2] == EPC_MODE_HCAL;

  // word 4B + Q, quadrant {row[2], column[2]}
  always @(*) begin
    for (blk = 0; blk < PAIR_BLOCKS; blk = blk + 1) begin
      hcb_route_word_s0 = {
        mxf_pair_i, blk[0], mxf_addr_i[blk*EPC_ADDR_W+5], mxf_addr_i[blk*EPC_ADDR_W+2]
      };
      hcb_route_s0[blk*ROUTE_WORD_W+:ROUTE_WORD_W] =
          cfg_route_i[{hcb_bank_s0, hcb_route_word_s0}*ROUTE_WORD_W+:ROUTE_WORD_W];
    end
  end

  reg                                hcb_valid_h1;
  reg                                hcb_second_h1;
  reg [                         1:0] hcb_pair_h1;
  reg [   PAIR_BLOCKS*EPC_SUM_W-1:0] hcb_et_h1;
  reg [  PAIR_BLOCKS*EPC_ADDR_W-1:0] hcb_addr_h1;
  reg [PAIR_BLOCKS*ROUTE_WORD_W-1:0] hcb_route_h1;
  reg                                hcb_hcal_h1;
  reg [                EPC_BX_W-1:0] hcb_bx_h1;
  reg                                hcb_bank_h1;
  reg                                hcb_ecal_entry_h1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_valid_h1  <= 1'b0;
      hcb_second_h1 <= 1'b0;
      hcb_pair_h1   <= 2'd0;
      hcb_hcal_h1   <= 1'b0;
    end else begin
      hcb_valid_h1  <= mxf_valid_i;
      hcb_second_h1 <= hcb_valid_h1;
      if (mxf_valid_i) begin
        hcb_pair_h1 <= mxf_pair_i;
        hcb_hcal_h1 <= hcb_hcal_s0;
      end
    end
  end

  always @(posedge clk) begin
    if (mxf_valid_i) begin
      hcb_et_h1         <= mxf_et_i;
      hcb_addr_h1       <= mxf_addr_i;
      hcb_route_h1      <= hcb_route_s0;
      hcb_bx_h1         <= mxf_bx_i;
      hcb_bank_h1       <= hcb_bank_s0;
      hcb_ecal_entry_h1 <= hcb_ecal_entry_q ^ (mxf_bx_i == hcb_ecal_newer_bx);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: one block per cycle, ECAL maxima of its four slots
  // --------------------------------------------------------------------------
  // The even block goes in the cycle after the pair arrives and the odd block
  // in the next. A pair that follows at once after a stream cut wins.
  wire                       hcb_take_h2 = hcb_valid_h1 | hcb_second_h1;
  wire                       hcb_odd_h2 = ~hcb_valid_h1;
  wire [      EPC_SUM_W-1:0] hcb_het_h2 = hcb_et_h1[hcb_odd_h2*EPC_SUM_W+:EPC_SUM_W];
  wire [     EPC_ADDR_W-1:0] hcb_haddr_h2 = hcb_addr_h1[hcb_odd_h2*EPC_ADDR_W+:EPC_ADDR_W];
  wire [   ROUTE_WORD_W-1:0] hcb_route_h2 = hcb_route_h1[hcb_odd_h2*ROUTE_WORD_W+:ROUTE_WORD_W];

  reg  [        ROUTE_W-1:0] hcb_entry_h2;
  reg  [         ECAL_W-1:0] hcb_ecal_h2;
  wire [  MAXIMA*ECAL_W-1:0] hcb_ecal_set_h2 = hcb_ecal_entry_h1 ? hcb_ecal1_q : hcb_ecal0_q;
  reg  [          SLOTS-1:0] hcb_lookup_h2;
  reg  [    SLOTS*ROW_W-1:0] hcb_row_h2;
  reg  [    SLOTS*BIT_W-1:0] hcb_bit_h2;
  reg  [SLOTS*EPC_SUM_W-1:0] hcb_eet_h2;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hcb_entry_h2 = hcb_route_h2[slot*ROUTE_W+:ROUTE_W];
      hcb_ecal_h2 = hcb_ecal_set_h2[hcb_entry_h2[INDEX_W-1:0]*ECAL_W+:ECAL_W];
      hcb_lookup_h2[slot] = hcb_hcal_h1 && hcb_entry_h2[ROUTE_VALID_BIT] &&
          hcb_het_h2 != {EPC_SUM_W{1'b0}} && hcb_ecal_h2[EPC_SUM_W-1:0] != {EPC_SUM_W{1'b0}};
      hcb_row_h2[slot*ROW_W+:ROW_W] = {hcb_haddr_h2, hcb_ecal_h2[ECAL_W-1]};
      hcb_bit_h2[slot*BIT_W+:BIT_W] = hcb_ecal_h2[EPC_SUM_W+:BIT_W];
      hcb_eet_h2[slot*EPC_SUM_W+:EPC_SUM_W] = hcb_ecal_h2[EPC_SUM_W-1:0];
    end
  end

  reg                       hcb_valid_h3;
  reg [                2:0] hcb_block_h3;
  reg [          SLOTS-1:0] hcb_lookup_h3;
  reg [    SLOTS*ROW_W-1:0] hcb_row_h3;
  reg [    SLOTS*BIT_W-1:0] hcb_bit_h3;
  reg [SLOTS*EPC_SUM_W-1:0] hcb_eet_h3;
  reg [      EPC_SUM_W-1:0] hcb_het_h3;
  reg [     EPC_ADDR_W-1:0] hcb_haddr_h3;
  reg [       EPC_BX_W-1:0] hcb_bx_h3;
  reg                       hcb_bank_h3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_valid_h3  <= 1'b0;
      hcb_block_h3  <= 3'd0;
      hcb_lookup_h3 <= {SLOTS{1'b0}};
    end else begin
      hcb_valid_h3  <= hcb_take_h2;
      hcb_lookup_h3 <= hcb_take_h2 ? hcb_lookup_h2 : {SLOTS{1'b0}};
      if (hcb_take_h2) hcb_block_h3 <= {hcb_pair_h1, hcb_odd_h2};
    end
  end

  always @(posedge clk) begin
    if (hcb_take_h2) begin
      hcb_row_h3   <= hcb_row_h2;
      hcb_bit_h3   <= hcb_bit_h2;
      hcb_eet_h3   <= hcb_eet_h2;
      hcb_het_h3   <= hcb_het_h2;
      hcb_haddr_h3 <= hcb_haddr_h2;
      hcb_bx_h3    <= hcb_bx_h1;
      hcb_bank_h3  <= hcb_bank_h1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: LUT rows in the crossing's bank
  // --------------------------------------------------------------------------
  reg  [SLOTS*EPC_HLUT_ADDR_W-1:0] hcb_lookup_addr_h3;
  wire [             SLOTS*RW-1:0] hcb_lut_data_h4;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hcb_lookup_addr_h3[slot*EPC_HLUT_ADDR_W+:EPC_HLUT_ADDR_W] = {
        hcb_bank_h3, hcb_row_h3[slot*ROW_W+:ROW_W]
      };
    end
  end

  epc_hcal_lut u_lut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hcb_lookup_h3          (hcb_lookup_h3),
      .hcb_lookup_addr_h3     (hcb_lookup_addr_h3),
      .hcb_lut_data_h4        (hcb_lut_data_h4),
      .cfg_ext_req_i          (cfg_ext_req_i),
      .cfg_ext_write_i        (cfg_ext_write_i),
      .cfg_ext_addr_i         (cfg_ext_addr_i),
      .cfg_ext_bank_i         (cfg_ext_bank_i),
      .cfg_ext_wdata_i        (cfg_ext_wdata_i),
      .cfg_ext_strb_i         (cfg_ext_strb_i),
      .cfg_ext_wr_allow_i     (cfg_ext_wr_allow_i),
      .cfg_ext_parity_inject_i(cfg_ext_parity_inject_i),
      .hcb_ext_ready_o        (hcb_ext_ready_o),
      .hcb_ext_rdata_o        (hcb_ext_rdata_o)
  );

  reg                       hcb_valid_h4;
  reg [                2:0] hcb_block_h4;
  reg [          SLOTS-1:0] hcb_lookup_h4;
  reg [    SLOTS*ROW_W-1:0] hcb_row_h4;
  reg [    SLOTS*BIT_W-1:0] hcb_bit_h4;
  reg [SLOTS*EPC_SUM_W-1:0] hcb_eet_h4;
  reg [      EPC_SUM_W-1:0] hcb_het_h4;
  reg [     EPC_ADDR_W-1:0] hcb_haddr_h4;
  reg [       EPC_BX_W-1:0] hcb_bx_h4;
  reg                       hcb_bank_h4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_valid_h4  <= 1'b0;
      hcb_block_h4  <= 3'd0;
      hcb_lookup_h4 <= {SLOTS{1'b0}};
    end else begin
      hcb_valid_h4  <= hcb_valid_h3;
      hcb_lookup_h4 <= hcb_lookup_h3;
      if (hcb_valid_h3) hcb_block_h4 <= hcb_block_h3;
    end
  end

  always @(posedge clk) begin
    if (hcb_valid_h3) begin
      hcb_row_h4   <= hcb_row_h3;
      hcb_bit_h4   <= hcb_bit_h3;
      hcb_eet_h4   <= hcb_eet_h3;
      hcb_het_h4   <= hcb_het_h3;
      hcb_haddr_h4 <= hcb_haddr_h3;
      hcb_bx_h4    <= hcb_bx_h3;
      hcb_bank_h4  <= hcb_bank_h3;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: parity and match bit
  // --------------------------------------------------------------------------
  reg [             RW-1:0] hcb_data_h4;
  reg [          SLOTS-1:0] hcb_par_err_h4;
  reg [          SLOTS-1:0] hcb_hit_h4;
  reg [SLOTS*EPC_SUM_W-1:0] hcb_match_et_h4;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hcb_data_h4 = hcb_lut_data_h4[slot*RW+:RW];
      hcb_par_err_h4[slot] = hcb_lookup_h4[slot] &&
          ((^hcb_data_h4[0+:HALF_W]) != hcb_data_h4[DW] ||
           (^hcb_data_h4[HALF_W+:HALF_W]) != hcb_data_h4[DW+1]);
      hcb_hit_h4[slot] = hcb_lookup_h4[slot] && !hcb_par_err_h4[slot] &&
          hcb_data_h4[{1'b0, hcb_bit_h4[slot*BIT_W+:BIT_W]}];
      hcb_match_et_h4[slot*EPC_SUM_W+:EPC_SUM_W] =
          hcb_hit_h4[slot] ? hcb_eet_h4[slot*EPC_SUM_W+:EPC_SUM_W] : {EPC_SUM_W{1'b0}};
    end
  end

  reg                       hcb_valid_h5;
  reg [                2:0] hcb_block_h5;
  reg [          SLOTS-1:0] hcb_par_err_h5;
  reg [SLOTS*EPC_SUM_W-1:0] hcb_match_et_h5;
  reg [    SLOTS*ROW_W-1:0] hcb_row_h5;
  reg [      EPC_SUM_W-1:0] hcb_het_h5;
  reg [     EPC_ADDR_W-1:0] hcb_haddr_h5;
  reg [       EPC_BX_W-1:0] hcb_bx_h5;
  reg                       hcb_bank_h5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_valid_h5   <= 1'b0;
      hcb_block_h5   <= 3'd0;
      hcb_par_err_h5 <= {SLOTS{1'b0}};
    end else begin
      hcb_valid_h5   <= hcb_valid_h4;
      hcb_par_err_h5 <= hcb_valid_h4 ? hcb_par_err_h4 : {SLOTS{1'b0}};
      if (hcb_valid_h4) hcb_block_h5 <= hcb_block_h4;
    end
  end

  always @(posedge clk) begin
    if (hcb_valid_h4) begin
      hcb_match_et_h5 <= hcb_match_et_h4;
      hcb_row_h5      <= hcb_row_h4;
      hcb_het_h5      <= hcb_het_h4;
      hcb_haddr_h5    <= hcb_haddr_h4;
      hcb_bx_h5       <= hcb_bx_h4;
      hcb_bank_h5     <= hcb_bank_h4;
    end
  end

  // --------------------------------------------------------------------------
  // Parity report, lowest slot first
  // --------------------------------------------------------------------------
  reg [1:0] hcb_par_slot_h5;

  always @(*) begin
    hcb_par_slot_h5 = 2'd0;
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (hcb_par_err_h5[slot]) hcb_par_slot_h5 = slot[1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_parity_err_o  <= 1'b0;
      hcb_parity_slot_o <= 2'd0;
      hcb_parity_bank_o <= 1'b0;
      hcb_parity_row_o  <= {ROW_W{1'b0}};
    end else begin
      hcb_parity_err_o <= |hcb_par_err_h5;
      if (|hcb_par_err_h5) begin
        hcb_parity_slot_o <= hcb_par_slot_h5;
        hcb_parity_bank_o <= hcb_bank_h5;
        hcb_parity_row_o  <= hcb_row_h5[hcb_par_slot_h5*ROW_W+:ROW_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: highest matching ECAL ET
  // --------------------------------------------------------------------------
  wire [ EPC_SUM_W-1:0] hcb_et0_h5 = hcb_match_et_h5[0*EPC_SUM_W+:EPC_SUM_W];
  wire [ EPC_SUM_W-1:0] hcb_et1_h5 = hcb_match_et_h5[1*EPC_SUM_W+:EPC_SUM_W];
  wire [ EPC_SUM_W-1:0] hcb_et2_h5 = hcb_match_et_h5[2*EPC_SUM_W+:EPC_SUM_W];
  wire [ EPC_SUM_W-1:0] hcb_et3_h5 = hcb_match_et_h5[3*EPC_SUM_W+:EPC_SUM_W];
  wire [ EPC_SUM_W-1:0] hcb_low_h5 = hcb_et1_h5 > hcb_et0_h5 ? hcb_et1_h5 : hcb_et0_h5;
  wire [ EPC_SUM_W-1:0] hcb_high_h5 = hcb_et3_h5 > hcb_et2_h5 ? hcb_et3_h5 : hcb_et2_h5;
  wire [ EPC_SUM_W-1:0] hcb_best_h5 = hcb_high_h5 > hcb_low_h5 ? hcb_high_h5 : hcb_low_h5;

  reg                   hcb_valid_h6;
  reg  [           2:0] hcb_block_h6;
  reg                   hcb_par_err_h6;
  reg  [ EPC_SUM_W-1:0] hcb_best_h6;
  reg  [ EPC_SUM_W-1:0] hcb_het_h6;
  reg  [EPC_ADDR_W-1:0] hcb_haddr_h6;
  reg  [  EPC_BX_W-1:0] hcb_bx_h6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_valid_h6   <= 1'b0;
      hcb_block_h6   <= 3'd0;
      hcb_par_err_h6 <= 1'b0;
    end else begin
      hcb_valid_h6 <= hcb_valid_h5;
      if (hcb_valid_h5) begin
        hcb_block_h6   <= hcb_block_h5;
        hcb_par_err_h6 <= |hcb_par_err_h5;
      end
    end
  end

  always @(posedge clk) begin
    if (hcb_valid_h5) begin
      hcb_best_h6  <= hcb_best_h5;
      hcb_het_h6   <= hcb_het_h5;
      hcb_haddr_h6 <= hcb_haddr_h5;
      hcb_bx_h6    <= hcb_bx_h5;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: combined ET and crossing assembly
  // --------------------------------------------------------------------------
  wire [SUM_W-1:0] hcb_sum_h6 = {1'b0, hcb_het_h6} + {1'b0, hcb_best_h6};
  wire hcb_added_h6 = hcb_best_h6 != {EPC_SUM_W{1'b0}};
  wire [EPC_SUM_W-1:0] hcb_comb_et_h6 = hcb_sum_h6[EPC_SUM_W] ? EPC_SUM_SAT :
      hcb_sum_h6[EPC_SUM_W-1:0];

  reg [EPC_NUM_BLOCKS*EPC_MAX_WORD_W-1:0] hcb_work_q;
  reg [EPC_NUM_BLOCKS*EPC_MAX_WORD_W-1:0] hcb_work_next_h6;
  wire hcb_last_h6 = hcb_valid_h6 && hcb_block_h6 == LAST_BLOCK;

  always @(*) begin
    hcb_work_next_h6 = hcb_work_q;
    hcb_work_next_h6[hcb_block_h6*EPC_MAX_WORD_W+:EPC_MAX_WORD_W] = {
      1'b0, hcb_added_h6, hcb_haddr_h6, hcb_comb_et_h6
    };
  end

  always @(posedge clk) begin
    if (hcb_valid_h6) hcb_work_q <= hcb_work_next_h6;
  end

  reg [EPC_NUM_BLOCKS*EPC_MAX_WORD_W-1:0] hcb_done_q;
  // The crossing BX is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [                     EPC_BX_W-1:0] hcb_done_bx_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hcb_done_q    <= {EPC_NUM_BLOCKS * EPC_MAX_WORD_W{1'b0}};
      hcb_done_bx_q <= {EPC_BX_W{1'b0}};
    end else if (hcb_last_h6) begin
      hcb_done_q    <= hcb_work_next_h6;
      hcb_done_bx_q <= hcb_bx_h6;
    end
  end

  // --------------------------------------------------------------------------
  // Parity flag of each crossing
  // --------------------------------------------------------------------------
  // A crossing cut by a timeline restart can lose its last blocks, and the
  // next crossing's last block can then replace the completed register before
  // this crossing's strobe. Its parity flag therefore shifts down a chain of
  // its own, one entry per cycle from block 0 on, and block b ORs its errors
  // into entry b, which is where the flag of its crossing is in that cycle.
  reg [PARITY_DEPTH-1:0] hcb_parity_q;
  reg [PARITY_DEPTH-1:0] hcb_parity_next;

  always @(*) begin
    hcb_parity_next = {hcb_parity_q[PARITY_DEPTH-2:0], 1'b0};
    if (hcb_valid_h6 && hcb_par_err_h6) hcb_parity_next[{1'b0, hcb_block_h6}] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hcb_parity_q <= {PARITY_DEPTH{1'b0}};
    else hcb_parity_q <= hcb_parity_next;
  end

  // --------------------------------------------------------------------------
  // Maxima words at the result strobe
  // --------------------------------------------------------------------------
  // The combined crossing holds from its last block until the next crossing's
  // last block, which spans the result strobe of the particle ID unit. Only
  // bits 17:0 are replaced, so the HCAL cluster's offsets pass through.
  wire hcb_hcal_out = cfg_chip_mode_i[pid_bank_i*2+:2] == EPC_MODE_HCAL;

  reg [EPC_PAYLOAD_WORDS*EPC_WORD_W-1:0] hcb_payload;

  always @(*) begin
    for (word = 0; word < EPC_NUM_BLOCKS; word = word + 1) begin
      if (hcb_hcal_out) begin
        hcb_payload[word*EPC_WORD_W+:EPC_WORD_W] = {
          pid_max_payload_i[word*EPC_WORD_W+EPC_MAX_WORD_W+:EPC_WORD_W-EPC_MAX_WORD_W],
          hcb_done_q[word*EPC_MAX_WORD_W+:EPC_MAX_WORD_W]
        };
      end else begin
        hcb_payload[word*EPC_WORD_W+:EPC_WORD_W] = pid_max_payload_i[word*EPC_WORD_W+:EPC_WORD_W];
      end
    end
  end

  assign hcb_max_payload_o = hcb_payload;
  assign hcb_degraded_o = pid_degraded_i | (hcb_hcal_out & hcb_parity_q[PARITY_DEPTH-1]);

endmodule
