// ============================================================================
// epc_regs.vh : APB register map
// ============================================================================

localparam integer EPC_APB_ADDR_W        = 16;

// ---------------------------------------------------------------------------
// Global control, setup and status
// ---------------------------------------------------------------------------
localparam [15:0] EPC_REG_ID             = 16'h0000;
localparam [15:0] EPC_REG_VERSION        = 16'h0004;
localparam [15:0] EPC_REG_CONTROL        = 16'h0008;
localparam [15:0] EPC_REG_STATUS         = 16'h000C;
localparam [15:0] EPC_REG_COMMIT_BX      = 16'h0010;
localparam [15:0] EPC_REG_ORBIT_LEN      = 16'h0014;
localparam [15:0] EPC_REG_BCR_OFFSET     = 16'h0018;
localparam [15:0] EPC_REG_DELAY          = 16'h001C;
localparam [15:0] EPC_REG_IRQ_STATUS     = 16'h0020;
localparam [15:0] EPC_REG_IRQ_ENABLE     = 16'h0024;
localparam [15:0] EPC_REG_PARITY_STATUS  = 16'h0028;
localparam [15:0] EPC_REG_BCR_ERRORS     = 16'h002C;

// spy, inject and monitor
localparam [15:0] EPC_REG_SPY_CTRL       = 16'h0040;
localparam [15:0] EPC_REG_SPY_TRIGGER_BX = 16'h0044;
localparam [15:0] EPC_REG_SPY_POST       = 16'h0048;
localparam [15:0] EPC_REG_SPY_INJECT     = 16'h004C;
localparam [15:0] EPC_REG_SPY_ADDR       = 16'h0050;
localparam [15:0] EPC_REG_SPY_STATUS     = 16'h0054;
localparam [15:0] EPC_REG_SPY_CRC_KEEP   = 16'h0058;
localparam [15:0] EPC_REG_SPY_GAP        = 16'h005C;
localparam [15:0] EPC_REG_SPY_DATA0      = 16'h0060;
localparam integer EPC_SPY_DATA_WORDS    = 8;
localparam [15:0] EPC_REG_MON_CTRL       = 16'h0080;
localparam [15:0] EPC_REG_MON_THRESHOLD  = 16'h0084;
localparam [15:0] EPC_REG_MON_COUNT0     = 16'h00A0;
localparam integer EPC_MON_COUNT_WORDS   = 8;

// ---------------------------------------------------------------------------
// Per physical lane, base + lane * stride
// ---------------------------------------------------------------------------
localparam [15:0] EPC_REG_LANE_BASE      = 16'h0100;
localparam [15:0] EPC_REG_LANE_STRIDE    = 16'h0020;
localparam [15:0] EPC_LANE_LATENCY       = 16'h0000;
localparam [15:0] EPC_LANE_CTRL          = 16'h0004;
localparam [15:0] EPC_LANE_STATUS        = 16'h0008;
localparam [15:0] EPC_LANE_CNT_CRC       = 16'h000C;
localparam [15:0] EPC_LANE_CNT_BX        = 16'h0010;
localparam [15:0] EPC_LANE_CNT_LOCK_LOSS = 16'h0014;
localparam [15:0] EPC_LANE_CNT_FAILOVER  = 16'h0018;

// ---------------------------------------------------------------------------
// Banked configuration, shadow view (read-write) and active view (read-only)
// ---------------------------------------------------------------------------
localparam [15:0] EPC_BANK_SHADOW_BASE   = 16'h1000;
localparam [15:0] EPC_BANK_ACTIVE_BASE   = 16'h2000;
localparam [15:0] EPC_BANK_SIZE          = 16'h0400;
localparam [15:0] EPC_BK_MODE            = 16'h0000;
localparam [15:0] EPC_BK_FRACTION        = 16'h0004;
localparam [15:0] EPC_BK_LANE_ENABLE     = 16'h0008;
localparam [15:0] EPC_BK_SPARE           = 16'h000C;
localparam [15:0] EPC_BK_OUT_LANE_ID     = 16'h0010;
localparam [15:0] EPC_BK_SOURCE_KIND     = 16'h0014;
localparam [15:0] EPC_BK_SEL_SLOT0       = 16'h0020;
localparam integer EPC_NUM_SEL_SLOTS     = 3;
localparam [15:0] EPC_BK_PI0_CTRL        = 16'h0030;
localparam [15:0] EPC_BK_PI0_MASS_LO     = 16'h0034;
localparam [15:0] EPC_BK_PI0_MASS_HI     = 16'h0038;
localparam [15:0] EPC_BK_REMAP0          = 16'h0080;
localparam [15:0] EPC_BK_ROUTE0          = 16'h0100;
localparam integer EPC_NUM_ROUTE_WORDS   = 32;
localparam [15:0] EPC_BK_ADJ0            = 16'h0200;
localparam integer EPC_NUM_ADJ_WORDS     = 32;
localparam [15:0] EPC_BK_PID_LUT0        = 16'h0300;
localparam integer EPC_NUM_PID_WORDS     = 16;
localparam integer EPC_PID_ENTRIES       = 256;

// HCAL match LUT window, four slots of 128 rows per bank
localparam [15:0] EPC_HLUT_SHADOW_BASE   = 16'h4000;
localparam [15:0] EPC_HLUT_ACTIVE_BASE   = 16'h6000;
localparam [15:0] EPC_HLUT_SLOT_STRIDE   = 16'h0200;
localparam [15:0] EPC_HLUT_SIZE          = 16'h0800;
localparam integer EPC_HLUT_SLOTS        = 4;
localparam integer EPC_HLUT_ROWS         = 128;

// ---------------------------------------------------------------------------
// Field positions and values
// ---------------------------------------------------------------------------
localparam [31:0] EPC_ID_VALUE           = 32'h4550_4330;
localparam [31:0] EPC_VERSION_VALUE      = 32'h0001_0100;

// CONTROL, write-one pulses
localparam integer EPC_CTRL_ARM          = 0;
localparam integer EPC_CTRL_DISARM       = 1;
localparam integer EPC_CTRL_PARITY_INJ   = 2;
localparam integer EPC_CTRL_FAILOVER_CLR = 3;
localparam integer EPC_CTRL_COUNTER_CLR  = 4;

// STATUS
localparam integer EPC_STAT_ARMED        = 0;
localparam integer EPC_STAT_SHADOW_FREE  = 1;
localparam integer EPC_STAT_ACTIVE_BANK  = 2;
localparam integer EPC_STAT_BX_SYNCED    = 3;
localparam integer EPC_STAT_EPOCH_LSB    = 4;
localparam integer EPC_STAT_OUT_EPOCH_LSB = 8;
localparam integer EPC_STAT_PARITY_INJ   = 12;

// DELAY
localparam integer EPC_DLY_H_LEFT_LSB    = 0;
localparam integer EPC_DLY_H_DOWN_LSB    = 8;
localparam integer EPC_DLY_ALIGN_LSB     = 16;
localparam integer EPC_DLY_PHASE_LSB     = 24;

// IRQ_STATUS and IRQ_ENABLE
localparam integer EPC_IRQ_PARITY        = 0;
localparam integer EPC_IRQ_BCR_ERROR     = 1;
localparam integer EPC_IRQ_LOCK_LOSS     = 2;
localparam integer EPC_IRQ_COMMIT        = 3;
localparam integer EPC_IRQ_W             = 4;

// PARITY_STATUS
localparam integer EPC_PAR_VALID         = 0;
localparam integer EPC_PAR_LUT_LSB       = 1;
localparam integer EPC_PAR_BANK          = 4;
localparam integer EPC_PAR_ADDR_LSB      = 8;
localparam [2:0]  EPC_LUT_PID            = 3'd0;
localparam [2:0]  EPC_LUT_HCAL0          = 3'd1;

// MODE
localparam integer EPC_MODE_CHIP_LSB     = 0;
localparam integer EPC_MODE_CLUSTER3     = 2;
localparam integer EPC_MODE_ERASE        = 3;
localparam integer EPC_MODE_POLARITY     = 4;
localparam integer EPC_MODE_FAILOVER     = 5;

// SPARE
localparam integer EPC_SPARE_ENABLE      = 8;

// SEL_SLOT
localparam integer EPC_SLOT_MIN_ET_LSB   = 0;
localparam integer EPC_SLOT_TYPE_LSB     = 16;
localparam integer EPC_SLOT_COUNT_LSB    = 20;
localparam integer EPC_SLOT_COUNT_MAX    = 4;

// PI0_CTRL, PI0_MASS_LO and PI0_MASS_HI
localparam integer EPC_PI0_MIN_ET_LSB    = 0;
localparam integer EPC_PI0_ENABLE        = 16;

// SPY_CTRL, SPY_ADDR, SPY_STATUS and SPY_GAP
localparam integer EPC_SPY_CTRL_CAPTURE_SHIFT     = 0;
localparam integer EPC_SPY_CTRL_PLAYBACK_SHIFT    = 1;
localparam integer EPC_SPY_ADDR_ROW_SHIFT         = 0;
localparam integer EPC_SPY_ADDR_RAM_SHIFT         = 8;
localparam integer EPC_SPY_RAM_OUTPUT             = 3;
localparam integer EPC_SPY_STATUS_CAPTURING_SHIFT = 0;
localparam integer EPC_SPY_STATUS_TRIGGERED_SHIFT = 1;
localparam integer EPC_SPY_STATUS_WRAPPED_SHIFT   = 2;
localparam integer EPC_SPY_STATUS_PLAYING_SHIFT   = 3;
localparam integer EPC_SPY_STATUS_START_SHIFT     = 8;
localparam integer EPC_SPY_STATUS_END_SHIFT       = 16;
localparam integer EPC_SPY_GAP_FIRST_SHIFT        = 0;
localparam integer EPC_SPY_GAP_LAST_SHIFT         = 8;
localparam integer EPC_SPY_GAP_LANE_SHIFT         = 16;
localparam integer EPC_SPY_GAP_ENABLE_SHIFT       = 31;
localparam integer EPC_SPY_ROWS                   = 256;
localparam integer EPC_SPY_PLAY_ROWS              = 250;

// MON_CTRL
localparam integer EPC_MON_CTRL_SNAPSHOT_SHIFT    = 0;
localparam integer EPC_MON_CTRL_CLEAR_SHIFT       = 1;

// LANE_LATENCY and LANE_STATUS
localparam integer EPC_LAT_CYCLES_LSB    = 0;
localparam integer EPC_LAT_CROSS_LSB     = 4;
localparam integer EPC_LSTAT_SYNC_LSB    = 0;
localparam integer EPC_LSTAT_LAT_LSB     = 16;

// ---------------------------------------------------------------------------
// Reset values
// ---------------------------------------------------------------------------
localparam [11:0] EPC_RST_ORBIT_LEN      = 12'd3564;
localparam [4:0]  EPC_RST_H_LEFT         = 5'd1;
localparam [4:0]  EPC_RST_H_DOWN         = 5'd2;
localparam [4:0]  EPC_RST_ALIGN          = 5'd4;
localparam [3:0]  EPC_RST_PHASE          = 4'd0;
localparam [4:0]  EPC_RST_SPARE          = 5'd23;
