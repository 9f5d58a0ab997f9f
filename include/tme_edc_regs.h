#ifndef TME_EDC_REGS_H
#define TME_EDC_REGS_H

/* IDENTIFICATION */
/* Masks are in register position, so a field is (reg & MASK) >> SHIFT. */
#define TME_EDC_ID_OFFSET                0x000u
#define TME_EDC_ID_VALUE                 0x544D4501u

#define TME_EDC_BUILD_OFFSET             0x004u
#define TME_EDC_BUILD_P_MASK             0x000000FFu
#define TME_EDC_BUILD_P_SHIFT            0
#define TME_EDC_BUILD_NTAPS_MASK         0x00001F00u
#define TME_EDC_BUILD_NTAPS_SHIFT        8
#define TME_EDC_BUILD_ADC_W_MASK         0x0001E000u
#define TME_EDC_BUILD_ADC_W_SHIFT        13
#define TME_EDC_BUILD_COEF_W_MASK        0x001E0000u
#define TME_EDC_BUILD_COEF_W_SHIFT       17
#define TME_EDC_BUILD_SPS_MASK           0x00600000u
#define TME_EDC_BUILD_SPS_SHIFT          21
#define TME_EDC_BUILD_MAX_POS_MASK       0x07800000u
#define TME_EDC_BUILD_MAX_POS_SHIFT      23
#define TME_EDC_BUILD_MLSE_MASK          0x08000000u
#define TME_EDC_BUILD_MLSE_SHIFT         27

/* CONTROL AND STATUS */
#define TME_EDC_CTRL_OFFSET              0x008u
#define TME_EDC_CTRL_FREEZE_MASK         0x00000001u
#define TME_EDC_CTRL_FREEZE_SHIFT        0
#define TME_EDC_CTRL_DD_NOW_MASK         0x00000002u  /* write 1, reads 0 */
#define TME_EDC_CTRL_DD_NOW_SHIFT        1
#define TME_EDC_CTRL_CNT_CLEAR_MASK      0x00000004u  /* write 1, reads 0 */
#define TME_EDC_CTRL_CNT_CLEAR_SHIFT     2

#define TME_EDC_COMMIT_OFFSET            0x00Cu
#define TME_EDC_COMMIT_GO_MASK           0x00000001u
#define TME_EDC_COMMIT_GO_SHIFT          0
#define TME_EDC_COMMIT_RELOAD_FFE_MASK   0x00000002u
#define TME_EDC_COMMIT_RELOAD_FFE_SHIFT  1
#define TME_EDC_COMMIT_RELOAD_LVL_MASK   0x00000004u
#define TME_EDC_COMMIT_RELOAD_LVL_SHIFT  2
#define TME_EDC_COMMIT_PENDING_MASK      0x00000001u  /* read */
#define TME_EDC_COMMIT_PENDING_SHIFT     0
#define TME_EDC_COMMIT_IN_FLIGHT_MASK    0x00000002u  /* read */
#define TME_EDC_COMMIT_IN_FLIGHT_SHIFT   1

#define TME_EDC_STATUS_OFFSET            0x010u
#define TME_EDC_STATUS_PENDING_MASK      0x00000001u
#define TME_EDC_STATUS_PENDING_SHIFT     0
#define TME_EDC_STATUS_IN_FLIGHT_MASK    0x00000002u
#define TME_EDC_STATUS_IN_FLIGHT_SHIFT   1
#define TME_EDC_STATUS_LOS_MASK          0x00000004u
#define TME_EDC_STATUS_LOS_SHIFT         2
#define TME_EDC_STATUS_RESET_MASK        0x00000008u  /* rst_n low */
#define TME_EDC_STATUS_RESET_SHIFT       3
#define TME_EDC_STATUS_EPOCH_MASK        0x00000030u
#define TME_EDC_STATUS_EPOCH_SHIFT       4
#define TME_EDC_STATUS_LOCKED_MASK       0x00000040u  /* PRBS checker locked */
#define TME_EDC_STATUS_LOCKED_SHIFT      6
#define TME_EDC_STATUS_TRAINING_MASK     0x00000080u
#define TME_EDC_STATUS_TRAINING_SHIFT    7
#define TME_EDC_STATUS_SNR_VALID_MASK    0x00000100u  /* an SNR window has closed */
#define TME_EDC_STATUS_SNR_VALID_SHIFT   8
#define TME_EDC_STATUS_CNT_SAT_MASK      0x00000200u  /* a counter is saturated */
#define TME_EDC_STATUS_CNT_SAT_SHIFT     9
#define TME_EDC_STATUS_HIST_HELD_MASK    0x00000400u
#define TME_EDC_STATUS_HIST_HELD_SHIFT   10

/* INTERRUPTS */
#define TME_EDC_IRQ_STATUS_OFFSET        0x014u
#define TME_EDC_IRQ_ENABLE_OFFSET        0x018u
#define TME_EDC_IRQ_COMMIT_MASK          0x00000001u
#define TME_EDC_IRQ_COMMIT_SHIFT         0
#define TME_EDC_IRQ_LOS_SET_MASK         0x00000002u
#define TME_EDC_IRQ_LOS_SET_SHIFT        1
#define TME_EDC_IRQ_LOS_CLEAR_MASK       0x00000004u
#define TME_EDC_IRQ_LOS_CLEAR_SHIFT      2
#define TME_EDC_IRQ_WINDOW_MASK          0x00000008u
#define TME_EDC_IRQ_WINDOW_SHIFT         3
#define TME_EDC_IRQ_LOCK_MASK            0x00000010u
#define TME_EDC_IRQ_LOCK_SHIFT           4
#define TME_EDC_IRQ_LOCK_LOST_MASK       0x00000020u
#define TME_EDC_IRQ_LOCK_LOST_SHIFT      5
#define TME_EDC_IRQ_SNR_MASK             0x00000040u
#define TME_EDC_IRQ_SNR_SHIFT            6
#define TME_EDC_IRQ_CNT_SAT_MASK         0x00000080u
#define TME_EDC_IRQ_CNT_SAT_SHIFT        7
#define TME_EDC_IRQ_ALL_MASK             0x000000FFu

/* SHADOW CONFIGURATION */
#define TME_EDC_MODE_OFFSET              0x020u
#define TME_EDC_MODE_PAM4_MASK           0x00000001u
#define TME_EDC_MODE_PAM4_SHIFT          0
#define TME_EDC_MODE_ALG_MASK            0x00000030u
#define TME_EDC_MODE_ALG_SHIFT           4
#define TME_EDC_MODE_ADAPT_FFE_MASK      0x00000100u
#define TME_EDC_MODE_ADAPT_FFE_SHIFT     8
#define TME_EDC_MODE_ADAPT_TAP_MASK      0x00000200u
#define TME_EDC_MODE_ADAPT_TAP_SHIFT     9
#define TME_EDC_MODE_ADAPT_LVL_MASK      0x00000400u
#define TME_EDC_MODE_ADAPT_LVL_SHIFT     10
#define TME_EDC_MODE_ATC_EN_MASK         0x00000800u
#define TME_EDC_MODE_ATC_EN_SHIFT        11
#define TME_EDC_ALG_LMS                  0u
#define TME_EDC_ALG_LMF                  1u
#define TME_EDC_ALG_SIGN_SIGN            2u
#define TME_EDC_ALG_ERROR_THRESHOLD      3u

#define TME_EDC_STEP_OFFSET              0x024u
#define TME_EDC_STEP_FFE_MASK            0x0000001Fu
#define TME_EDC_STEP_FFE_SHIFT           0
#define TME_EDC_STEP_TAP_MASK            0x00001F00u
#define TME_EDC_STEP_TAP_SHIFT           8
#define TME_EDC_STEP_LVL_MASK            0x001F0000u
#define TME_EDC_STEP_LVL_SHIFT           16
#define TME_EDC_STEP_LEAK_MASK           0x1F000000u
#define TME_EDC_STEP_LEAK_SHIFT          24
#define TME_EDC_STEP_MIN                 4u
#define TME_EDC_STEP_MAX                 20u
#define TME_EDC_LEAK_MIN                 8u  /* or 0, no leakage */

#define TME_EDC_FFE_OFFSET               0x028u
#define TME_EDC_FFE_NACT_MASK            0x0000001Fu
#define TME_EDC_FFE_NACT_SHIFT           0
#define TME_EDC_FFE_CURSOR_MASK          0x00001F00u
#define TME_EDC_FFE_CURSOR_SHIFT         8
#define TME_EDC_NACT_MIN                 5u

#define TME_EDC_NPOS_OFFSET              0x02Cu
#define TME_EDC_NPOS_NPOS_MASK           0x0000000Fu
#define TME_EDC_NPOS_NPOS_SHIFT          0

/* Position i sits in byte i % 4 of register POS0 (i < 4) or POS1. */
#define TME_EDC_POS0_OFFSET              0x030u
#define TME_EDC_POS1_OFFSET              0x034u
#define TME_EDC_POS_OFFSET(i)            (0x030u + 4u * ((unsigned)(i) / 4u))
#define TME_EDC_POS_SHIFT(i)             (8 * ((int)(i) % 4))
#define TME_EDC_POS_MASK(i)              (0x7Fu << TME_EDC_POS_SHIFT(i))

#define TME_EDC_ETH_OFFSET               0x038u
#define TME_EDC_ETH_E_TH_MASK            0x0000FFFFu
#define TME_EDC_ETH_E_TH_SHIFT           0

/* Level i sits in half i % 2 of LEVEL01 (i < 2) or LEVEL23, thresholds likewise. */
#define TME_EDC_LEVEL01_OFFSET           0x040u
#define TME_EDC_LEVEL23_OFFSET           0x044u
#define TME_EDC_THR01_OFFSET             0x048u
#define TME_EDC_THR2_OFFSET              0x04Cu
#define TME_EDC_LEVEL_OFFSET(i)          (0x040u + 4u * ((unsigned)(i) / 2u))
#define TME_EDC_THR_OFFSET(i)            (0x048u + 4u * ((unsigned)(i) / 2u))
#define TME_EDC_HALF_SHIFT(i)            (16 * ((int)(i) % 2))
#define TME_EDC_HALF_MASK(i)             (0xFFFFu << TME_EDC_HALF_SHIFT(i))

#define TME_EDC_TAP_INIT_OFFSET          0x050u
#define TME_EDC_TAP_INIT_VALUE_MASK      0x0000FFFFu
#define TME_EDC_TAP_INIT_VALUE_SHIFT     0

#define TME_EDC_DC_OFFSET                0x054u
#define TME_EDC_DC_EN_MASK               0x00000001u
#define TME_EDC_DC_EN_SHIFT              0
#define TME_EDC_DC_SHIFT_MASK            0x00001F00u
#define TME_EDC_DC_SHIFT_SHIFT           8
#define TME_EDC_DC_SHIFT_MIN             9u
#define TME_EDC_DC_SHIFT_MAX             24u

#define TME_EDC_GAIN_OFFSET              0x058u
#define TME_EDC_GAIN_GAIN_MASK           0x000000FFu
#define TME_EDC_GAIN_GAIN_SHIFT          0

#define TME_EDC_LOS_CFG_OFFSET           0x05Cu
#define TME_EDC_LOS_CFG_MAG_MASK         0x000000FFu
#define TME_EDC_LOS_CFG_MAG_SHIFT        0
#define TME_EDC_LOS_CFG_WIN_MASK         0xFFFF0000u
#define TME_EDC_LOS_CFG_WIN_SHIFT        16

#define TME_EDC_LOS_ASSERT_OFFSET        0x060u
#define TME_EDC_LOS_ASSERT_COUNT_MASK    0x00FFFFFFu
#define TME_EDC_LOS_ASSERT_COUNT_SHIFT   0
#define TME_EDC_LOS_DEASSERT_OFFSET      0x064u
#define TME_EDC_LOS_DEASSERT_COUNT_MASK  0x00FFFFFFu
#define TME_EDC_LOS_DEASSERT_COUNT_SHIFT 0

#define TME_EDC_ATC_OFFSET               0x068u
#define TME_EDC_ATC_WIN_MASK             0x0000001Fu
#define TME_EDC_ATC_WIN_SHIFT            0
#define TME_EDC_ATC_BIN_MASK             0x00000700u
#define TME_EDC_ATC_BIN_SHIFT            8
#define TME_EDC_ATC_SMOOTH_MASK          0x00003000u
#define TME_EDC_ATC_SMOOTH_SHIFT         12
#define TME_EDC_ATC_STEP_MASK            0x00FF0000u
#define TME_EDC_ATC_STEP_SHIFT           16
#define TME_EDC_ATC_WIN_MIN              12u
#define TME_EDC_ATC_WIN_MAX              20u
#define TME_EDC_ATC_BIN_MAX              4u
#define TME_EDC_ATC_STEP_MIN             1u

/* THRESHOLD CONTROL SEARCH */
#define TME_EDC_ATC_NO_LABEL_MASK        0x01000000u
#define TME_EDC_ATC_NO_LABEL_SHIFT       24
#define TME_EDC_ATC_LABEL_ONLY_MASK      0x02000000u
#define TME_EDC_ATC_LABEL_ONLY_SHIFT     25
#define TME_EDC_ATC_MARGIN_OFFSET        0x09Cu
#define TME_EDC_ATC_MARGIN_MASK          0x0000FFFFu
#define TME_EDC_ATC_MARGIN_SHIFT         0

/* Histogram readback word index: (address - 0x800) / 4 */
#define TME_EDC_HIST_BELOW_INDEX(i, b)   (128u * (i) + (b))
#define TME_EDC_HIST_ABOVE_INDEX(i, b)   (128u * (i) + 64u + (b))
#define TME_EDC_HIST_STATUS_INDEX        384u
#define TME_EDC_HIST_THR_INDEX(i)        (385u + (i))
#define TME_EDC_HIST_LEVEL_INDEX(l)      (388u + (l))
#define TME_EDC_HIST_HELD_MASK           0x00000001u
#define TME_EDC_HIST_LABELLED_MASK       0x00000002u
#define TME_EDC_HIST_OCCUPIED_MASK       0x0000001Cu
#define TME_EDC_HIST_OCCUPIED_SHIFT      2

/* TRAINING */
#define TME_EDC_TRAIN_OFFSET             0x06Cu
#define TME_EDC_TRAIN_EN_MASK            0x00000001u
#define TME_EDC_TRAIN_EN_SHIFT           0
#define TME_EDC_TRAIN_HOLD_MASK          0x00000002u
#define TME_EDC_TRAIN_HOLD_SHIFT         1
#define TME_EDC_TRAIN_LOCK_RUN_MASK      0x0000FF00u
#define TME_EDC_TRAIN_LOCK_RUN_SHIFT     8
#define TME_EDC_TRAIN_WORDS_MASK         0xFFFF0000u  /* 0, training never ends by count */
#define TME_EDC_TRAIN_WORDS_SHIFT        16
#define TME_EDC_LOCK_RUN_MIN             8u
#define TME_EDC_LOCK_RUN_MAX             255u

/* Bit k-1 set is a term of delay k. Bit 31 is reserved. */
#define TME_EDC_PRBS_POLY_OFFSET         0x070u
#define TME_EDC_PRBS_POLY_TAPS_MASK      0x7FFFFFFFu
#define TME_EDC_PRBS_POLY_TAPS_SHIFT     0
#define TME_EDC_PRBS_POLY_PRBS31         0x48000000u  /* x^31 + x^28 + 1 */

#define TME_EDC_RELOCK_OFFSET            0x074u
#define TME_EDC_RELOCK_WIN_MASK          0x0000FFFFu  /* words, 1 to 65535 */
#define TME_EDC_RELOCK_WIN_SHIFT         0
#define TME_EDC_RELOCK_LIMIT_MASK        0xFFFF0000u  /* bits */
#define TME_EDC_RELOCK_LIMIT_SHIFT       16
#define TME_EDC_RELOCK_WIN_MIN           1u

#define TME_EDC_LOCK_GAP                 512  /* cycles from a restart before a lock */

/* MONITORS */
#define TME_EDC_SNR_CFG_OFFSET           0x080u
#define TME_EDC_SNR_CFG_EN_MASK          0x00000001u
#define TME_EDC_SNR_CFG_EN_SHIFT         0
#define TME_EDC_SNR_CFG_WIN_MASK         0x00001F00u  /* log2 words */
#define TME_EDC_SNR_CFG_WIN_SHIFT        8
#define TME_EDC_SNR_WIN_MAX              16u

#define TME_EDC_PE_MARGIN_OFFSET         0x084u
#define TME_EDC_PE_MARGIN_M_MASK         0x0000FFFFu
#define TME_EDC_PE_MARGIN_M_SHIFT        0

/* STEP SCHEDULE */
#define TME_EDC_GEAR_OFFSET              0x088u
#define TME_EDC_GEAR_START_MASK          0x0000001Fu  /* exponents above STEP at the start, 0 to 16 */
#define TME_EDC_GEAR_START_SHIFT         0
#define TME_EDC_GEAR_WORDS_MASK          0x00FFFF00u  /* words per halving, 1 to 65535 */
#define TME_EDC_GEAR_WORDS_SHIFT         8
#define TME_EDC_GEAR_EN_MASK             0x80000000u
#define TME_EDC_GEAR_EN_SHIFT            31
#define TME_EDC_GEAR_START_MAX           16u
#define TME_EDC_GEAR_WORDS_MIN           1u

#define TME_EDC_GEAR_STATUS_OFFSET       0x08Cu
#define TME_EDC_GEAR_STATUS_EXP_MASK     0x0000001Fu  /* offset o, exponents above STEP */
#define TME_EDC_GEAR_STATUS_EXP_SHIFT    0
#define TME_EDC_GEAR_STATUS_ARMED_MASK   0x00000100u  /* waiting for the first word that adapts */
#define TME_EDC_GEAR_STATUS_ARMED_SHIFT  8
#define TME_EDC_GEAR_STATUS_COUNT_MASK   0xFFFF0000u  /* words taken at the offset */
#define TME_EDC_GEAR_STATUS_COUNT_SHIFT  16

/* Ingress level monitor settings, not a shadow register: a write takes effect at once */
#define TME_EDC_LEVEL_MON_CFG_OFFSET     0x090u
#define TME_EDC_LEVEL_MON_CFG_EN_MASK    0x00000001u
#define TME_EDC_LEVEL_MON_CFG_EN_SHIFT   0
#define TME_EDC_LEVEL_MON_CFG_WIN_MASK   0x00000F00u  /* log2 words */
#define TME_EDC_LEVEL_MON_CFG_WIN_SHIFT  8
#define TME_EDC_LEVEL_WIN_MAX            12u
/* START-POINT SEARCH */
#define TME_EDC_SEARCH_OFFSET            0x078u
#define TME_EDC_SEARCH_EN_MASK           0x00000001u
#define TME_EDC_SEARCH_EN_SHIFT          0
#define TME_EDC_SEARCH_POINTS_MASK       0x00000F00u  /* 1 to 8 */
#define TME_EDC_SEARCH_POINTS_SHIFT      8
#define TME_EDC_SEARCH_HOLD_MASK         0xFFFF0000u  /* words, at least TME_EDC_SEARCH_HOLD_MIN */
#define TME_EDC_SEARCH_HOLD_SHIFT        16
#define TME_EDC_SEARCH_HOLD_MIN(lock_run, p) (26u + ((unsigned)(lock_run) + (unsigned)(p) - 1u) / (unsigned)(p))
#define TME_EDC_SEARCH_ENTRIES           8u
/* Word k of point q: 0 holds sp(-2), sp(-1), 1 holds sp(0), sp(1), 2 holds sp(2), spb */
#define TME_EDC_SP_OFFSET(q, k)          (0x400u + 16u * (unsigned)(q) + 4u * (unsigned)(k))

#define TME_EDC_COEF_INIT_OFFSET(j)      (0x100u + 4u * (unsigned)(j))
#define TME_EDC_COEF_INIT_VALUE_MASK     0x0000FFFFu
#define TME_EDC_COEF_INIT_VALUE_SHIFT    0

/* DATAPATH WINDOWS */
#define TME_EDC_SNAP_OFFSET              0x200u
#define TME_EDC_SNAP_TAKE_MASK           0x00000001u  /* write */
#define TME_EDC_SNAP_TAKE_SHIFT          0
#define TME_EDC_SNAP_DONE_MASK           0x00000001u  /* read */
#define TME_EDC_SNAP_DONE_SHIFT          0

#define TME_EDC_TAP_RB_OFFSET            0x204u
#define TME_EDC_TAP_RB_VALUE_MASK        0x0000FFFFu
#define TME_EDC_TAP_RB_VALUE_SHIFT       0
#define TME_EDC_LEVEL01_RB_OFFSET        0x208u
#define TME_EDC_LEVEL23_RB_OFFSET        0x20Cu
#define TME_EDC_THR01_RB_OFFSET          0x210u
#define TME_EDC_THR2_RB_OFFSET           0x214u
#define TME_EDC_LEVEL_RB_OFFSET(i)       (0x208u + 4u * ((unsigned)(i) / 2u))
#define TME_EDC_THR_RB_OFFSET(i)         (0x210u + 4u * ((unsigned)(i) / 2u))

#define TME_EDC_COEF_RB_OFFSET(j)        (0x280u + 4u * (unsigned)(j))
#define TME_EDC_COEF_RB_VALUE_MASK       0x0000FFFFu
#define TME_EDC_COEF_RB_VALUE_SHIFT      0

/* Saturating 32-bit counts, cleared by rst_n and CTRL.CNT_CLEAR, loaded by a write */
#define TME_EDC_PRBS_ERRORS_OFFSET       0x300u
#define TME_EDC_PRBS_BITS_OFFSET         0x304u

/* HISTOGRAM READBACK */
#define TME_EDC_HIST_CTRL_OFFSET         0x218u
#define TME_EDC_HIST_CTRL_HOLD_MASK      0x00000001u
#define TME_EDC_HIST_CTRL_HOLD_SHIFT     0
#define TME_EDC_HIST_CTRL_HELD_MASK      0x00000002u  /* read only */
#define TME_EDC_HIST_CTRL_HELD_SHIFT     1
#define TME_EDC_HIST_OFFSET(i)           (0x800u + 4u * (unsigned)(i))
#define TME_EDC_HIST_WORDS               512

/* SNR RESULT, signed 2**-8 dB, and the window sums above bit 15 */
#define TME_EDC_SNR_DB_OFFSET            0x310u
#define TME_EDC_SNR_DB_VALUE_MASK        0x0000FFFFu
#define TME_EDC_SNR_DB_VALUE_SHIFT       0
#define TME_EDC_SNR_DB_MAX               32767
#define TME_EDC_SNR_DB_MIN               (-32768)
#define TME_EDC_SNR_SIGNAL_OFFSET        0x314u
#define TME_EDC_SNR_ERROR_OFFSET         0x318u
#define TME_EDC_SNR_SUM_SHIFT            16
#define TME_EDC_SNR_LOG_FRACTION         10
#define TME_EDC_SNR_DB_SCALE             49321  /* 10*log10(2) * 2**14 */
#define TME_EDC_SNR_LOG_TABLE_SIZE       32
#define TME_EDC_SNR_LOG_TABLE { \
      23,   68,  111,  153,  194,  234,  273,  311, \
     348,  384,  419,  454,  487,  520,  552,  584, \
     614,  644,  674,  703,  731,  759,  787,  813, \
     840,  866,  891,  916,  941,  965,  989, 1012 }

/* Mean of the sum of |u| over a word's P on-time samples, in y units */
#define TME_EDC_LEVEL_MON_OFFSET         0x31Cu
#define TME_EDC_LEVEL_MON_MEAN_MASK      0x0001FFFFu
#define TME_EDC_LEVEL_MON_MEAN_SHIFT     0
#define TME_EDC_LEVEL_MON_VALID_MASK     0x80000000u
#define TME_EDC_LEVEL_MON_VALID_SHIFT    31

/* Saturating 32-bit counts, cleared by rst_n and CTRL.CNT_CLEAR, loaded by a write */
#define TME_EDC_PE_ERRORS_OFFSET         0x320u
#define TME_EDC_PE_BITS_OFFSET           0x324u
#define TME_EDC_SEARCH_STATUS_OFFSET     0x308u
#define TME_EDC_SEARCH_STATUS_POINT_MASK 0x00000007u  /* point of the latest word */
#define TME_EDC_SEARCH_STATUS_POINT_SHIFT 0
#define TME_EDC_SEARCH_STATUS_LAST_MASK  0x00000070u  /* point that last locked */
#define TME_EDC_SEARCH_STATUS_LAST_SHIFT 4
#define TME_EDC_SEARCH_STATUS_TRIED_MASK 0x0000FF00u
#define TME_EDC_SEARCH_STATUS_TRIED_SHIFT 8
#define TME_EDC_SEARCH_STATUS_WORD_MASK  0x00010000u  /* latest word was a search word */
#define TME_EDC_SEARCH_STATUS_WORD_SHIFT 16
#define TME_EDC_SEARCH_STATUS_LOCKED_MASK 0x00020000u
#define TME_EDC_SEARCH_STATUS_LOCKED_SHIFT 17
/* MLSE BUILD */
/* MLSE_CFG reads zero in the DFE build, where the tables are unmapped. */
#define TME_EDC_MLSE_CFG_OFFSET          0x0A0u
#define TME_EDC_MLSE_CFG_BLOCK_MASK      0x0000007Fu
#define TME_EDC_MLSE_CFG_BLOCK_SHIFT     0
#define TME_EDC_MLSE_CFG_ACQ_MASK        0x00003F00u
#define TME_EDC_MLSE_CFG_ACQ_SHIFT       8
#define TME_EDC_MLSE_CFG_TB_MASK         0x003F0000u
#define TME_EDC_MLSE_CFG_TB_SHIFT        16

/* Entry T[i][j] of the table, shadow and snapshot readback */
#define TME_EDC_TABLE_INIT_OFFSET(i, j)  (0x500u + 4u * (4u * (unsigned)(i) + (unsigned)(j)))
#define TME_EDC_TABLE_RB_OFFSET(i, j)    (0x580u + 4u * (4u * (unsigned)(i) + (unsigned)(j)))
#define TME_EDC_TABLE_VALUE_MASK         0x0000FFFFu
#define TME_EDC_TABLE_VALUE_SHIFT        0

#endif
