// ============================================================================
// epc_defs.vh : shared widths, frame fields and timing
// ============================================================================

// ---------------------------------------------------------------------------
// Lanes and words
// ---------------------------------------------------------------------------
localparam integer EPC_NUM_LANES      = 24;
localparam integer EPC_LANE_IDX_W     = 5;
localparam integer EPC_WORD_W         = 32;
localparam integer EPC_FRAME_WORDS    = 10;
localparam integer EPC_PAYLOAD_WORDS  = 8;
localparam integer EPC_WORD_IDX_W     = 3;
localparam integer EPC_NUM_OUT_LANES  = 4;

// output lane order on out_data_o
localparam integer EPC_OUT_MAXIMA     = 0;
localparam integer EPC_OUT_HALO_DOWN  = 1;
localparam integer EPC_OUT_HALO_LEFT  = 2;
localparam integer EPC_OUT_CAND       = 3;

// ---------------------------------------------------------------------------
// Crossing timeline
// ---------------------------------------------------------------------------
localparam integer EPC_PHASES         = 10;
localparam integer EPC_PHASE_W        = 4;
localparam integer EPC_BX_W           = 12;
localparam integer EPC_SEQ_W          = 5;
localparam integer EPC_SLOTS          = 32;
localparam integer EPC_DELAY_W        = 5;
localparam integer EPC_ORBIT_MIN      = 64;
localparam integer EPC_BCR_DISTURB    = 32;

// ---------------------------------------------------------------------------
// Frame header
// ---------------------------------------------------------------------------
localparam integer EPC_HDR_MARKER_LSB = 25;
localparam integer EPC_HDR_MARKER_W   = 7;
localparam integer EPC_HDR_BX_LSB     = 13;
localparam integer EPC_HDR_LANE_LSB   = 8;
localparam integer EPC_HDR_TYPE_LSB   = 5;
localparam integer EPC_HDR_TYPE_W     = 3;
localparam integer EPC_HDR_DEGR_BIT   = 4;
localparam integer EPC_HDR_EPOCH_LSB  = 0;
localparam integer EPC_EPOCH_W        = 4;
localparam [6:0]   EPC_MARKER         = 7'h59;

// frame types
localparam [2:0]   EPC_FT_IDLE        = 3'd0;
localparam [2:0]   EPC_FT_TOWER       = 3'd1;
localparam [2:0]   EPC_FT_HALO_ROW    = 3'd2;
localparam [2:0]   EPC_FT_HALO_COL    = 3'd3;
localparam [2:0]   EPC_FT_PSBP        = 3'd4;
localparam [2:0]   EPC_FT_MAXIMA      = 3'd5;
localparam [2:0]   EPC_FT_CAND        = 3'd6;
localparam [2:0]   EPC_FT_UNERASED    = 3'd7;

// CRC-16, x^16+x^12+x^5+1, MSB first, no reflection, no final xor
localparam [15:0]  EPC_CRC_POLY       = 16'h1021;
localparam [15:0]  EPC_CRC_INIT       = 16'hFFFF;

// ---------------------------------------------------------------------------
// Chip modes and logical lanes
// ---------------------------------------------------------------------------
localparam [1:0]   EPC_MODE_ECAL      = 2'd0;
localparam [1:0]   EPC_MODE_HCAL      = 2'd1;
localparam [1:0]   EPC_MODE_SEL       = 2'd2;

localparam integer EPC_LL_TOWER0      = 0;
localparam integer EPC_LL_HALO_ROW    = 16;
localparam integer EPC_LL_HALO_COL    = 17;
localparam integer EPC_LL_PSBP0       = 18;
localparam integer EPC_NUM_PSBP       = 5;
localparam integer EPC_LL_ECALMAX0    = 18;
localparam integer EPC_NUM_ECALMAX    = 4;
localparam integer EPC_NUM_SOURCES    = 16;

// ---------------------------------------------------------------------------
// Tower image
// ---------------------------------------------------------------------------
localparam integer EPC_COLS           = 16;
localparam integer EPC_ROWS           = 32;
localparam integer EPC_HALO_COLS      = 17;
localparam integer EPC_ET_W           = 8;
localparam [7:0]   EPC_ET_SAT         = 8'd255;
localparam integer EPC_ROWS_PER_WORD  = 4;
localparam integer EPC_PS_COLS        = 19;
localparam integer EPC_PS_ROWS        = 33;
localparam integer EPC_PS_CELLS       = 627;
localparam integer EPC_CANDS_PER_WORD = 64;

// ---------------------------------------------------------------------------
// Clusters and maxima
// ---------------------------------------------------------------------------
localparam integer EPC_SUM_W          = 10;
localparam integer EPC_RAW3_W         = 12;
localparam [9:0]   EPC_SUM_SAT        = 10'd1023;
localparam integer EPC_FRAC_W         = 6;
localparam integer EPC_NUM_BLOCKS     = 8;
localparam integer EPC_BLOCK_DIM      = 8;
localparam integer EPC_ADDR_W         = 6;
localparam integer EPC_FLAG_W         = 2;
localparam integer EPC_QUAD_W         = 2;

// maxima word fields
localparam integer EPC_MAX_ET_LSB     = 0;
localparam integer EPC_MAX_ADDR_LSB   = 10;
localparam integer EPC_MAX_FLAG_LSB   = 16;
localparam integer EPC_MAX_WORD_W     = 18;
localparam integer EPC_MAX_X_LSB      = 18;
localparam integer EPC_MAX_Y_LSB      = 22;
localparam integer EPC_MAX_POS_LSB    = 18;
localparam integer EPC_MAX_POS_W      = 8;
localparam integer EPC_MAX_PI0_LSB    = 26;
localparam integer EPC_MAX_PI0_W      = 4;
localparam integer EPC_MAX_PI0_LEAD   = 26;
localparam integer EPC_MAX_PARTNER_LSB = 27;

// ---------------------------------------------------------------------------
// Position refinement
// ---------------------------------------------------------------------------
// signed column and row ET differences, unsaturated raw sum, signed eighths
localparam integer EPC_COG_DIFF_W     = 11;
localparam integer EPC_COG_RAW_W      = 12;
localparam integer EPC_COG_OFS_W      = 4;
// divider operands: numerator magnitude up to 8 x 765, compared 13 bits wide
localparam integer EPC_COG_NUM_W      = 13;
// block b leaves epc_cog at schedule offset EPC_COG_OUT_OFS + b
localparam integer EPC_COG_OUT_OFS    = 18;

// ---------------------------------------------------------------------------
// Neutral-pion tag
// ---------------------------------------------------------------------------
// tower column 4 bits, row 5 bits, squared distance up to 15^2 + 31^2
localparam integer EPC_PI0_COL_W      = 4;
localparam integer EPC_PI0_ROW_W      = 5;
localparam integer EPC_PI0_DIST_W     = 11;
localparam integer EPC_PI0_PROD_W     = 20;
localparam integer EPC_PI0_MASS_W     = 31;
// tag of a crossing: {tagged, lead block, partner block}
localparam integer EPC_PI0_TAG_W      = 7;
// the tag leaves epc_pi0 at schedule offset EPC_PI0_OUT_OFS
localparam integer EPC_PI0_OUT_OFS    = 25;

// candidate word fields
localparam integer EPC_CAND_ET_LSB    = 22;
localparam integer EPC_CAND_TYPE_LSB  = 20;
localparam integer EPC_CAND_ADDR_LSB  = 7;
localparam integer EPC_CAND_ADDR_W    = 13;
localparam integer EPC_CAND_BX_W      = 7;

// particle types for the selector
localparam [1:0]   EPC_PT_PHOTON      = 2'd0;
localparam [1:0]   EPC_PT_ELECTRON    = 2'd1;
localparam [1:0]   EPC_PT_HADRON      = 2'd2;
localparam [1:0]   EPC_PT_PI0         = 2'd3;

// flag bits
localparam integer EPC_FLAG_PHOTON    = 0;
localparam integer EPC_FLAG_ELECTRON  = 1;

// ---------------------------------------------------------------------------
// Top-n selector
// ---------------------------------------------------------------------------
localparam integer EPC_SEL_SLOTS      = 3;
localparam integer EPC_SEL_INPUTS     = 128;
localparam integer EPC_SEL_IDX_W      = 7;
localparam integer EPC_SEL_COUNT_MAX  = 4;
localparam integer EPC_SEL_COUNT_W    = 3;
localparam integer EPC_SEL_TYPE_W     = 2;
localparam integer EPC_SEL_SLOT_W     = 15;
localparam integer EPC_SEL_CAND_WORDS = 4;
// SEL_SLOT fields inside one slot of cfg_sel_slot: {count, type, min_et}
localparam integer EPC_SEL_MIN_LSB    = 0;
localparam integer EPC_SEL_TYPE_LSB   = 10;
localparam integer EPC_SEL_COUNT_LSB  = 12;
// first input word to the result strobe
localparam integer EPC_SEL_LAT        = 27;

// ---------------------------------------------------------------------------
// HCAL combiner
// ---------------------------------------------------------------------------
localparam integer EPC_HC_SLOTS       = 4;
localparam integer EPC_HC_ECAL_MAXIMA = 32;
localparam integer EPC_HC_ROUTE_W     = 6;
localparam integer EPC_HC_ROUTE_WORD_W = 24;
localparam integer EPC_HLUT_DEPTH     = 256;
localparam integer EPC_HLUT_ADDR_W    = 8;
localparam integer EPC_HLUT_DATA_W    = 32;
localparam integer EPC_HLUT_W         = 34;
localparam integer EPC_HC_FLAG_ADDED  = 0;

// ---------------------------------------------------------------------------
// Spare failover
// ---------------------------------------------------------------------------
localparam integer EPC_NUM_POINTS     = 3;
localparam integer EPC_POINT_MAIN     = 0;
localparam integer EPC_POINT_LEFT     = 1;
localparam integer EPC_POINT_DOWN     = 2;

// ---------------------------------------------------------------------------
// Spy and monitor
// ---------------------------------------------------------------------------
localparam integer EPC_SPY_DEPTH      = 256;
localparam integer EPC_SPY_ADDR_W     = 8;
localparam integer EPC_SPY_IN_RAMS    = 3;
localparam integer EPC_SPY_IN_W       = 256;
localparam integer EPC_SPY_OUT_W      = 128;
localparam integer EPC_MON_CNT_W      = 32;

// ---------------------------------------------------------------------------
// Delay buffers
// ---------------------------------------------------------------------------
localparam integer EPC_BUF_DEPTH      = 128;
localparam integer EPC_BUF_ADDR_W     = 7;
localparam integer EPC_BUF_W          = 64;
localparam integer EPC_TAG_DEPTH      = 32;
localparam integer EPC_TAG_ADDR_W     = 5;
localparam integer EPC_TAG_W          = 46;
// tag word fields
localparam integer EPC_TAG_BX_LSB     = 0;
localparam integer EPC_TAG_LANE_LSB   = 12;
localparam integer EPC_TAG_TYPE_LSB   = 17;
localparam integer EPC_TAG_DEGR_BIT   = 20;
localparam integer EPC_TAG_EPOCH_LSB  = 21;

// ---------------------------------------------------------------------------
// Read schedule, offsets counted from the release phase
// ---------------------------------------------------------------------------
localparam integer EPC_OFS_MAIN_CHECK = 0;
localparam integer EPC_OFS_LEFT_CHECK = 1;
localparam integer EPC_OFS_DOWN_CHECK = 8;
// receiver: CRC word at the pins to slot valid usable by a check
localparam integer EPC_RX_VALID_LAT   = 5;
// receiver: header at the pins to the window check
localparam integer EPC_RX_WINDOW_LAT  = 2;
// stream timing, offsets from the schedule crossing that reads it
localparam integer EPC_MAIN_W1_OFS    = 3;
localparam integer EPC_LEFT_W1_OFS    = 4;
localparam integer EPC_DOWN_W1_OFS    = 10;
localparam integer EPC_MXF_PAIR0_OFS  = 12;
localparam integer EPC_RES_OFS        = 30;
localparam integer EPC_K_MAIN         = 32;
// aligner decode groups, each with its own registered offset copy
localparam integer EPC_ALN_OFS_READ   = 0;
localparam integer EPC_ALN_OFS_STREAM = 1;
localparam integer EPC_ALN_OFS_CHECK  = 2;
localparam integer EPC_ALN_OFS_LEFT   = 3;
// tag RAM read strobe and slot, one registered copy per group of lanes
localparam integer EPC_TAG_COPIES     = 4;
// ORBIT_LEN copies after those of the 24 receivers
localparam integer EPC_ORBIT_TIMER    = 24;
localparam integer EPC_ORBIT_SPY      = 25;
localparam integer EPC_ORBIT_COPIES   = 26;

// ---------------------------------------------------------------------------
// Counters
// ---------------------------------------------------------------------------
localparam integer EPC_CNT_W          = 16;
localparam integer EPC_LAT_W          = 16;
localparam integer EPC_LAT_CROSS_W    = 6;
localparam integer EPC_SYNC_HUNT      = 0;
localparam integer EPC_SYNC_CONFIRM   = 1;
localparam integer EPC_SYNC_LOCKED    = 2;
localparam integer EPC_LOCK_MISSES    = 4;
