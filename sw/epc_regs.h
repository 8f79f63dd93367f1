// ============================================================================
// epc_regs.h : Epicenter-L0CALO register map for software
// ============================================================================

#ifndef EPC_REGS_H
#define EPC_REGS_H

// Byte addresses on the APB bus, all registers 32 bits wide.
// Masks are given in register position.

#define EPC_APB_ADDR_W                      16
#define EPC_NUM_LANES                       24

// ---------------------------------------------------------------------------
// Global control, setup and status
// ---------------------------------------------------------------------------
#define EPC_REG_ID                          0x0000u
#define EPC_REG_VERSION                     0x0004u
#define EPC_REG_CONTROL                     0x0008u
#define EPC_REG_STATUS                      0x000Cu
#define EPC_REG_COMMIT_BX                   0x0010u
#define EPC_REG_ORBIT_LEN                   0x0014u
#define EPC_REG_BCR_OFFSET                  0x0018u
#define EPC_REG_DELAY                       0x001Cu
#define EPC_REG_IRQ_STATUS                  0x0020u
#define EPC_REG_IRQ_ENABLE                  0x0024u
#define EPC_REG_PARITY_STATUS               0x0028u
#define EPC_REG_BCR_ERRORS                  0x002Cu

// spy, inject and monitor
#define EPC_REG_SPY_CTRL                    0x0040u
#define EPC_REG_SPY_TRIGGER_BX              0x0044u
#define EPC_REG_SPY_POST                    0x0048u
#define EPC_REG_SPY_INJECT                  0x004Cu
#define EPC_REG_SPY_ADDR                    0x0050u
#define EPC_REG_SPY_STATUS                  0x0054u
#define EPC_REG_SPY_CRC_KEEP                0x0058u
#define EPC_REG_SPY_GAP                     0x005Cu
#define EPC_REG_SPY_DATA0                   0x0060u
#define EPC_SPY_DATA_WORDS                  8
#define EPC_REG_MON_CTRL                    0x0080u
#define EPC_REG_MON_THRESHOLD               0x0084u
#define EPC_REG_MON_COUNT0                  0x00A0u
#define EPC_MON_COUNT_WORDS                 8

// reset values
#define EPC_ID_VALUE                        0x45504330u
#define EPC_VERSION_VALUE                   0x00010100u
#define EPC_ID_RESET                        0x45504330u
#define EPC_VERSION_RESET                   0x00010100u
#define EPC_CONTROL_RESET                   0x00000000u
#define EPC_STATUS_RESET                    0x00000002u
#define EPC_COMMIT_BX_RESET                 0x00000000u
#define EPC_ORBIT_LEN_RESET                 0x00000DECu
#define EPC_BCR_OFFSET_RESET                0x00000000u
#define EPC_DELAY_RESET                     0x00040201u
#define EPC_IRQ_STATUS_RESET                0x00000000u
#define EPC_IRQ_ENABLE_RESET                0x00000000u
#define EPC_PARITY_STATUS_RESET             0x00000000u
#define EPC_BCR_ERRORS_RESET                0x00000000u
#define EPC_SPY_CTRL_RESET                  0x00000000u
#define EPC_SPY_TRIGGER_BX_RESET            0x00000000u
#define EPC_SPY_POST_RESET                  0x00000000u
#define EPC_SPY_INJECT_RESET                0x00000000u
#define EPC_SPY_ADDR_RESET                  0x00000000u
#define EPC_SPY_STATUS_RESET                0x00000000u
#define EPC_SPY_CRC_KEEP_RESET              0x00000000u
#define EPC_SPY_GAP_RESET                   0x00000000u
#define EPC_SPY_DATA_RESET                  0x00000000u
#define EPC_MON_CTRL_RESET                  0x00000000u
#define EPC_MON_THRESHOLD_RESET             0x00000000u
#define EPC_MON_COUNT_RESET                 0x00000000u

// CONTROL, write-one pulses
#define EPC_CONTROL_ARM_SHIFT               0
#define EPC_CONTROL_ARM_MASK                0x00000001u
#define EPC_CONTROL_DISARM_SHIFT            1
#define EPC_CONTROL_DISARM_MASK             0x00000002u
#define EPC_CONTROL_PARITY_INJECT_SHIFT     2
#define EPC_CONTROL_PARITY_INJECT_MASK      0x00000004u
#define EPC_CONTROL_FAILOVER_CLEAR_SHIFT    3
#define EPC_CONTROL_FAILOVER_CLEAR_MASK     0x00000008u
#define EPC_CONTROL_COUNTER_CLEAR_SHIFT     4
#define EPC_CONTROL_COUNTER_CLEAR_MASK      0x00000010u

// STATUS
#define EPC_STATUS_ARMED_SHIFT              0
#define EPC_STATUS_ARMED_MASK               0x00000001u
#define EPC_STATUS_SHADOW_FREE_SHIFT        1
#define EPC_STATUS_SHADOW_FREE_MASK         0x00000002u
#define EPC_STATUS_ACTIVE_BANK_SHIFT        2
#define EPC_STATUS_ACTIVE_BANK_MASK         0x00000004u
#define EPC_STATUS_BX_SYNCED_SHIFT          3
#define EPC_STATUS_BX_SYNCED_MASK           0x00000008u
#define EPC_STATUS_EPOCH_SHIFT              4
#define EPC_STATUS_EPOCH_MASK               0x000000F0u
#define EPC_STATUS_OUT_EPOCH_SHIFT          8
#define EPC_STATUS_OUT_EPOCH_MASK           0x00000F00u
#define EPC_STATUS_PARITY_INJECT_SHIFT      12
#define EPC_STATUS_PARITY_INJECT_MASK       0x00001000u

// COMMIT_BX, ORBIT_LEN and BCR_OFFSET
#define EPC_COMMIT_BX_MASK                  0x00000FFFu
#define EPC_ORBIT_LEN_MASK                  0x00000FFFu
#define EPC_ORBIT_LEN_MIN                   64
#define EPC_ORBIT_LEN_MAX                   4095
#define EPC_BCR_OFFSET_MASK                 0x00000FFFu

// DELAY
#define EPC_DELAY_H_LEFT_SHIFT              0
#define EPC_DELAY_H_LEFT_MASK               0x0000001Fu
#define EPC_DELAY_H_DOWN_SHIFT              8
#define EPC_DELAY_H_DOWN_MASK               0x00001F00u
#define EPC_DELAY_ALIGN_SHIFT               16
#define EPC_DELAY_ALIGN_MASK                0x001F0000u
#define EPC_DELAY_RELEASE_PHASE_SHIFT       24
#define EPC_DELAY_RELEASE_PHASE_MASK        0x0F000000u

// IRQ_STATUS, write one to clear, IRQ_ENABLE bit for bit
#define EPC_IRQ_STATUS_PARITY_SHIFT         0
#define EPC_IRQ_STATUS_PARITY_MASK          0x00000001u
#define EPC_IRQ_STATUS_BCR_ERROR_SHIFT      1
#define EPC_IRQ_STATUS_BCR_ERROR_MASK       0x00000002u
#define EPC_IRQ_STATUS_LOCK_LOSS_SHIFT      2
#define EPC_IRQ_STATUS_LOCK_LOSS_MASK       0x00000004u
#define EPC_IRQ_STATUS_COMMIT_SHIFT         3
#define EPC_IRQ_STATUS_COMMIT_MASK          0x00000008u
#define EPC_IRQ_ENABLE_MASK                 0x0000000Fu

// PARITY_STATUS, writing 1 to VALID clears all fields
#define EPC_PARITY_STATUS_VALID_SHIFT       0
#define EPC_PARITY_STATUS_VALID_MASK        0x00000001u
#define EPC_PARITY_STATUS_LUT_SHIFT         1
#define EPC_PARITY_STATUS_LUT_MASK          0x0000000Eu
#define EPC_PARITY_STATUS_BANK_SHIFT        4
#define EPC_PARITY_STATUS_BANK_MASK         0x00000010u
#define EPC_PARITY_STATUS_ADDR_SHIFT        8
#define EPC_PARITY_STATUS_ADDR_MASK         0x0000FF00u
#define EPC_LUT_PID                         0
#define EPC_LUT_HCAL0                       1

// BCR_ERRORS, saturating, any write clears
#define EPC_BCR_ERRORS_MASK                 0x0000FFFFu

// spy and monitor fields
#define EPC_SPY_CTRL_CAPTURE_SHIFT          0
#define EPC_SPY_CTRL_CAPTURE_MASK           0x00000001u
#define EPC_SPY_CTRL_PLAYBACK_SHIFT         1
#define EPC_SPY_CTRL_PLAYBACK_MASK          0x00000002u
#define EPC_SPY_TRIGGER_BX_MASK             0x00000FFFu
#define EPC_SPY_POST_MASK                   0x000000FFu
#define EPC_SPY_INJECT_MASK                 0x00FFFFFFu
#define EPC_SPY_ADDR_ROW_SHIFT              0
#define EPC_SPY_ADDR_ROW_MASK               0x000000FFu
#define EPC_SPY_ADDR_RAM_SHIFT              8
#define EPC_SPY_ADDR_RAM_MASK               0x00000300u
#define EPC_SPY_RAM_OUTPUT                  3
#define EPC_SPY_STATUS_CAPTURING_SHIFT      0
#define EPC_SPY_STATUS_CAPTURING_MASK       0x00000001u
#define EPC_SPY_STATUS_TRIGGERED_SHIFT      1
#define EPC_SPY_STATUS_TRIGGERED_MASK       0x00000002u
#define EPC_SPY_STATUS_WRAPPED_SHIFT        2
#define EPC_SPY_STATUS_WRAPPED_MASK         0x00000004u
#define EPC_SPY_STATUS_PLAYING_SHIFT        3
#define EPC_SPY_STATUS_PLAYING_MASK         0x00000008u
#define EPC_SPY_STATUS_START_SHIFT          8
#define EPC_SPY_STATUS_START_MASK           0x0000FF00u
#define EPC_SPY_STATUS_END_SHIFT            16
#define EPC_SPY_STATUS_END_MASK             0x00FF0000u
#define EPC_SPY_CRC_KEEP_MASK               0x00FFFFFFu
#define EPC_SPY_GAP_FIRST_SHIFT             0
#define EPC_SPY_GAP_FIRST_MASK              0x000000FFu
#define EPC_SPY_GAP_LAST_SHIFT              8
#define EPC_SPY_GAP_LAST_MASK               0x0000FF00u
#define EPC_SPY_GAP_LANE_SHIFT              16
#define EPC_SPY_GAP_LANE_MASK               0x001F0000u
#define EPC_SPY_GAP_ENABLE_SHIFT            31
#define EPC_SPY_GAP_ENABLE_MASK             0x80000000u
#define EPC_SPY_ROWS                        256
#define EPC_SPY_PLAY_ROWS                   250

// MON_CTRL, write-one pulses
#define EPC_MON_CTRL_SNAPSHOT_SHIFT         0
#define EPC_MON_CTRL_SNAPSHOT_MASK          0x00000001u
#define EPC_MON_CTRL_CLEAR_SHIFT            1
#define EPC_MON_CTRL_CLEAR_MASK             0x00000002u
#define EPC_MON_THRESHOLD_MASK              0x000000FFu

// ---------------------------------------------------------------------------
// Per physical lane, base + lane * stride + offset
// ---------------------------------------------------------------------------
#define EPC_REG_LANE_BASE                   0x0100u
#define EPC_REG_LANE_STRIDE                 0x0020u
#define EPC_LANE_LATENCY                    0x0000u
#define EPC_LANE_CTRL                       0x0004u
#define EPC_LANE_STATUS                     0x0008u
#define EPC_LANE_CNT_CRC                    0x000Cu
#define EPC_LANE_CNT_BX                     0x0010u
#define EPC_LANE_CNT_LOCK_LOSS              0x0014u
#define EPC_LANE_CNT_FAILOVER               0x0018u

// reset values
#define EPC_LANE_LATENCY_RESET              0x00000000u
#define EPC_LANE_CTRL_RESET                 0x00000000u
#define EPC_LANE_STATUS_RESET               0x00000000u
#define EPC_LANE_CNT_CRC_RESET              0x00000000u
#define EPC_LANE_CNT_BX_RESET               0x00000000u
#define EPC_LANE_CNT_LOCK_LOSS_RESET        0x00000000u
#define EPC_LANE_CNT_FAILOVER_RESET         0x00000000u

// LANE_LATENCY
#define EPC_LANE_LATENCY_CYCLES_SHIFT       0
#define EPC_LANE_LATENCY_CYCLES_MASK        0x0000000Fu
#define EPC_LANE_LATENCY_CROSSINGS_SHIFT    4
#define EPC_LANE_LATENCY_CROSSINGS_MASK     0x000003F0u

// LANE_CTRL, write-one pulse
#define EPC_LANE_CTRL_FORCE_HUNT_SHIFT      0
#define EPC_LANE_CTRL_FORCE_HUNT_MASK       0x00000001u

// LANE_STATUS
#define EPC_LANE_STATUS_SYNC_SHIFT          0
#define EPC_LANE_STATUS_SYNC_MASK           0x00000003u
#define EPC_LANE_STATUS_PHASE_SHIFT         16
#define EPC_LANE_STATUS_PHASE_MASK          0x000F0000u
#define EPC_LANE_STATUS_DISTANCE_SHIFT      20
#define EPC_LANE_STATUS_DISTANCE_MASK       0xFFF00000u
#define EPC_SYNC_HUNT                       0
#define EPC_SYNC_CONFIRM                    1
#define EPC_SYNC_LOCKED                     2

// lane counters, saturating, any write clears
#define EPC_LANE_CNT_MASK                   0x0000FFFFu

// ---------------------------------------------------------------------------
// Banked configuration, shadow view read-write, active view read-only
// ---------------------------------------------------------------------------
#define EPC_BANK_SHADOW_BASE                0x1000u
#define EPC_BANK_ACTIVE_BASE                0x2000u
#define EPC_BANK_SIZE                       0x0400u
#define EPC_BK_MODE                         0x0000u
#define EPC_BK_FRACTION                     0x0004u
#define EPC_BK_LANE_ENABLE                  0x0008u
#define EPC_BK_SPARE                        0x000Cu
#define EPC_BK_OUT_LANE_ID                  0x0010u
#define EPC_BK_SOURCE_KIND                  0x0014u
#define EPC_BK_SEL_SLOT0                    0x0020u
#define EPC_NUM_SEL_SLOTS                   3
#define EPC_BK_PI0_CTRL                     0x0030u
#define EPC_BK_PI0_MASS_LO                  0x0034u
#define EPC_BK_PI0_MASS_HI                  0x0038u
#define EPC_BK_REMAP0                       0x0080u
#define EPC_NUM_REMAP_WORDS                 24
#define EPC_BK_ROUTE0                       0x0100u
#define EPC_NUM_ROUTE_WORDS                 32
#define EPC_BK_ADJ0                         0x0200u
#define EPC_NUM_ADJ_WORDS                   32
#define EPC_BK_PID_LUT0                     0x0300u
#define EPC_NUM_PID_WORDS                   16
#define EPC_PID_ENTRIES                     256

// reset values, both banks (REMAP word l resets to l)
#define EPC_BK_MODE_RESET                   0x00000000u
#define EPC_BK_FRACTION_RESET               0x00000000u
#define EPC_BK_LANE_ENABLE_RESET            0x00000000u
#define EPC_BK_SPARE_RESET                  0x00000017u
#define EPC_BK_OUT_LANE_ID_RESET            0x00000000u
#define EPC_BK_SOURCE_KIND_RESET            0x00000000u
#define EPC_BK_SEL_SLOT_RESET               0x00000000u
#define EPC_BK_PI0_CTRL_RESET               0x00000000u
#define EPC_BK_PI0_MASS_LO_RESET            0x00000000u
#define EPC_BK_PI0_MASS_HI_RESET            0x00000000u
#define EPC_BK_ROUTE_RESET                  0x00000000u
#define EPC_BK_ADJ_RESET                    0xFFFFFFFFu
#define EPC_BK_PID_LUT_RESET                0x00000000u

// MODE
#define EPC_BK_MODE_CHIP_SHIFT              0
#define EPC_BK_MODE_CHIP_MASK               0x00000003u
#define EPC_BK_MODE_CLUSTER_3X3_SHIFT       2
#define EPC_BK_MODE_CLUSTER_3X3_MASK        0x00000004u
#define EPC_BK_MODE_ERASE_SHIFT             3
#define EPC_BK_MODE_ERASE_MASK              0x00000008u
#define EPC_BK_MODE_MAGNET_POLARITY_SHIFT   4
#define EPC_BK_MODE_MAGNET_POLARITY_MASK    0x00000010u
#define EPC_BK_MODE_FAILOVER_EN_SHIFT       5
#define EPC_BK_MODE_FAILOVER_EN_MASK        0x00000020u
#define EPC_CHIP_MODE_ECAL                  0
#define EPC_CHIP_MODE_HCAL                  1
#define EPC_CHIP_MODE_SELECTOR              2

// FRACTION, LANE_ENABLE and SOURCE_KIND
#define EPC_BK_FRACTION_MASK                0x0000003Fu
#define EPC_BK_LANE_ENABLE_MASK             0x00FFFFFFu
#define EPC_BK_SOURCE_KIND_MASK             0x0000FFFFu
#define EPC_SOURCE_ECAL                     0
#define EPC_SOURCE_HCAL                     1

// SPARE
#define EPC_BK_SPARE_LANE_SHIFT             0
#define EPC_BK_SPARE_LANE_MASK              0x0000001Fu
#define EPC_BK_SPARE_EN_SHIFT               8
#define EPC_BK_SPARE_EN_MASK                0x00000100u

// OUT_LANE_ID
#define EPC_BK_OUT_LANE_ID_MAXIMA_SHIFT     0
#define EPC_BK_OUT_LANE_ID_MAXIMA_MASK      0x0000001Fu
#define EPC_BK_OUT_LANE_ID_HALO_DOWN_SHIFT  8
#define EPC_BK_OUT_LANE_ID_HALO_DOWN_MASK   0x00001F00u
#define EPC_BK_OUT_LANE_ID_HALO_LEFT_SHIFT  16
#define EPC_BK_OUT_LANE_ID_HALO_LEFT_MASK   0x001F0000u
#define EPC_BK_OUT_LANE_ID_CANDIDATES_SHIFT 24
#define EPC_BK_OUT_LANE_ID_CANDIDATES_MASK  0x1F000000u

// SEL_SLOT
#define EPC_BK_SEL_SLOT_MIN_ET_SHIFT        0
#define EPC_BK_SEL_SLOT_MIN_ET_MASK         0x000003FFu
#define EPC_BK_SEL_SLOT_TYPE_SHIFT          16
#define EPC_BK_SEL_SLOT_TYPE_MASK           0x00030000u
#define EPC_BK_SEL_SLOT_COUNT_SHIFT         20
#define EPC_BK_SEL_SLOT_COUNT_MASK          0x00700000u
#define EPC_SEL_SLOT_COUNT_MAX              4
#define EPC_TYPE_PHOTON                     0
#define EPC_TYPE_ELECTRON                   1
#define EPC_TYPE_HADRON                     2
#define EPC_TYPE_PI0                        3

// PI0_CTRL, PI0_MASS_LO and PI0_MASS_HI
#define EPC_BK_PI0_CTRL_MIN_ET_SHIFT        0
#define EPC_BK_PI0_CTRL_MIN_ET_MASK         0x000003FFu
#define EPC_BK_PI0_CTRL_ENABLE_SHIFT        16
#define EPC_BK_PI0_CTRL_ENABLE_MASK         0x00010000u
#define EPC_BK_PI0_MASS_LO_MASK             0x7FFFFFFFu
#define EPC_BK_PI0_MASS_HI_MASK             0x7FFFFFFFu

// REMAP
#define EPC_BK_REMAP_LANE_MASK              0x0000001Fu

// ROUTE, word 4 * block + quadrant, one byte per slot
#define EPC_BK_ROUTE_SLOT_BITS              8
#define EPC_BK_ROUTE_INDEX_SHIFT            0
#define EPC_BK_ROUTE_INDEX_MASK             0x0000001Fu
#define EPC_BK_ROUTE_VALID_SHIFT            5
#define EPC_BK_ROUTE_VALID_MASK             0x00000020u

// ADJ, word per tower row
#define EPC_BK_ADJ_JOIN_RIGHT_SHIFT         0
#define EPC_BK_ADJ_JOIN_RIGHT_MASK          0x0000FFFFu
#define EPC_BK_ADJ_JOIN_UP_SHIFT            16
#define EPC_BK_ADJ_JOIN_UP_MASK             0xFFFF0000u

// PID_LUT, entry 16 * word + j in bits 2j+1:2j
#define EPC_BK_PID_ENTRIES_PER_WORD         16
#define EPC_BK_PID_ENTRY_BITS               2
#define EPC_BK_PID_PHOTON_MASK              0x1u
#define EPC_BK_PID_ELECTRON_MASK            0x2u

// ---------------------------------------------------------------------------
// HCAL match LUT window, row r of slot s at base + s * stride + 4 * r
// ---------------------------------------------------------------------------
#define EPC_HLUT_SHADOW_BASE                0x4000u
#define EPC_HLUT_ACTIVE_BASE                0x6000u
#define EPC_HLUT_SLOT_STRIDE                0x0200u
#define EPC_HLUT_SIZE                       0x0800u
#define EPC_HLUT_SLOTS                      4
#define EPC_HLUT_ROWS                       128

// ---------------------------------------------------------------------------
// Field positions under the names of the RTL include file
// ---------------------------------------------------------------------------
#define EPC_CTRL_ARM                        0
#define EPC_CTRL_DISARM                     1
#define EPC_CTRL_PARITY_INJ                 2
#define EPC_CTRL_FAILOVER_CLR               3
#define EPC_CTRL_COUNTER_CLR                4

#define EPC_STAT_ARMED                      0
#define EPC_STAT_SHADOW_FREE                1
#define EPC_STAT_ACTIVE_BANK                2
#define EPC_STAT_BX_SYNCED                  3
#define EPC_STAT_EPOCH_LSB                  4
#define EPC_STAT_OUT_EPOCH_LSB              8
#define EPC_STAT_PARITY_INJ                 12

#define EPC_DLY_H_LEFT_LSB                  0
#define EPC_DLY_H_DOWN_LSB                  8
#define EPC_DLY_ALIGN_LSB                   16
#define EPC_DLY_PHASE_LSB                   24

#define EPC_IRQ_PARITY                      0
#define EPC_IRQ_BCR_ERROR                   1
#define EPC_IRQ_LOCK_LOSS                   2
#define EPC_IRQ_COMMIT                      3
#define EPC_IRQ_W                           4

#define EPC_PAR_VALID                       0
#define EPC_PAR_LUT_LSB                     1
#define EPC_PAR_BANK                        4
#define EPC_PAR_ADDR_LSB                    8

#define EPC_MODE_CHIP_LSB                   0
#define EPC_MODE_CLUSTER3                   2
#define EPC_MODE_ERASE                      3
#define EPC_MODE_POLARITY                   4
#define EPC_MODE_FAILOVER                   5

#define EPC_SPARE_ENABLE                    8

#define EPC_SLOT_MIN_ET_LSB                 0
#define EPC_SLOT_TYPE_LSB                   16
#define EPC_SLOT_COUNT_LSB                  20
#define EPC_SLOT_COUNT_MAX                  4

#define EPC_PI0_MIN_ET_LSB                  0
#define EPC_PI0_ENABLE                      16

#define EPC_LAT_CYCLES_LSB                  0
#define EPC_LAT_CROSS_LSB                   4
#define EPC_LSTAT_SYNC_LSB                  0
#define EPC_LSTAT_LAT_LSB                   16

#define EPC_RST_ORBIT_LEN                   3564
#define EPC_RST_H_LEFT                      1
#define EPC_RST_H_DOWN                      2
#define EPC_RST_ALIGN                       4
#define EPC_RST_PHASE                       0
#define EPC_RST_SPARE                       23

#endif
