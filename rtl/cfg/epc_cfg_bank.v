// ============================================================================
// epc_cfg_bank.v : two banks of configuration, masks and PID LUT
// ============================================================================

module epc_cfg_bank (
    input  wire          clk,
    input  wire          rst_n,
    // register access
    input  wire [  13:0] cfg_rd_addr_i,
    output reg  [  31:0] cfg_rd_data_o,
    input  wire          cfg_wr_en_i,
    input  wire [  13:0] cfg_wr_addr_i,
    input  wire [  31:0] cfg_wr_data_i,
    input  wire [   3:0] cfg_wr_strb_i,
    input  wire          cfg_active_bank_i,
    input  wire          cfg_parity_inject_i,
    input  wire          cfg_hlut_written_i,
    output reg           cfg_parity_pending_o,
    // both banks, bank b at [b*W +: W]
    output wire [   3:0] cfg_chip_mode_o,
    output wire [   1:0] cfg_cluster3_o,
    output wire [   1:0] cfg_erase_o,
    output wire [   1:0] cfg_polarity_o,
    output wire [   1:0] cfg_failover_en_o,
    output wire [  11:0] cfg_fraction_o,
    output wire [  47:0] cfg_lane_enable_o,
    output wire [   9:0] cfg_spare_lane_o,
    output wire [   1:0] cfg_spare_en_o,
    output wire [  39:0] cfg_out_lane_id_o,
    output wire [  31:0] cfg_source_kind_o,
    output wire [  89:0] cfg_sel_slot_o,
    output wire [   1:0] cfg_pi0_enable_o,
    output wire [  19:0] cfg_pi0_min_et_o,
    output wire [  61:0] cfg_pi0_mass_lo_o,
    output wire [  61:0] cfg_pi0_mass_hi_o,
    output wire [ 239:0] cfg_remap_o,
    output wire [1535:0] cfg_route_o,
    output wire [1023:0] cfg_join_right_o,
    output wire [1023:0] cfg_join_up_o,
    output wire [1535:0] cfg_pid_lut_o
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer NL = EPC_NUM_LANES;
  localparam integer WORD_W = EPC_APB_ADDR_W - 2;
  localparam integer BANK_WORD_W = 8;
  localparam integer IDX_W = 5;

  localparam integer MODE_W = EPC_MODE_FAILOVER + 1;
  localparam integer KIND_W = EPC_NUM_SOURCES;
  localparam integer ID_W = EPC_LANE_IDX_W;
  localparam integer OUT_ID_W = EPC_NUM_OUT_LANES * ID_W;
  localparam integer OUT_ID_STEP = 8;
  localparam integer MIN_ET_W = EPC_SUM_W;
  localparam integer SLOT_W = 3 + 2 + MIN_ET_W;
  localparam integer SEL_W = EPC_NUM_SEL_SLOTS * SLOT_W;
  localparam integer MASS_W = EPC_PI0_MASS_W;
  localparam integer REMAP_W = NL * ID_W;
  localparam integer ROUTE_SLOTS = 4;
  localparam integer ROUTE_ENTRY_W = 6;
  localparam integer ROUTE_WORD_W = ROUTE_SLOTS * ROUTE_ENTRY_W;
  localparam integer ROUTE_W = EPC_NUM_ROUTE_WORDS * ROUTE_WORD_W;
  localparam integer ADJ_W = EPC_NUM_ADJ_WORDS * 32;
  localparam integer TOWERS = EPC_COLS * EPC_ROWS;
  localparam integer PID_FLAG_W = EPC_PID_ENTRIES * 2;
  localparam integer ENTRIES_PER_WORD = 16;

  // --------------------------------------------------------------------------
  // Word decode
  // --------------------------------------------------------------------------
  localparam [BANK_WORD_W-1:0] BW_MODE = EPC_BK_MODE[9:2];
  localparam [BANK_WORD_W-1:0] BW_FRACTION = EPC_BK_FRACTION[9:2];
  localparam [BANK_WORD_W-1:0] BW_LANE_ENABLE = EPC_BK_LANE_ENABLE[9:2];
  localparam [BANK_WORD_W-1:0] BW_SPARE = EPC_BK_SPARE[9:2];
  localparam [BANK_WORD_W-1:0] BW_OUT_LANE_ID = EPC_BK_OUT_LANE_ID[9:2];
  localparam [BANK_WORD_W-1:0] BW_SOURCE_KIND = EPC_BK_SOURCE_KIND[9:2];
  localparam [BANK_WORD_W-1:0] BW_PI0_CTRL = EPC_BK_PI0_CTRL[9:2];
  localparam [BANK_WORD_W-1:0] BW_PI0_MASS_LO = EPC_BK_PI0_MASS_LO[9:2];
  localparam [BANK_WORD_W-1:0] BW_PI0_MASS_HI = EPC_BK_PI0_MASS_HI[9:2];
  localparam [BANK_WORD_W-1:0] BW_SEL = EPC_BK_SEL_SLOT0[9:2];
  localparam [BANK_WORD_W-1:0] BW_SEL_END = BW_SEL + EPC_NUM_SEL_SLOTS[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_REMAP = EPC_BK_REMAP0[9:2];
  localparam [BANK_WORD_W-1:0] BW_REMAP_END = BW_REMAP + NL[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_ROUTE = EPC_BK_ROUTE0[9:2];
  localparam [BANK_WORD_W-1:0] BW_ROUTE_END = BW_ROUTE + EPC_NUM_ROUTE_WORDS[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_ADJ = EPC_BK_ADJ0[9:2];
  localparam [BANK_WORD_W-1:0] BW_ADJ_END = BW_ADJ + EPC_NUM_ADJ_WORDS[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_PID = EPC_BK_PID_LUT0[9:2];
  localparam [BANK_WORD_W-1:0] BW_PID_END = BW_PID + EPC_NUM_PID_WORDS[BANK_WORD_W-1:0];

  localparam [WORD_W-1:0] SHADOW_WORD = EPC_BANK_SHADOW_BASE[15:2];
  localparam [WORD_W-1:0] ACTIVE_WORD = EPC_BANK_ACTIVE_BASE[15:2];
  localparam integer REGION_LSB = BANK_WORD_W;

  // Every banked access lies in one region of EPC_BANK_SIZE bytes.
  wire                   bnk_wr_shadow = cfg_wr_en_i &&
      (cfg_wr_addr_i[WORD_W-1:REGION_LSB] == SHADOW_WORD[WORD_W-1:REGION_LSB]);
  wire bnk_rd_active = (cfg_rd_addr_i[WORD_W-1:REGION_LSB] == ACTIVE_WORD[WORD_W-1:REGION_LSB]);
  wire bnk_wr_bank = ~cfg_active_bank_i;
  wire bnk_rd_bank = bnk_rd_active ? cfg_active_bank_i : ~cfg_active_bank_i;

  wire [BANK_WORD_W-1:0] bnk_wr_word = cfg_wr_addr_i[BANK_WORD_W-1:0];
  wire [BANK_WORD_W-1:0] bnk_rd_word = cfg_rd_addr_i[BANK_WORD_W-1:0];
  wire [IDX_W-1:0] bnk_wr_idx = bnk_wr_word[IDX_W-1:0];
  wire [IDX_W-1:0] bnk_rd_idx = bnk_rd_word[IDX_W-1:0];
  wire [IDX_W-1:0] bnk_wr_sel_idx = bnk_wr_idx - BW_SEL[IDX_W-1:0];
  wire [IDX_W-1:0] bnk_rd_sel_idx = bnk_rd_idx - BW_SEL[IDX_W-1:0];

  // Table bases are aligned to their size, so the low word bits index them.
  wire bnk_wr_sel = bnk_wr_shadow && (bnk_wr_word >= BW_SEL) && (bnk_wr_word < BW_SEL_END);
  wire bnk_wr_remap = bnk_wr_shadow && (bnk_wr_word >= BW_REMAP) && (bnk_wr_word < BW_REMAP_END);
  wire bnk_wr_route = bnk_wr_shadow && (bnk_wr_word >= BW_ROUTE) && (bnk_wr_word < BW_ROUTE_END);
  wire bnk_wr_adj = bnk_wr_shadow && (bnk_wr_word >= BW_ADJ) && (bnk_wr_word < BW_ADJ_END);
  wire bnk_wr_pid = bnk_wr_shadow && (bnk_wr_word >= BW_PID) && (bnk_wr_word < BW_PID_END);

  // --------------------------------------------------------------------------
  // Mode, fraction, enables, spare, lane IDs, source kind
  // --------------------------------------------------------------------------
  reg [2*MODE_W-1:0] bnk_mode_q;
  reg [2*EPC_FRAC_W-1:0] bnk_fraction_q;
  reg [2*NL-1:0] bnk_lane_enable_q;
  reg [2*ID_W-1:0] bnk_spare_lane_q;
  reg [1:0] bnk_spare_en_q;
  reg [2*OUT_ID_W-1:0] bnk_out_id_q;
  reg [2*KIND_W-1:0] bnk_kind_q;
  reg [2*SEL_W-1:0] bnk_sel_q;
  reg [1:0] bnk_pi0_enable_q;
  reg [2*MIN_ET_W-1:0] bnk_pi0_min_et_q;
  reg [2*MASS_W-1:0] bnk_pi0_lo_q;
  reg [2*MASS_W-1:0] bnk_pi0_hi_q;

  reg [OUT_ID_W-1:0] bnk_out_id_wdata;

  integer out_lane;

  always @(*) begin
    for (out_lane = 0; out_lane < EPC_NUM_OUT_LANES; out_lane = out_lane + 1) begin
      bnk_out_id_wdata[out_lane*ID_W+:ID_W] = cfg_wr_data_i[out_lane*OUT_ID_STEP+:ID_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_mode_q        <= {2 * MODE_W{1'b0}};
      bnk_fraction_q    <= {2 * EPC_FRAC_W{1'b0}};
      bnk_lane_enable_q <= {2 * NL{1'b0}};
      bnk_spare_lane_q  <= {2{EPC_RST_SPARE}};
      bnk_spare_en_q    <= 2'b00;
      bnk_out_id_q      <= {2 * OUT_ID_W{1'b0}};
      bnk_kind_q        <= {2 * KIND_W{1'b0}};
      bnk_sel_q         <= {2 * SEL_W{1'b0}};
      bnk_pi0_enable_q  <= 2'b00;
      bnk_pi0_min_et_q  <= {2 * MIN_ET_W{1'b0}};
      bnk_pi0_lo_q      <= {2 * MASS_W{1'b0}};
      bnk_pi0_hi_q      <= {2 * MASS_W{1'b0}};
    end else begin
      if (bnk_wr_shadow) begin
        case (bnk_wr_word)
          BW_MODE:        bnk_mode_q[bnk_wr_bank*MODE_W+:MODE_W] <= cfg_wr_data_i[MODE_W-1:0];
          BW_FRACTION: begin
            bnk_fraction_q[bnk_wr_bank*EPC_FRAC_W+:EPC_FRAC_W] <= cfg_wr_data_i[EPC_FRAC_W-1:0];
          end
          BW_LANE_ENABLE: bnk_lane_enable_q[bnk_wr_bank*NL+:NL] <= cfg_wr_data_i[NL-1:0];
          BW_SPARE: begin
            bnk_spare_lane_q[bnk_wr_bank*ID_W+:ID_W] <= cfg_wr_data_i[ID_W-1:0];
            bnk_spare_en_q[bnk_wr_bank]              <= cfg_wr_data_i[EPC_SPARE_ENABLE];
          end
          BW_OUT_LANE_ID: bnk_out_id_q[bnk_wr_bank*OUT_ID_W+:OUT_ID_W] <= bnk_out_id_wdata;
          BW_SOURCE_KIND: bnk_kind_q[bnk_wr_bank*KIND_W+:KIND_W] <= cfg_wr_data_i[KIND_W-1:0];
          BW_PI0_CTRL: begin
            bnk_pi0_enable_q[bnk_wr_bank] <= cfg_wr_data_i[EPC_PI0_ENABLE];
            bnk_pi0_min_et_q[bnk_wr_bank*MIN_ET_W+:MIN_ET_W] <=
                cfg_wr_data_i[EPC_PI0_MIN_ET_LSB+:MIN_ET_W];
          end
          BW_PI0_MASS_LO: begin
            bnk_pi0_lo_q[bnk_wr_bank*MASS_W+:MASS_W] <= cfg_wr_data_i[MASS_W-1:0];
          end
          BW_PI0_MASS_HI: begin
            bnk_pi0_hi_q[bnk_wr_bank*MASS_W+:MASS_W] <= cfg_wr_data_i[MASS_W-1:0];
          end
          default:        ;
        endcase
      end

      if (bnk_wr_sel) begin
        bnk_sel_q[bnk_wr_bank*SEL_W+bnk_wr_sel_idx*SLOT_W+:SLOT_W] <= {
          cfg_wr_data_i[EPC_SLOT_COUNT_LSB+:3],
          cfg_wr_data_i[EPC_SLOT_TYPE_LSB+:2],
          cfg_wr_data_i[EPC_SLOT_MIN_ET_LSB+:MIN_ET_W]
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Remap, routing, masks and PID LUT
  // --------------------------------------------------------------------------
  wire    [        2*REMAP_W-1:0] bnk_remap;
  wire    [        2*ROUTE_W-1:0] bnk_route;
  wire    [          2*ADJ_W-1:0] bnk_adj;
  wire    [     2*PID_FLAG_W-1:0] bnk_pid_flags;
  wire    [2*EPC_PID_ENTRIES-1:0] bnk_pid_parity;
  reg     [     ROUTE_WORD_W-1:0] bnk_route_wdata;
  reg     [ ENTRIES_PER_WORD-1:0] bnk_pid_wparity;
  reg     [ ENTRIES_PER_WORD-1:0] bnk_pid_wmask;

  integer                         slot;
  integer                         entry;

  // A pending injection inverts the parity of every entry the write stores.
  always @(*) begin
    for (slot = 0; slot < ROUTE_SLOTS; slot = slot + 1) begin
      bnk_route_wdata[slot*ROUTE_ENTRY_W+:ROUTE_ENTRY_W] = cfg_wr_data_i[slot*8+:ROUTE_ENTRY_W];
    end
    for (entry = 0; entry < ENTRIES_PER_WORD; entry = entry + 1) begin
      bnk_pid_wparity[entry] = ^cfg_wr_data_i[entry*2+:2] ^ cfg_parity_pending_o;
      bnk_pid_wmask[entry]   = cfg_wr_strb_i[entry/4];
    end
  end

  genvar bank, word;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_table
      wire bnk_bank_hit = (bnk_wr_bank == bank);

      // logical lane l resets to physical lane l
      for (word = 0; word < NL; word = word + 1) begin : g_remap
        localparam integer WORD_INT = word;
        localparam [ID_W-1:0] RESET_LANE = WORD_INT[ID_W-1:0];

        reg [ID_W-1:0] bnk_remap_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bnk_remap_q <= RESET_LANE;
          end else if (bnk_wr_remap && bnk_bank_hit && bnk_wr_idx == word) begin
            bnk_remap_q <= cfg_wr_data_i[ID_W-1:0];
          end
        end

        assign bnk_remap[bank*REMAP_W+word*ID_W+:ID_W] = bnk_remap_q;
      end

      for (word = 0; word < EPC_NUM_ROUTE_WORDS; word = word + 1) begin : g_route
        reg [ROUTE_WORD_W-1:0] bnk_route_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bnk_route_q <= {ROUTE_WORD_W{1'b0}};
          end else if (bnk_wr_route && bnk_bank_hit && bnk_wr_idx == word) begin
            bnk_route_q <= bnk_route_wdata;
          end
        end

        assign bnk_route[bank*ROUTE_W+word*ROUTE_WORD_W+:ROUTE_WORD_W] = bnk_route_q;
      end

      for (word = 0; word < EPC_NUM_ADJ_WORDS; word = word + 1) begin : g_adj
        reg [31:0] bnk_adj_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bnk_adj_q <= 32'hFFFF_FFFF;
          end else if (bnk_wr_adj && bnk_bank_hit && bnk_wr_idx == word) begin
            bnk_adj_q <= cfg_wr_data_i;
          end
        end

        assign bnk_adj[bank*ADJ_W+word*32+:32] = bnk_adj_q;
      end

      // Only entries in strobed bytes are written, so only they take new parity.
      for (word = 0; word < EPC_NUM_PID_WORDS; word = word + 1) begin : g_pid
        reg [31:0] bnk_flags_q;
        reg [ENTRIES_PER_WORD-1:0] bnk_parity_q;


        wire bnk_word_hit = bnk_wr_pid && bnk_bank_hit && (bnk_wr_idx[IDX_W-2:0] == word);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bnk_flags_q  <= 32'd0;
            bnk_parity_q <= {ENTRIES_PER_WORD{1'b0}};
          end else if (bnk_word_hit) begin
            bnk_flags_q  <= cfg_wr_data_i;
            bnk_parity_q <= (bnk_parity_q & ~bnk_pid_wmask) | (bnk_pid_wparity & bnk_pid_wmask);
          end
        end

        assign bnk_pid_flags[bank*PID_FLAG_W+word*32+:32] = bnk_flags_q;
        assign bnk_pid_parity[bank*EPC_PID_ENTRIES+word*ENTRIES_PER_WORD+:ENTRIES_PER_WORD] =
            bnk_parity_q;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_parity_pending_o <= 1'b0;
    end else if (cfg_parity_inject_i) begin
      cfg_parity_pending_o <= 1'b1;
    end else if (bnk_wr_pid || cfg_hlut_written_i) begin
      cfg_parity_pending_o <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar row, lut_entry;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      assign cfg_chip_mode_o[bank*2+:2] = bnk_mode_q[bank*MODE_W+EPC_MODE_CHIP_LSB+:2];
      assign cfg_cluster3_o[bank]       = bnk_mode_q[bank*MODE_W+EPC_MODE_CLUSTER3];
      assign cfg_erase_o[bank]          = bnk_mode_q[bank*MODE_W+EPC_MODE_ERASE];
      assign cfg_polarity_o[bank]       = bnk_mode_q[bank*MODE_W+EPC_MODE_POLARITY];
      assign cfg_failover_en_o[bank]    = bnk_mode_q[bank*MODE_W+EPC_MODE_FAILOVER];

      for (row = 0; row < EPC_ROWS; row = row + 1) begin : g_row
        assign cfg_join_right_o[bank*TOWERS+row*EPC_COLS+:EPC_COLS] =
            bnk_adj[bank*ADJ_W+row*32+:EPC_COLS];
        assign cfg_join_up_o[bank*TOWERS+row*EPC_COLS+:EPC_COLS] =
            bnk_adj[bank*ADJ_W+row*32+EPC_COLS+:EPC_COLS];
      end

      for (lut_entry = 0; lut_entry < EPC_PID_ENTRIES; lut_entry = lut_entry + 1) begin : g_lut
        assign cfg_pid_lut_o[(bank*EPC_PID_ENTRIES+lut_entry)*3+:3] = {
          bnk_pid_parity[bank*EPC_PID_ENTRIES+lut_entry],
          bnk_pid_flags[(bank*EPC_PID_ENTRIES+lut_entry)*2+:2]
        };
      end
    end
  endgenerate

  assign cfg_fraction_o    = bnk_fraction_q;
  assign cfg_lane_enable_o = bnk_lane_enable_q;
  assign cfg_spare_lane_o  = bnk_spare_lane_q;
  assign cfg_spare_en_o    = bnk_spare_en_q;
  assign cfg_out_lane_id_o = bnk_out_id_q;
  assign cfg_source_kind_o = bnk_kind_q;
  assign cfg_sel_slot_o    = bnk_sel_q;
  assign cfg_pi0_enable_o  = bnk_pi0_enable_q;
  assign cfg_pi0_min_et_o  = bnk_pi0_min_et_q;
  assign cfg_pi0_mass_lo_o = bnk_pi0_lo_q;
  assign cfg_pi0_mass_hi_o = bnk_pi0_hi_q;
  assign cfg_remap_o       = bnk_remap;
  assign cfg_route_o       = bnk_route;

  // --------------------------------------------------------------------------
  // Read mux
  // --------------------------------------------------------------------------
  wire [MODE_W-1:0] bnk_rd_mode = bnk_mode_q[bnk_rd_bank*MODE_W+:MODE_W];
  wire [EPC_FRAC_W-1:0] bnk_rd_fraction = bnk_fraction_q[bnk_rd_bank*EPC_FRAC_W+:EPC_FRAC_W];
  wire [NL-1:0] bnk_rd_enable = bnk_lane_enable_q[bnk_rd_bank*NL+:NL];
  wire [ID_W-1:0] bnk_rd_spare = bnk_spare_lane_q[bnk_rd_bank*ID_W+:ID_W];
  wire [OUT_ID_W-1:0] bnk_rd_out_id = bnk_out_id_q[bnk_rd_bank*OUT_ID_W+:OUT_ID_W];
  wire [KIND_W-1:0] bnk_rd_kind = bnk_kind_q[bnk_rd_bank*KIND_W+:KIND_W];
  wire [SEL_W-1:0] bnk_rd_sel_bank = bnk_rd_bank ? bnk_sel_q[SEL_W+:SEL_W] : bnk_sel_q[0+:SEL_W];
  wire [   REMAP_W-1:0] bnk_rd_remap_bank = bnk_rd_bank ? bnk_remap[REMAP_W+:REMAP_W] :
                                                          bnk_remap[0+:REMAP_W];
  wire [   ROUTE_W-1:0] bnk_rd_route_bank = bnk_rd_bank ? bnk_route[ROUTE_W+:ROUTE_W] :
                                                          bnk_route[0+:ROUTE_W];
  wire [ADJ_W-1:0] bnk_rd_adj_bank = bnk_rd_bank ? bnk_adj[ADJ_W+:ADJ_W] : bnk_adj[0+:ADJ_W];
  wire [PID_FLAG_W-1:0] bnk_rd_pid_bank = bnk_rd_bank ? bnk_pid_flags[PID_FLAG_W+:PID_FLAG_W] :
                                                        bnk_pid_flags[0+:PID_FLAG_W];

  wire [SLOT_W-1:0] bnk_rd_slot = bnk_rd_sel_bank[bnk_rd_sel_idx*SLOT_W+:SLOT_W];
  wire [ID_W-1:0] bnk_rd_remap = bnk_rd_remap_bank[bnk_rd_idx*ID_W+:ID_W];
  wire [ROUTE_WORD_W-1:0] bnk_rd_route = bnk_rd_route_bank[bnk_rd_idx*ROUTE_WORD_W+:ROUTE_WORD_W];
  wire [31:0] bnk_rd_adj = bnk_rd_adj_bank[bnk_rd_idx*32+:32];
  wire [31:0] bnk_rd_pid = bnk_rd_pid_bank[bnk_rd_idx[IDX_W-2:0]*32+:32];

  // register layout of the byte-packed words
  wire [31:0] bnk_rd_out_id_word;
  wire [31:0] bnk_rd_route_word;

  genvar field;
  generate
    for (field = 0; field < EPC_NUM_OUT_LANES; field = field + 1) begin : g_rd_out_id
      assign bnk_rd_out_id_word[field*OUT_ID_STEP+:OUT_ID_STEP] = {
        {(OUT_ID_STEP - ID_W) {1'b0}}, bnk_rd_out_id[field*ID_W+:ID_W]
      };
    end

    for (field = 0; field < ROUTE_SLOTS; field = field + 1) begin : g_rd_route
      assign bnk_rd_route_word[field*8+:8] = {
        {(8 - ROUTE_ENTRY_W) {1'b0}}, bnk_rd_route[field*ROUTE_ENTRY_W+:ROUTE_ENTRY_W]
      };
    end
  endgenerate

  always @(*) begin
    cfg_rd_data_o = 32'd0;

    case (bnk_rd_word)
      BW_MODE:        cfg_rd_data_o[MODE_W-1:0] = bnk_rd_mode;
      BW_FRACTION:    cfg_rd_data_o[EPC_FRAC_W-1:0] = bnk_rd_fraction;
      BW_LANE_ENABLE: cfg_rd_data_o[NL-1:0] = bnk_rd_enable;
      BW_SPARE: begin
        cfg_rd_data_o[ID_W-1:0]         = bnk_rd_spare;
        cfg_rd_data_o[EPC_SPARE_ENABLE] = bnk_spare_en_q[bnk_rd_bank];
      end
      BW_OUT_LANE_ID: cfg_rd_data_o = bnk_rd_out_id_word;
      BW_SOURCE_KIND: cfg_rd_data_o[KIND_W-1:0] = bnk_rd_kind;
      BW_PI0_CTRL: begin
        cfg_rd_data_o[EPC_PI0_MIN_ET_LSB+:MIN_ET_W] =
            bnk_pi0_min_et_q[bnk_rd_bank*MIN_ET_W+:MIN_ET_W];
        cfg_rd_data_o[EPC_PI0_ENABLE] = bnk_pi0_enable_q[bnk_rd_bank];
      end
      BW_PI0_MASS_LO: begin
        cfg_rd_data_o[MASS_W-1:0] = bnk_pi0_lo_q[bnk_rd_bank*MASS_W+:MASS_W];
      end
      BW_PI0_MASS_HI: begin
        cfg_rd_data_o[MASS_W-1:0] = bnk_pi0_hi_q[bnk_rd_bank*MASS_W+:MASS_W];
      end
      default:        ;
    endcase

    if (bnk_rd_word >= BW_SEL && bnk_rd_word < BW_SEL_END) begin
      cfg_rd_data_o[EPC_SLOT_MIN_ET_LSB+:MIN_ET_W] = bnk_rd_slot[MIN_ET_W-1:0];
      cfg_rd_data_o[EPC_SLOT_TYPE_LSB+:2]          = bnk_rd_slot[MIN_ET_W+:2];
      cfg_rd_data_o[EPC_SLOT_COUNT_LSB+:3]         = bnk_rd_slot[MIN_ET_W+2+:3];
    end
    if (bnk_rd_word >= BW_REMAP && bnk_rd_word < BW_REMAP_END) begin
      cfg_rd_data_o[ID_W-1:0] = bnk_rd_remap;
    end
    if (bnk_rd_word >= BW_ROUTE && bnk_rd_word < BW_ROUTE_END) begin
      cfg_rd_data_o = bnk_rd_route_word;
    end
    if (bnk_rd_word >= BW_ADJ && bnk_rd_word < BW_ADJ_END) begin
      cfg_rd_data_o = bnk_rd_adj;
    end
    if (bnk_rd_word >= BW_PID && bnk_rd_word < BW_PID_END) begin
      cfg_rd_data_o = bnk_rd_pid;
    end
  end

endmodule
