/* =============================================================================
 * prt_regs.h : Potto-RTS register map and descriptor layout
 * =============================================================================
 */

#ifndef PRT_REGS_H
#define PRT_REGS_H

/* =============================================================================
 * Register offsets, bytes
 * =============================================================================
 */

#define PRT_REG_ID             0x000u
#define PRT_REG_VERSION        0x004u
#define PRT_REG_CTRL           0x008u
#define PRT_REG_STATUS         0x00Cu
#define PRT_REG_DESC_ADDR_LO   0x010u
#define PRT_REG_DESC_ADDR_HI   0x014u
#define PRT_REG_DOORBELL       0x018u
#define PRT_REG_DESC_RESULT    0x01Cu
#define PRT_REG_SCENE_ACTIVE   0x020u
#define PRT_REG_SCENE_PENDING  0x024u
#define PRT_REG_IRQ_STATUS     0x028u
#define PRT_REG_IRQ_ENABLE     0x02Cu
#define PRT_REG_TRIG_CFG       0x030u
#define PRT_REG_ENV_HIGH       0x034u
#define PRT_REG_ENV_LOW        0x038u
#define PRT_REG_ENV_MIN_WIDTH  0x03Cu
#define PRT_REG_DC_CFG         0x040u
#define PRT_REG_AGC_TARGET     0x044u
#define PRT_REG_AGC_MANUAL     0x048u
#define PRT_REG_COUNTER(i)     (0x080u + 4u * (unsigned)(i))
#define PRT_REG_RECORD(i)      (0x100u + 4u * (unsigned)(i))
#define PRT_REG_LOG_STATUS     0x180u
#define PRT_REG_LOG_DATA_LO    0x184u
#define PRT_REG_LOG_DATA_HI    0x188u

#define PRT_ID_VALUE           0x50525453u
#define PRT_VERSION_VALUE      0x03010200u
#define PRT_VERSION_BUILD_M    0x80000000u

#define PRT_RECORD_WORDS       8u
#define PRT_LOG_DEPTH          64u

/* =============================================================================
 * Register fields
 * =============================================================================
 */

/* VERSION */
#define PRT_VERSION_MAJOR_SHIFT  16u
#define PRT_VERSION_MAJOR_MASK   0x00FF0000u
#define PRT_VERSION_MINOR_SHIFT  8u
#define PRT_VERSION_MINOR_MASK   0x0000FF00u
#define PRT_VERSION_MAJOR(v)     (((v) & PRT_VERSION_MAJOR_MASK) >> PRT_VERSION_MAJOR_SHIFT)
#define PRT_VERSION_MINOR(v)     (((v) & PRT_VERSION_MINOR_MASK) >> PRT_VERSION_MINOR_SHIFT)
#define PRT_VERSION_CAP_DOPPLER  0x01000000u
#define PRT_VERSION_CAP_CW       0x02000000u

/* CTRL */
#define PRT_CTRL_ENABLE          0x00000001u
#define PRT_CTRL_GATE_ENVELOPE   0x00000002u
#define PRT_CTRL_DC_ENABLE       0x00000004u
#define PRT_CTRL_AGC_MODE_SHIFT  8u
#define PRT_CTRL_AGC_MODE_MASK   0x00000300u
#define PRT_CTRL_NOISE_ENABLE    0x00000400u
#define PRT_CTRL_CLUTTER_ENABLE  0x00000800u

#define PRT_AGC_AUTO             0u
#define PRT_AGC_MANUAL           1u
#define PRT_AGC_FROZEN           2u

/* STATUS */
#define PRT_STATUS_RUNNING       0x01u
#define PRT_STATUS_SCENE_VALID   0x02u
#define PRT_STATUS_PENDING       0x04u
#define PRT_STATUS_FETCHING      0x08u
#define PRT_STATUS_BANK          0x10u
#define PRT_STATUS_IDLE          0x20u
#define PRT_STATUS_LOCK_LOST     0x40u
#define PRT_STATUS_BANK_FREE     0x80u

/* DESC_ADDR_HI, DOORBELL */
#define PRT_DESC_ADDR_HI_MASK    0x000000FFu
#define PRT_DESC_ADDR_ALIGN      16u
#define PRT_DOORBELL_RING        0x00000001u

/* DESC_RESULT */
#define PRT_DESC_RESULT_REASON_MASK  0x0000000Fu
#define PRT_DESC_RESULT_DONE         0x00000100u
#define PRT_DESC_RESULT_FETCHING     0x00000200u

/* IRQ_STATUS and IRQ_ENABLE */
#define PRT_IRQ_DESC_DONE        0x01u
#define PRT_IRQ_DESC_REJECT      0x02u
#define PRT_IRQ_RECORD           0x04u
#define PRT_IRQ_LOG              0x08u
#define PRT_IRQ_LOCK_LOST        0x10u
#define PRT_IRQ_LOG_OVERFLOW     0x20u
#define PRT_IRQ_ALL              0x3Fu

/* TRIG_CFG */
#define PRT_TRIG_GLITCH_SHIFT    0u
#define PRT_TRIG_GLITCH_MASK     0x0000000Fu
#define PRT_TRIG_MISSING_SHIFT   8u
#define PRT_TRIG_MISSING_MASK    0x00000F00u
#define PRT_TRIG_CFG_RESET       0x00000304u

/* ENV_HIGH, ENV_LOW, ENV_MIN_WIDTH, DC_CFG */
#define PRT_ENV_MASK             0x0000FFFFu
#define PRT_DC_SHIFT_MASK        0x0000000Fu

/* AGC_TARGET and AGC_MANUAL */
#define PRT_AGC_TARGET_MASK      0x00007FFFu
#define PRT_AGC_TARGET_RESET     0x00004000u
#define PRT_AGC_FINE_SHIFT       0u
#define PRT_AGC_FINE_MASK        0x0000FFFFu
#define PRT_AGC_SHIFT_SHIFT      16u
#define PRT_AGC_SHIFT_MASK       0x003F0000u
#define PRT_AGC_MANUAL_RESET     0x00118000u

/* LOG_STATUS and LOG_DATA_HI */
#define PRT_LOG_COUNT_MASK       0x0000007Fu
#define PRT_LOG_PULSE_SHIFT      0u
#define PRT_LOG_PULSE_MASK       0x0000FFFFu
#define PRT_LOG_CODE_SHIFT       16u
#define PRT_LOG_CODE_MASK        0x001F0000u
#define PRT_LOG_VALID            0x80000000u

/* =============================================================================
 * Counter indices
 * =============================================================================
 */

enum prt_counter {
  PRT_CNT_PULSES        = 0,
  PRT_CNT_TRIGGERS      = 1,
  PRT_CNT_GLITCHES      = 2,
  PRT_CNT_EARLY         = 3,
  PRT_CNT_MISSING       = 4,
  PRT_CNT_LATE          = 5,
  PRT_CNT_LOCK_LOST     = 6,
  PRT_CNT_OVR_PULSES    = 7,
  PRT_CNT_GAP_PULSES    = 8,
  PRT_CNT_ENV_MISSING   = 9,
  PRT_CNT_SET_LATE      = 10,
  PRT_CNT_SET_STALE     = 11,
  PRT_CNT_DESC_ACCEPTED = 12,
  PRT_CNT_DESC_REJECTED = 13,
  PRT_CNT_LOG_OVERFLOW  = 14,
  PRT_CNT_CPIS          = 15,
  PRT_CNT_OUT_SAT       = 16,
  PRT_CNT_COEF_SAT      = 17,
  PRT_CNT_DROPPED       = 18,
  PRT_COUNTERS          = 19
};

/* =============================================================================
 * Log codes and descriptor reasons
 * =============================================================================
 */

enum prt_log_code {
  PRT_LOG_GLITCH        = 1,
  PRT_LOG_EARLY         = 2,
  PRT_LOG_MISSING       = 3,
  PRT_LOG_LATE          = 4,
  PRT_LOG_LOCK_LOST     = 5,
  PRT_LOG_OVERRANGE     = 6,
  PRT_LOG_GAP           = 7,
  PRT_LOG_ENVELOPE_MISS = 8,
  PRT_LOG_SET_LATE      = 9,
  PRT_LOG_SET_STALE     = 10,
  PRT_LOG_DESC_REJECT   = 11,
  PRT_LOG_LANE_MISMATCH = 12
};

enum prt_reason {
  PRT_REASON_OK     = 0,
  PRT_REASON_CRC    = 1,
  PRT_REASON_BUDGET = 2,
  PRT_REASON_WINDOW = 3,
  PRT_REASON_STEP   = 4,
  PRT_REASON_RANGE  = 5,
  PRT_REASON_BUS    = 6,
  PRT_REASON_BUSY   = 7,
  PRT_REASON_MODE   = 8
};

/* =============================================================================
 * Descriptor layout, beats of 16 bytes
 * =============================================================================
 */

#define PRT_DESC_MAGIC           0x31545250u
#define PRT_DESC_BEAT_BYTES      16u
#define PRT_DESC_HEADER_BEAT     0u
#define PRT_DESC_HEADER_BEATS    8u
#define PRT_DESC_TARGET_BEAT     8u
#define PRT_DESC_TARGET_BEATS    128u
#define PRT_DESC_SCAT_BEAT       136u
#define PRT_DESC_SCAT_BEATS      256u
#define PRT_DESC_PATH_BEAT       392u
#define PRT_DESC_PATH_BEATS      1024u
#define PRT_DESC_ANTENNA_BEAT    1416u
#define PRT_DESC_ANTENNA_BEATS   32u
#define PRT_DESC_CLUTTER_BEAT    1448u
#define PRT_DESC_CLUTTER_BEATS   128u
#define PRT_DESC_CRC_BEAT        1576u
#define PRT_DESC_BEATS           1577u
#define PRT_DESC_BYTES           (PRT_DESC_BEATS * PRT_DESC_BEAT_BYTES)
#define PRT_DESC_CRC_BYTES       (PRT_DESC_CRC_BEAT * PRT_DESC_BEAT_BYTES)

#define PRT_MAX_TARGETS          64u
#define PRT_MAX_SCATTERERS       4u
#define PRT_MAX_PATHS            8u
#define PRT_ANTENNA_ENTRIES      256u
#define PRT_CLUTTER_CELLS        1024u

/* Header fields as (beat, lowest bit, width) */
#define PRT_HDR_MAGIC            0, 0, 32
#define PRT_HDR_SCENE_ID         0, 32, 32
#define PRT_HDR_TARGETS          0, 64, 7
#define PRT_HDR_PRI              1, 0, 16
#define PRT_HDR_CPI_LEN          1, 16, 11
#define PRT_HDR_EARLY            1, 32, 9
#define PRT_HDR_LATE             1, 48, 5
#define PRT_HDR_COARSE_DELAY     1, 64, 15
#define PRT_HDR_GATE_DELAY       1, 80, 16
#define PRT_HDR_GATE_WIDTH       1, 96, 16
#define PRT_HDR_ARM_WINDOW       1, 112, 16
#define PRT_HDR_K_PHASE          2, 0, 40
#define PRT_HDR_K_DELAY          2, 40, 40
#define PRT_HDR_AMP_SCALE        2, 80, 16
#define PRT_HDR_PATH_RATIO       2, 96, 16
#define PRT_HDR_AGC_INIT_SHIFT   2, 112, 6
#define PRT_HDR_AGC_INIT_FINE    3, 0, 16
#define PRT_HDR_NOISE_POWER      3, 16, 16
#define PRT_HDR_CHAN_PHASE(c)    3, (32 + 16 * (c)), 16
#define PRT_HDR_SWERLING_SEED    3, 96, 32
#define PRT_HDR_PLATFORM_X       4, 0, 40
#define PRT_HDR_PLATFORM_Y       4, 40, 40
#define PRT_HDR_PLATFORM_VX      4, 80, 24
#define PRT_HDR_PLATFORM_VY      4, 104, 24
#define PRT_HDR_CLUTTER_A1       5, 0, 16
#define PRT_HDR_CLUTTER_A2       5, 16, 16
#define PRT_HDR_CLUTTER_DRIVE    5, 32, 16
#define PRT_HDR_CLUTTER_INDEP    5, 48, 16
#define PRT_HDR_CLUTTER_PHASE(c) 5, (64 + 16 * (c)), 16
#define PRT_HDR_NOISE_SEED       6, 0, 32
#define PRT_HDR_CLUTTER_SEED     6, 32, 32
#define PRT_HDR_DOPPLER_ENABLE   6, 64, 1
#define PRT_HDR_CW_MODE          6, 65, 1
#define PRT_HDR_UPDATE_INTERNAL  6, 66, 1
#define PRT_HDR_RATE_BIN_SHIFT   6, 72, 5

/* Target record, two beats, bits of the 256-bit record */
#define PRT_TGT_X                0, 40
#define PRT_TGT_Y                40, 40
#define PRT_TGT_VX               80, 24
#define PRT_TGT_VY               104, 24
#define PRT_TGT_PRIORITY         128, 8
#define PRT_TGT_SCATTERERS       136, 3
#define PRT_TGT_SWERLING         139, 1
#define PRT_TGT_RCS_AMP          144, 16

/* Scatterer record, one beat */
#define PRT_SCAT_OFFSET_X        0, 24
#define PRT_SCAT_OFFSET_Y        24, 24
#define PRT_SCAT_RCS_AMP         48, 16
#define PRT_SCAT_PATHS           64, 4

/* Path record, 64 bits, two a beat */
#define PRT_PATH_EXTRA_LENGTH    0, 32

/* Header field limits checked under RANGE */
#define PRT_PRI_MIN              3840u
#define PRT_PRI_MAX              38400u
#define PRT_CPI_LEN_MAX          1024u
#define PRT_EARLY_MAX            384u
#define PRT_LATE_MAX             16u
#define PRT_COARSE_MAX           16384u
#define PRT_AGC_SHIFT_MAX        40u
#define PRT_RATE_BIN_SHIFT_MAX   16u

/* Scene rules */
#define PRT_WINDOW_CLOCKS        2048u
#define PRT_GUARD_CLOCKS         64u
#define PRT_UPDATE_OVERHEAD      256u

#endif /* PRT_REGS_H */
