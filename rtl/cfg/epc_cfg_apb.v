// ============================================================================
// epc_cfg_apb.v : APB4 slave, address map and write refusal
// ============================================================================

module epc_cfg_apb (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        apb_psel_i,
    input  wire        apb_penable_i,
    input  wire        apb_pwrite_i,
    // Bits 1:0 of the address are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] apb_paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] apb_pwdata_i,
    input  wire [ 3:0] apb_pstrb_i,
    output reg  [31:0] apb_prdata_o,
    output reg         apb_pready_o,
    output wire        apb_pslverr_o,
    // register read, first access cycle
    output wire [13:0] cfg_rd_addr_o,
    input  wire [31:0] cfg_set_rdata_i,
    input  wire [31:0] cfg_bank_rdata_i,
    // state behind the refusal rules
    input  wire        cfg_armed_i,
    input  wire        cfg_shadow_free_i,
    input  wire        cfg_commit_fire_i,
    input  wire [11:0] cfg_orbit_len_i,
    input  wire [11:0] cfg_bcr_offset_i,
    input  wire [11:0] cfg_commit_bx_i,
    input  wire        cfg_active_bank_i,
    // register write, second access cycle
    output wire        cfg_wr_en_o,
    output wire        cfg_wr_fired_o,
    output reg  [13:0] cfg_wr_addr_o,
    output reg  [31:0] cfg_wr_data_o,
    output reg  [31:0] cfg_wr_bits_o,
    output reg  [ 3:0] cfg_wr_strb_o,
    // external window, held until the unit answers
    output reg         cfg_ext_req_o,
    output reg         cfg_ext_write_o,
    output reg  [13:0] cfg_ext_addr_o,
    output reg         cfg_ext_bank_o,
    output reg  [31:0] cfg_ext_wdata_o,
    output reg  [ 3:0] cfg_ext_strb_o,
    output wire        cfg_ext_wr_allow_o,
    output wire        cfg_hlut_written_o,
    input  wire        ext_ready_i,
    input  wire [31:0] ext_rdata_i,
    input  wire        ext_err_i
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  // --------------------------------------------------------------------------
  // Map constants
  // --------------------------------------------------------------------------
  localparam integer WORD_W = EPC_APB_ADDR_W - 2;
  localparam integer GLOBAL_WORD_W = 6;
  localparam integer LANE_REG_W = 3;
  localparam integer BANK_WORD_W = 8;

  localparam integer LANE_BASE_INT = {16'd0, EPC_REG_LANE_BASE};
  localparam integer LANE_STRIDE_INT = {16'd0, EPC_REG_LANE_STRIDE};
  localparam integer LANE_END_INT = LANE_BASE_INT + EPC_NUM_LANES * LANE_STRIDE_INT;
  localparam [15:0] LANE_END = LANE_END_INT[15:0];
  localparam [15:0] SHADOW_END = EPC_BANK_SHADOW_BASE + EPC_BANK_SIZE;
  localparam [15:0] ACTIVE_END = EPC_BANK_ACTIVE_BASE + EPC_BANK_SIZE;
  localparam [15:0] HLUT_SHADOW_END = EPC_HLUT_SHADOW_BASE + EPC_HLUT_SIZE;
  localparam [15:0] HLUT_ACTIVE_END = EPC_HLUT_ACTIVE_BASE + EPC_HLUT_SIZE;
  localparam [15:0] SPY_END = EPC_REG_MON_COUNT0 + 16'd4 * EPC_MON_COUNT_WORDS[15:0];
  localparam [15:0] SPY_DATA_END = EPC_REG_SPY_DATA0 + 16'd4 * EPC_SPY_DATA_WORDS[15:0];
  localparam [15:0] MON_COUNT_END = SPY_END;

  localparam [GLOBAL_WORD_W-1:0] GW_ID = EPC_REG_ID[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_VERSION = EPC_REG_VERSION[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_CONTROL = EPC_REG_CONTROL[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_STATUS = EPC_REG_STATUS[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_COMMIT_BX = EPC_REG_COMMIT_BX[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_ORBIT_LEN = EPC_REG_ORBIT_LEN[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_BCR_OFFSET = EPC_REG_BCR_OFFSET[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_DELAY = EPC_REG_DELAY[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_IRQ_STATUS = EPC_REG_IRQ_STATUS[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_IRQ_ENABLE = EPC_REG_IRQ_ENABLE[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_PARITY_STATUS = EPC_REG_PARITY_STATUS[7:2];
  localparam [GLOBAL_WORD_W-1:0] GW_BCR_ERRORS = EPC_REG_BCR_ERRORS[7:2];

  localparam [LANE_REG_W-1:0] LW_LATENCY = EPC_LANE_LATENCY[4:2];
  localparam [LANE_REG_W-1:0] LW_CTRL = EPC_LANE_CTRL[4:2];
  localparam [LANE_REG_W-1:0] LW_STATUS = EPC_LANE_STATUS[4:2];
  localparam [LANE_REG_W-1:0] LW_CNT_CRC = EPC_LANE_CNT_CRC[4:2];
  localparam [LANE_REG_W-1:0] LW_CNT_BX = EPC_LANE_CNT_BX[4:2];
  localparam [LANE_REG_W-1:0] LW_CNT_LOCK = EPC_LANE_CNT_LOCK_LOSS[4:2];
  localparam [LANE_REG_W-1:0] LW_CNT_FAILOVER = EPC_LANE_CNT_FAILOVER[4:2];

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
  localparam [BANK_WORD_W-1:0] BW_REMAP_END = BW_REMAP + EPC_NUM_LANES[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_ROUTE = EPC_BK_ROUTE0[9:2];
  localparam [BANK_WORD_W-1:0] BW_ROUTE_END = BW_ROUTE + EPC_NUM_ROUTE_WORDS[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_ADJ = EPC_BK_ADJ0[9:2];
  localparam [BANK_WORD_W-1:0] BW_ADJ_END = BW_ADJ + EPC_NUM_ADJ_WORDS[BANK_WORD_W-1:0];
  localparam [BANK_WORD_W-1:0] BW_PID = EPC_BK_PID_LUT0[9:2];
  localparam [BANK_WORD_W-1:0] BW_PID_END = BW_PID + EPC_NUM_PID_WORDS[BANK_WORD_W-1:0];

  localparam integer PHASE_LAST_INT = EPC_PHASES - 1;
  localparam integer LANE_LAST_INT = EPC_NUM_LANES - 1;
  localparam [EPC_PHASE_W-1:0] PHASE_LAST = PHASE_LAST_INT[EPC_PHASE_W-1:0];
  localparam [EPC_LANE_IDX_W-1:0] LANE_LAST = LANE_LAST_INT[EPC_LANE_IDX_W-1:0];
  localparam [EPC_BX_W-1:0] ORBIT_MIN = EPC_ORBIT_MIN[EPC_BX_W-1:0];
  localparam [2:0] SLOT_COUNT_MAX = EPC_SLOT_COUNT_MAX[2:0];
  localparam [1:0] MODE_RESERVED = 2'd3;

  // --------------------------------------------------------------------------
  // Address regions
  // --------------------------------------------------------------------------
  wire [15:0] apb_addr = {apb_paddr_i[15:2], 2'b00};

  wire apb_in_global = apb_addr < EPC_REG_LANE_BASE;
  wire apb_in_lane = (apb_addr >= EPC_REG_LANE_BASE) && (apb_addr < LANE_END);
  wire apb_in_shadow = (apb_addr >= EPC_BANK_SHADOW_BASE) && (apb_addr < SHADOW_END);
  wire apb_in_active = (apb_addr >= EPC_BANK_ACTIVE_BASE) && (apb_addr < ACTIVE_END);
  wire apb_in_hlut_shadow = (apb_addr >= EPC_HLUT_SHADOW_BASE) && (apb_addr < HLUT_SHADOW_END);
  wire apb_in_hlut_active = (apb_addr >= EPC_HLUT_ACTIVE_BASE) && (apb_addr < HLUT_ACTIVE_END);
  wire apb_in_spy = (apb_addr >= EPC_REG_SPY_CTRL) && (apb_addr < SPY_END);
  wire apb_in_ext = apb_in_hlut_shadow | apb_in_hlut_active | apb_in_spy;

  wire [GLOBAL_WORD_W-1:0] apb_global_word = apb_addr[2+:GLOBAL_WORD_W];
  // the lane base is aligned to the stride
  wire [LANE_REG_W-1:0] apb_lane_reg = apb_addr[2+:LANE_REG_W];
  wire [BANK_WORD_W-1:0] apb_bank_word = apb_addr[2+:BANK_WORD_W];

  wire apb_bank_sel = (apb_bank_word >= BW_SEL) && (apb_bank_word < BW_SEL_END);
  wire apb_bank_remap = (apb_bank_word >= BW_REMAP) && (apb_bank_word < BW_REMAP_END);
  wire apb_bank_route = (apb_bank_word >= BW_ROUTE) && (apb_bank_word < BW_ROUTE_END);
  wire apb_bank_adj = (apb_bank_word >= BW_ADJ) && (apb_bank_word < BW_ADJ_END);
  wire apb_bank_pid = (apb_bank_word >= BW_PID) && (apb_bank_word < BW_PID_END);

  assign cfg_rd_addr_o = apb_addr[2+:WORD_W];

  // --------------------------------------------------------------------------
  // Byte merge
  // --------------------------------------------------------------------------
  wire [31:0] apb_mask = {
    {8{apb_pstrb_i[3]}}, {8{apb_pstrb_i[2]}}, {8{apb_pstrb_i[1]}}, {8{apb_pstrb_i[0]}}
  };
  wire [31:0] apb_rdata = (apb_in_shadow || apb_in_active) ? cfg_bank_rdata_i : cfg_set_rdata_i;
  wire [31:0] apb_merged = (apb_rdata & ~apb_mask) | (apb_pwdata_i & apb_mask);
  wire [31:0] apb_bits = apb_pwdata_i & apb_mask;

  // merged fields under the refusal rules
  wire [EPC_BX_W-1:0] apb_new_bx = apb_merged[EPC_BX_W-1:0];
  wire [EPC_DELAY_W-1:0] apb_new_h_left = apb_merged[EPC_DLY_H_LEFT_LSB+:EPC_DELAY_W];
  wire [EPC_DELAY_W-1:0] apb_new_h_down = apb_merged[EPC_DLY_H_DOWN_LSB+:EPC_DELAY_W];
  wire [EPC_DELAY_W-1:0] apb_new_align = apb_merged[EPC_DLY_ALIGN_LSB+:EPC_DELAY_W];
  wire [EPC_PHASE_W-1:0] apb_new_phase = apb_merged[EPC_DLY_PHASE_LSB+:EPC_PHASE_W];
  wire [EPC_PHASE_W-1:0] apb_new_cycles = apb_merged[EPC_LAT_CYCLES_LSB+:EPC_PHASE_W];
  wire [1:0] apb_new_mode = apb_merged[EPC_MODE_CHIP_LSB+:2];
  wire [EPC_LANE_IDX_W-1:0] apb_new_lane = apb_merged[EPC_LANE_IDX_W-1:0];
  wire [2:0] apb_new_count = apb_merged[EPC_SLOT_COUNT_LSB+:3];

  // --------------------------------------------------------------------------
  // Access classification
  // --------------------------------------------------------------------------
  reg apb_mapped;
  reg apb_read_only;
  reg apb_bad_value;
  reg apb_need_idle;
  reg apb_need_free;
  reg apb_need_nofire;

  always @(*) begin
    apb_mapped      = 1'b0;
    apb_read_only   = 1'b0;
    apb_bad_value   = 1'b0;
    apb_need_idle   = 1'b0;
    apb_need_free   = 1'b0;
    apb_need_nofire = 1'b0;

    if (apb_in_global) begin
      apb_mapped = 1'b1;
      case (apb_global_word)
        GW_ID, GW_VERSION, GW_STATUS: apb_read_only = 1'b1;
        GW_CONTROL: begin
          apb_need_free   = apb_bits[EPC_CTRL_ARM];
          apb_need_nofire = apb_bits[EPC_CTRL_ARM];
        end
        GW_COMMIT_BX: begin
          apb_bad_value = apb_new_bx >= cfg_orbit_len_i;
          apb_need_idle = 1'b1;
        end
        GW_ORBIT_LEN: begin
          apb_bad_value = (apb_new_bx < ORBIT_MIN) || (apb_new_bx <= cfg_bcr_offset_i) ||
                          (apb_new_bx <= cfg_commit_bx_i);
          apb_need_idle = 1'b1;
        end
        GW_BCR_OFFSET: apb_bad_value = apb_new_bx >= cfg_orbit_len_i;
        // A new delay makes the points read epoch ring entries again or skip
        // them, which is safe only while every entry holds the active epoch.
        GW_DELAY: begin
          apb_bad_value = (apb_new_h_left > apb_new_h_down) || (apb_new_h_down >= apb_new_align) ||
                          (apb_new_phase > PHASE_LAST);
          apb_need_idle = 1'b1;
          apb_need_free = 1'b1;
        end
        GW_IRQ_STATUS, GW_IRQ_ENABLE, GW_PARITY_STATUS, GW_BCR_ERRORS: ;
        default: apb_mapped = 1'b0;
      endcase
    end

    if (apb_in_lane) begin
      apb_mapped = 1'b1;
      case (apb_lane_reg)
        LW_LATENCY: apb_bad_value = apb_new_cycles > PHASE_LAST;
        LW_STATUS: apb_read_only = 1'b1;
        LW_CTRL, LW_CNT_CRC, LW_CNT_BX, LW_CNT_LOCK, LW_CNT_FAILOVER: ;
        default: apb_mapped = 1'b0;
      endcase
    end

    if (apb_in_shadow || apb_in_active) begin
      apb_mapped = apb_bank_sel | apb_bank_remap | apb_bank_route | apb_bank_adj | apb_bank_pid;
      case (apb_bank_word)
        BW_MODE, BW_FRACTION, BW_LANE_ENABLE, BW_SPARE, BW_OUT_LANE_ID, BW_SOURCE_KIND,
            BW_PI0_CTRL, BW_PI0_MASS_LO, BW_PI0_MASS_HI: begin
          apb_mapped = 1'b1;
        end
        default: ;
      endcase

      if (apb_bank_word == BW_MODE) begin
        apb_bad_value = apb_new_mode == MODE_RESERVED;
      end
      if (apb_bank_word == BW_SPARE || apb_bank_remap) begin
        apb_bad_value = apb_new_lane > LANE_LAST;
      end
      if (apb_bank_sel) begin
        apb_bad_value = apb_new_count > SLOT_COUNT_MAX;
      end

      apb_read_only = apb_in_active;
      apb_need_idle = 1'b1;
      apb_need_free = 1'b1;
    end

    // window accesses check their state rules when the unit answers
    if (apb_in_hlut_shadow || apb_in_hlut_active) begin
      apb_mapped    = 1'b1;
      apb_read_only = apb_in_hlut_active;
    end

    if (apb_in_spy) begin
      apb_mapped = 1'b0;
      case (apb_addr)
        EPC_REG_SPY_CTRL, EPC_REG_SPY_TRIGGER_BX, EPC_REG_SPY_POST, EPC_REG_SPY_INJECT,
            EPC_REG_SPY_ADDR, EPC_REG_SPY_CRC_KEEP, EPC_REG_SPY_GAP, EPC_REG_MON_CTRL,
            EPC_REG_MON_THRESHOLD:
        apb_mapped = 1'b1;
        EPC_REG_SPY_STATUS: begin
          apb_mapped    = 1'b1;
          apb_read_only = 1'b1;
        end
        default: ;
      endcase
      if (apb_addr >= EPC_REG_SPY_DATA0 && apb_addr < SPY_DATA_END) begin
        apb_mapped = 1'b1;
      end
      if (apb_addr >= EPC_REG_MON_COUNT0 && apb_addr < MON_COUNT_END) begin
        apb_mapped    = 1'b1;
        apb_read_only = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshake and first access cycle
  // --------------------------------------------------------------------------
  wire apb_first = apb_psel_i & apb_penable_i & ~apb_pready_o & ~cfg_ext_req_o;
  wire apb_err_d = ~apb_mapped | (apb_pwrite_i & (apb_read_only | apb_bad_value));
  wire apb_go_ext = apb_first & apb_in_ext & ~apb_err_d;
  wire apb_ext_done = cfg_ext_req_o & ext_ready_i;

  // the spy and monitor registers are not banked and refuse on their own rules
  reg  cfg_ext_spy_q;
  wire apb_ext_refused = cfg_ext_spy_q ? ext_err_i : cfg_ext_write_o & ~cfg_ext_wr_allow_o;

  // the same rules as every shadow bank write, in the cycle the unit writes
  assign cfg_ext_wr_allow_o = ~cfg_armed_i & cfg_shadow_free_i;
  assign cfg_hlut_written_o = apb_ext_done & cfg_ext_write_o & cfg_ext_wr_allow_o & ~cfg_ext_spy_q;

  reg apb_write_q;
  reg apb_err_q;
  reg apb_need_idle_q;
  reg apb_need_free_q;
  reg apb_need_nofire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_o      <= 1'b0;
      apb_prdata_o      <= 32'd0;
      apb_write_q       <= 1'b0;
      apb_err_q         <= 1'b0;
      apb_need_idle_q   <= 1'b0;
      apb_need_free_q   <= 1'b0;
      apb_need_nofire_q <= 1'b0;
      cfg_wr_addr_o     <= {WORD_W{1'b0}};
      cfg_wr_data_o     <= 32'd0;
      cfg_wr_bits_o     <= 32'd0;
      cfg_wr_strb_o     <= 4'd0;
      cfg_ext_req_o     <= 1'b0;
      cfg_ext_write_o   <= 1'b0;
      cfg_ext_addr_o    <= {WORD_W{1'b0}};
      cfg_ext_bank_o    <= 1'b0;
      cfg_ext_wdata_o   <= 32'd0;
      cfg_ext_strb_o    <= 4'd0;
      cfg_ext_spy_q     <= 1'b0;
    end else begin
      apb_pready_o <= (apb_first & ~apb_go_ext) | apb_ext_done;

      // window access, the view is resolved to a bank here
      if (apb_go_ext) begin
        cfg_ext_req_o   <= 1'b1;
        cfg_ext_write_o <= apb_pwrite_i;
        cfg_ext_addr_o  <= apb_addr[2+:WORD_W];
        cfg_ext_bank_o  <= apb_in_hlut_active ? cfg_active_bank_i : ~cfg_active_bank_i;
        cfg_ext_wdata_o <= apb_pwdata_i;
        cfg_ext_strb_o  <= apb_pstrb_i;
        cfg_ext_spy_q   <= apb_in_spy;
      end

      // The unit has already written, so the second cycle writes no register.
      if (apb_ext_done) begin
        cfg_ext_req_o     <= 1'b0;
        apb_prdata_o      <= cfg_ext_write_o ? 32'd0 : ext_rdata_i;
        apb_write_q       <= 1'b0;
        apb_err_q         <= apb_ext_refused;
        apb_need_idle_q   <= 1'b0;
        apb_need_free_q   <= 1'b0;
        apb_need_nofire_q <= 1'b0;
      end

      if (apb_first && !apb_go_ext) begin
        apb_prdata_o      <= (apb_pwrite_i || !apb_mapped) ? 32'd0 : apb_rdata;
        apb_write_q       <= apb_pwrite_i;
        apb_err_q         <= apb_err_d;
        apb_need_idle_q   <= apb_pwrite_i & apb_need_idle;
        apb_need_free_q   <= apb_pwrite_i & apb_need_free;
        apb_need_nofire_q <= apb_pwrite_i & apb_need_nofire;
        cfg_wr_addr_o     <= apb_addr[2+:WORD_W];
        cfg_wr_data_o     <= apb_merged;
        cfg_wr_bits_o     <= apb_bits;
        cfg_wr_strb_o     <= apb_pstrb_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Second access cycle
  // --------------------------------------------------------------------------
  // ARMED and SHADOW_FREE can change under an access, so their rules are
  // applied in the cycle the write takes effect.
  wire apb_state_err = (apb_need_idle_q & cfg_armed_i) | (apb_need_free_q & ~cfg_shadow_free_i);

  // Only CONTROL with ARM set is refused while the commit fires. The enable
  // leaves that rule out, and the setup unit applies it to the CONTROL pulses
  // alone, so the commit compare reaches no other write.
  assign cfg_wr_fired_o = apb_need_nofire_q & cfg_commit_fire_i;

  assign apb_pslverr_o = apb_pready_o & (apb_err_q | apb_state_err | cfg_wr_fired_o);
  assign cfg_wr_en_o   = apb_pready_o & apb_write_q & ~apb_err_q & ~apb_state_err;

endmodule
