// ============================================================================
// epc_cfg_setup.v : setup, control, status and lane registers
// ============================================================================

module epc_cfg_setup (
    input  wire         clk,
    input  wire         rst_n,
    // register access
    input  wire [ 13:0] cfg_rd_addr_i,
    output reg  [ 31:0] cfg_rd_data_o,
    input  wire         cfg_wr_en_i,
    input  wire         cfg_wr_fired_i,
    input  wire [ 13:0] cfg_wr_addr_i,
    // Reserved bits are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 31:0] cfg_wr_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] cfg_wr_bits_i,
    // commit state
    input  wire         cfg_armed_i,
    input  wire         cfg_shadow_free_i,
    input  wire [  3:0] cfg_epoch_i,
    input  wire         cfg_commit_fire_i,
    input  wire         cfg_parity_pending_i,
    output wire         cfg_arm_o,
    output wire         cfg_disarm_o,
    output wire         cfg_parity_inject_o,
    // setup registers
    output reg  [ 11:0] cfg_commit_bx_o,
    output reg  [ 11:0] cfg_orbit_len_o,
    output wire [311:0] cfg_orbit_copies_o,
    output reg  [ 11:0] cfg_bcr_offset_o,
    output reg  [  4:0] cfg_h_left_o,
    output reg  [  4:0] cfg_h_down_o,
    output reg  [  4:0] cfg_align_o,
    output reg  [  3:0] cfg_release_phase_o,
    output wire [383:0] cfg_lane_latency_o,
    output reg          cfg_setup_moved_o,
    output reg          cfg_delay_moved_o,
    // pulses
    output wire [ 23:0] cfg_force_hunt_o,
    output wire [ 95:0] cfg_cnt_clear_o,
    output wire         cfg_failover_clear_o,
    output reg          irq_o,
    // status sources
    input  wire         bxt_bcr_error_i,
    input  wire         bxt_synced_i,
    input  wire [  3:0] frm_out_epoch_i,
    input  wire [ 47:0] rx_sync_state_i,
    input  wire [383:0] rx_last_latency_i,
    input  wire [383:0] rx_cnt_crc_i,
    input  wire [383:0] rx_cnt_bx_i,
    input  wire [383:0] rx_cnt_lock_i,
    input  wire [ 23:0] rx_lock_loss_i,
    input  wire [383:0] aln_cnt_failover_i,
    input  wire         lut_parity_err_i,
    input  wire [  2:0] lut_parity_code_i,
    input  wire         lut_parity_bank_i,
    input  wire [  7:0] lut_parity_addr_i
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  localparam integer NL = EPC_NUM_LANES;
  localparam integer WORD_W = EPC_APB_ADDR_W - 2;
  localparam integer GLOBAL_WORD_W = 6;
  localparam integer LANE_REG_W = 3;
  localparam integer LAT_FIELD_W = EPC_LAT_CROSS_LSB + EPC_LAT_CROSS_W;
  localparam integer CNT_KINDS = 4;
  localparam integer FORCE_HUNT_BIT = 0;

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

  localparam integer LANE_BASE_INT = {16'd0, EPC_REG_LANE_BASE};
  localparam integer LANE_STRIDE_INT = {16'd0, EPC_REG_LANE_STRIDE};
  localparam integer LANE_END_INT = LANE_BASE_INT + NL * LANE_STRIDE_INT;
  localparam [15:0] LANE_END = LANE_END_INT[15:0];
  localparam [WORD_W-1:0] LANE_FIRST_WORD = EPC_REG_LANE_BASE[15:2];
  localparam [WORD_W-1:0] LANE_END_WORD = LANE_END[15:2];

  localparam [EPC_CNT_W-1:0] COUNT_MAX = {EPC_CNT_W{1'b1}};

  // --------------------------------------------------------------------------
  // Address fields
  // --------------------------------------------------------------------------
  localparam integer LANE_OFS_W = LANE_REG_W + EPC_LANE_IDX_W;

  localparam [LANE_OFS_W-1:0] LANE_FIRST_OFS = LANE_FIRST_WORD[LANE_OFS_W-1:0];

  wire [LANE_OFS_W-1:0] cfg_rd_lane_ofs = cfg_rd_addr_i[LANE_OFS_W-1:0] - LANE_FIRST_OFS;
  wire [LANE_OFS_W-1:0] cfg_wr_lane_ofs = cfg_wr_addr_i[LANE_OFS_W-1:0] - LANE_FIRST_OFS;

  wire cfg_rd_in_lane = (cfg_rd_addr_i >= LANE_FIRST_WORD) && (cfg_rd_addr_i < LANE_END_WORD);
  wire cfg_wr_global = cfg_wr_en_i && (cfg_wr_addr_i < LANE_FIRST_WORD);
  wire               cfg_wr_in_lane = cfg_wr_en_i && (cfg_wr_addr_i >= LANE_FIRST_WORD) &&
                                      (cfg_wr_addr_i < LANE_END_WORD);

  wire [LANE_REG_W-1:0] cfg_rd_lane_reg = cfg_rd_lane_ofs[LANE_REG_W-1:0];
  wire [EPC_LANE_IDX_W-1:0] cfg_rd_lane = cfg_rd_lane_ofs[LANE_REG_W+:EPC_LANE_IDX_W];
  wire [LANE_REG_W-1:0] cfg_wr_lane_reg = cfg_wr_lane_ofs[LANE_REG_W-1:0];
  wire [EPC_LANE_IDX_W-1:0] cfg_wr_lane = cfg_wr_lane_ofs[LANE_REG_W+:EPC_LANE_IDX_W];
  wire [GLOBAL_WORD_W-1:0] cfg_wr_word = cfg_wr_addr_i[GLOBAL_WORD_W-1:0];
  wire [GLOBAL_WORD_W-1:0] cfg_rd_word = cfg_rd_addr_i[GLOBAL_WORD_W-1:0];

  // A CONTROL write with ARM set that completes while the commit fires is
  // refused, and the write enable leaves that rule to this gate.
  wire cfg_wr_control = cfg_wr_global && (cfg_wr_word == GW_CONTROL) && !cfg_wr_fired_i;

  // --------------------------------------------------------------------------
  // Control pulses
  // --------------------------------------------------------------------------
  wire cfg_counter_clear = cfg_wr_control & cfg_wr_bits_i[EPC_CTRL_COUNTER_CLR];

  assign cfg_arm_o            = cfg_wr_control & cfg_wr_bits_i[EPC_CTRL_ARM];
  assign cfg_disarm_o         = cfg_wr_control & cfg_wr_bits_i[EPC_CTRL_DISARM];
  assign cfg_parity_inject_o  = cfg_wr_control & cfg_wr_bits_i[EPC_CTRL_PARITY_INJ];
  assign cfg_failover_clear_o = cfg_wr_control & cfg_wr_bits_i[EPC_CTRL_FAILOVER_CLR];

  // --------------------------------------------------------------------------
  // Setup registers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_commit_bx_o     <= {EPC_BX_W{1'b0}};
      cfg_orbit_len_o     <= EPC_RST_ORBIT_LEN;
      cfg_bcr_offset_o    <= {EPC_BX_W{1'b0}};
      cfg_h_left_o        <= EPC_RST_H_LEFT;
      cfg_h_down_o        <= EPC_RST_H_DOWN;
      cfg_align_o         <= EPC_RST_ALIGN;
      cfg_release_phase_o <= EPC_RST_PHASE;
    end else if (cfg_wr_global) begin
      case (cfg_wr_word)
        GW_COMMIT_BX:  cfg_commit_bx_o <= cfg_wr_data_i[EPC_BX_W-1:0];
        GW_ORBIT_LEN:  cfg_orbit_len_o <= cfg_wr_data_i[EPC_BX_W-1:0];
        GW_BCR_OFFSET: cfg_bcr_offset_o <= cfg_wr_data_i[EPC_BX_W-1:0];
        GW_DELAY: begin
          cfg_h_left_o        <= cfg_wr_data_i[EPC_DLY_H_LEFT_LSB+:EPC_DELAY_W];
          cfg_h_down_o        <= cfg_wr_data_i[EPC_DLY_H_DOWN_LSB+:EPC_DELAY_W];
          cfg_align_o         <= cfg_wr_data_i[EPC_DLY_ALIGN_LSB+:EPC_DELAY_W];
          cfg_release_phase_o <= cfg_wr_data_i[EPC_DLY_PHASE_LSB+:EPC_PHASE_W];
        end
        default:       ;
      endcase
    end
  end

  // Every reader of ORBIT_LEN outside this unit gets a copy written in the
  // same cycle, so no single net reaches all of them.
  genvar reader;
  generate
    for (reader = 0; reader < EPC_ORBIT_COPIES; reader = reader + 1) begin : g_orbit
      (* keep *) reg [EPC_BX_W-1:0] orbit_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          orbit_q <= EPC_RST_ORBIT_LEN;
        end else if (cfg_wr_global && cfg_wr_word == GW_ORBIT_LEN) begin
          orbit_q <= cfg_wr_data_i[EPC_BX_W-1:0];
        end
      end

      assign cfg_orbit_copies_o[reader*EPC_BX_W+:EPC_BX_W] = orbit_q;
    end
  endgenerate

  // A write that changes the orbit length or a delay field moves the timeline.
  wire [EPC_BX_W-1:0] cfg_wr_orbit = cfg_wr_data_i[EPC_BX_W-1:0];
  wire [EPC_DELAY_W-1:0] cfg_wr_h_left = cfg_wr_data_i[EPC_DLY_H_LEFT_LSB+:EPC_DELAY_W];
  wire [EPC_DELAY_W-1:0] cfg_wr_h_down = cfg_wr_data_i[EPC_DLY_H_DOWN_LSB+:EPC_DELAY_W];
  wire [EPC_DELAY_W-1:0] cfg_wr_align = cfg_wr_data_i[EPC_DLY_ALIGN_LSB+:EPC_DELAY_W];
  wire [EPC_PHASE_W-1:0] cfg_wr_phase = cfg_wr_data_i[EPC_DLY_PHASE_LSB+:EPC_PHASE_W];

  always @(*) begin
    cfg_delay_moved_o = 1'b0;
    if (cfg_wr_global && cfg_wr_word == GW_DELAY) begin
      cfg_delay_moved_o = (cfg_wr_h_left != cfg_h_left_o) || (cfg_wr_h_down != cfg_h_down_o) ||
          (cfg_wr_align != cfg_align_o) || (cfg_wr_phase != cfg_release_phase_o);
    end
    cfg_setup_moved_o = cfg_delay_moved_o;
    if (cfg_wr_global && cfg_wr_word == GW_ORBIT_LEN) begin
      cfg_setup_moved_o = (cfg_wr_orbit != cfg_orbit_len_o);
    end
  end

  // --------------------------------------------------------------------------
  // Per-lane latency and pulses
  // --------------------------------------------------------------------------
  reg [NL*LAT_FIELD_W-1:0] cfg_latency_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_latency_q <= {NL * LAT_FIELD_W{1'b0}};
    end else if (cfg_wr_in_lane && cfg_wr_lane_reg == LW_LATENCY) begin
      cfg_latency_q[cfg_wr_lane*LAT_FIELD_W+:LAT_FIELD_W] <= cfg_wr_data_i[LAT_FIELD_W-1:0];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      wire cfg_lane_hit = cfg_wr_in_lane && (cfg_wr_lane == lane);

      assign cfg_lane_latency_o[lane*EPC_LAT_W+:EPC_LAT_W] = {
        {(EPC_LAT_W - LAT_FIELD_W) {1'b0}}, cfg_latency_q[lane*LAT_FIELD_W+:LAT_FIELD_W]
      };

      assign cfg_force_hunt_o[lane] = cfg_lane_hit && (cfg_wr_lane_reg == LW_CTRL) &&
          cfg_wr_bits_i[FORCE_HUNT_BIT];

      // any write clears a counter, whatever its data and strobes
      assign cfg_cnt_clear_o[lane*CNT_KINDS+0] = cfg_counter_clear ||
          (cfg_lane_hit && cfg_wr_lane_reg == LW_CNT_CRC);
      assign cfg_cnt_clear_o[lane*CNT_KINDS+1] = cfg_counter_clear ||
          (cfg_lane_hit && cfg_wr_lane_reg == LW_CNT_BX);
      assign cfg_cnt_clear_o[lane*CNT_KINDS+2] = cfg_counter_clear ||
          (cfg_lane_hit && cfg_wr_lane_reg == LW_CNT_LOCK);
      assign cfg_cnt_clear_o[lane*CNT_KINDS+3] = cfg_counter_clear ||
          (cfg_lane_hit && cfg_wr_lane_reg == LW_CNT_FAILOVER);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  reg  [EPC_IRQ_W-1:0] cfg_irq_status_q;
  reg  [EPC_IRQ_W-1:0] cfg_irq_enable_q;
  reg  [EPC_IRQ_W-1:0] cfg_irq_event;
  reg  [EPC_IRQ_W-1:0] cfg_irq_status_d;
  reg  [EPC_IRQ_W-1:0] cfg_irq_enable_d;

  wire                 cfg_wr_irq_status = cfg_wr_global && (cfg_wr_word == GW_IRQ_STATUS);
  wire                 cfg_wr_irq_enable = cfg_wr_global && (cfg_wr_word == GW_IRQ_ENABLE);

  // a new event wins over a clear in the same cycle
  always @(*) begin
    cfg_irq_event                    = {EPC_IRQ_W{1'b0}};
    cfg_irq_event[EPC_IRQ_PARITY]    = lut_parity_err_i;
    cfg_irq_event[EPC_IRQ_BCR_ERROR] = bxt_bcr_error_i;
    cfg_irq_event[EPC_IRQ_LOCK_LOSS] = |rx_lock_loss_i;
    cfg_irq_event[EPC_IRQ_COMMIT]    = cfg_commit_fire_i;

    cfg_irq_status_d                 = cfg_irq_status_q;
    if (cfg_wr_irq_status) begin
      cfg_irq_status_d = cfg_irq_status_d & ~cfg_wr_bits_i[EPC_IRQ_W-1:0];
    end
    cfg_irq_status_d = cfg_irq_status_d | cfg_irq_event;

    cfg_irq_enable_d = cfg_wr_irq_enable ? cfg_wr_data_i[EPC_IRQ_W-1:0] : cfg_irq_enable_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_irq_status_q <= {EPC_IRQ_W{1'b0}};
      cfg_irq_enable_q <= {EPC_IRQ_W{1'b0}};
      irq_o            <= 1'b0;
    end else begin
      cfg_irq_status_q <= cfg_irq_status_d;
      cfg_irq_enable_q <= cfg_irq_enable_d;
      irq_o            <= |(cfg_irq_status_d & cfg_irq_enable_d);
    end
  end

  // --------------------------------------------------------------------------
  // Parity status
  // --------------------------------------------------------------------------
  reg cfg_par_valid_q;
  reg [2:0] cfg_par_lut_q;
  reg cfg_par_bank_q;
  reg [7:0] cfg_par_addr_q;

  wire       cfg_par_clear = cfg_wr_global && (cfg_wr_word == GW_PARITY_STATUS) &&
                             cfg_wr_bits_i[EPC_PAR_VALID];

  // first error sticks, and an error meeting a clear is recorded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_par_valid_q <= 1'b0;
      cfg_par_lut_q   <= 3'd0;
      cfg_par_bank_q  <= 1'b0;
      cfg_par_addr_q  <= 8'd0;
    end else if (lut_parity_err_i && (!cfg_par_valid_q || cfg_par_clear)) begin
      cfg_par_valid_q <= 1'b1;
      cfg_par_lut_q   <= lut_parity_code_i;
      cfg_par_bank_q  <= lut_parity_bank_i;
      cfg_par_addr_q  <= lut_parity_addr_i;
    end else if (cfg_par_clear) begin
      cfg_par_valid_q <= 1'b0;
      cfg_par_lut_q   <= 3'd0;
      cfg_par_bank_q  <= 1'b0;
      cfg_par_addr_q  <= 8'd0;
    end
  end

  // --------------------------------------------------------------------------
  // BCR error counter
  // --------------------------------------------------------------------------
  reg [EPC_CNT_W-1:0] cfg_bcr_errors_q;

  wire cfg_bcr_clear = cfg_counter_clear || (cfg_wr_global && cfg_wr_word == GW_BCR_ERRORS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bcr_errors_q <= {EPC_CNT_W{1'b0}};
    end else if (cfg_bcr_clear) begin
      cfg_bcr_errors_q <= {EPC_CNT_W{1'b0}};
    end else if (bxt_bcr_error_i && cfg_bcr_errors_q != COUNT_MAX) begin
      cfg_bcr_errors_q <= cfg_bcr_errors_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read mux
  // --------------------------------------------------------------------------
  reg [31:0] cfg_global_rdata;
  reg [31:0] cfg_lane_rdata;

  always @(*) begin
    cfg_global_rdata = 32'd0;
    case (cfg_rd_word)
      GW_ID:         cfg_global_rdata = EPC_ID_VALUE;
      GW_VERSION:    cfg_global_rdata = EPC_VERSION_VALUE;
      GW_STATUS: begin
        cfg_global_rdata[EPC_STAT_ARMED]                      = cfg_armed_i;
        cfg_global_rdata[EPC_STAT_SHADOW_FREE]                = cfg_shadow_free_i;
        cfg_global_rdata[EPC_STAT_ACTIVE_BANK]                = cfg_epoch_i[0];
        cfg_global_rdata[EPC_STAT_BX_SYNCED]                  = bxt_synced_i;
        cfg_global_rdata[EPC_STAT_EPOCH_LSB+:EPC_EPOCH_W]     = cfg_epoch_i;
        cfg_global_rdata[EPC_STAT_OUT_EPOCH_LSB+:EPC_EPOCH_W] = frm_out_epoch_i;
        cfg_global_rdata[EPC_STAT_PARITY_INJ]                 = cfg_parity_pending_i;
      end
      GW_COMMIT_BX:  cfg_global_rdata[EPC_BX_W-1:0] = cfg_commit_bx_o;
      GW_ORBIT_LEN:  cfg_global_rdata[EPC_BX_W-1:0] = cfg_orbit_len_o;
      GW_BCR_OFFSET: cfg_global_rdata[EPC_BX_W-1:0] = cfg_bcr_offset_o;
      GW_DELAY: begin
        cfg_global_rdata[EPC_DLY_H_LEFT_LSB+:EPC_DELAY_W] = cfg_h_left_o;
        cfg_global_rdata[EPC_DLY_H_DOWN_LSB+:EPC_DELAY_W] = cfg_h_down_o;
        cfg_global_rdata[EPC_DLY_ALIGN_LSB+:EPC_DELAY_W]  = cfg_align_o;
        cfg_global_rdata[EPC_DLY_PHASE_LSB+:EPC_PHASE_W]  = cfg_release_phase_o;
      end
      GW_IRQ_STATUS: cfg_global_rdata[EPC_IRQ_W-1:0] = cfg_irq_status_q;
      GW_IRQ_ENABLE: cfg_global_rdata[EPC_IRQ_W-1:0] = cfg_irq_enable_q;
      GW_PARITY_STATUS: begin
        cfg_global_rdata[EPC_PAR_VALID]       = cfg_par_valid_q;
        cfg_global_rdata[EPC_PAR_LUT_LSB+:3]  = cfg_par_lut_q;
        cfg_global_rdata[EPC_PAR_BANK]        = cfg_par_bank_q;
        cfg_global_rdata[EPC_PAR_ADDR_LSB+:8] = cfg_par_addr_q;
      end
      GW_BCR_ERRORS: cfg_global_rdata[EPC_CNT_W-1:0] = cfg_bcr_errors_q;
      default:       ;
    endcase
  end

  // lane first, then register
  wire [LAT_FIELD_W-1:0] cfg_rd_latency = cfg_latency_q[cfg_rd_lane*LAT_FIELD_W+:LAT_FIELD_W];
  wire [            1:0] cfg_rd_sync = rx_sync_state_i[cfg_rd_lane*2+:2];
  wire [  EPC_LAT_W-1:0] cfg_rd_last_lat = rx_last_latency_i[cfg_rd_lane*EPC_LAT_W+:EPC_LAT_W];
  wire [  EPC_CNT_W-1:0] cfg_rd_cnt_crc = rx_cnt_crc_i[cfg_rd_lane*EPC_CNT_W+:EPC_CNT_W];
  wire [  EPC_CNT_W-1:0] cfg_rd_cnt_bx = rx_cnt_bx_i[cfg_rd_lane*EPC_CNT_W+:EPC_CNT_W];
  wire [  EPC_CNT_W-1:0] cfg_rd_cnt_lock = rx_cnt_lock_i[cfg_rd_lane*EPC_CNT_W+:EPC_CNT_W];
  wire [  EPC_CNT_W-1:0] cfg_rd_cnt_fail = aln_cnt_failover_i[cfg_rd_lane*EPC_CNT_W+:EPC_CNT_W];

  always @(*) begin
    cfg_lane_rdata = 32'd0;
    case (cfg_rd_lane_reg)
      LW_LATENCY:      cfg_lane_rdata[LAT_FIELD_W-1:0] = cfg_rd_latency;
      LW_STATUS: begin
        cfg_lane_rdata[EPC_LSTAT_SYNC_LSB+:2]        = cfg_rd_sync;
        cfg_lane_rdata[EPC_LSTAT_LAT_LSB+:EPC_LAT_W] = cfg_rd_last_lat;
      end
      LW_CNT_CRC:      cfg_lane_rdata[EPC_CNT_W-1:0] = cfg_rd_cnt_crc;
      LW_CNT_BX:       cfg_lane_rdata[EPC_CNT_W-1:0] = cfg_rd_cnt_bx;
      LW_CNT_LOCK:     cfg_lane_rdata[EPC_CNT_W-1:0] = cfg_rd_cnt_lock;
      LW_CNT_FAILOVER: cfg_lane_rdata[EPC_CNT_W-1:0] = cfg_rd_cnt_fail;
      default:         ;
    endcase
  end

  always @(*) begin
    if (cfg_rd_in_lane) begin
      cfg_rd_data_o = cfg_lane_rdata;
    end else if (cfg_rd_addr_i < LANE_FIRST_WORD) begin
      cfg_rd_data_o = cfg_global_rdata;
    end else begin
      cfg_rd_data_o = 32'd0;
    end
  end

endmodule
