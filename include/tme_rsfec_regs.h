#ifndef TME_RSFEC_REGS_H
#define TME_RSFEC_REGS_H

/* IDENTIFICATION */
/* Masks are in register position, so a field is (reg & MASK) >> SHIFT. */
#define TME_RSFEC_ID_OFFSET                      0x000u
#define TME_RSFEC_ID_VALUE                       0x544D5201u

#define TME_RSFEC_PARAM_OFFSET                   0x004u
#define TME_RSFEC_PARAM_P_MASK                   0x000000FFu
#define TME_RSFEC_PARAM_P_SHIFT                  0
#define TME_RSFEC_PARAM_CNT_W_MASK               0x00003F00u  /* width of the monitor counters */
#define TME_RSFEC_PARAM_CNT_W_SHIFT              8

/* CONTROL */
#define TME_RSFEC_CTRL_OFFSET                    0x008u
#define TME_RSFEC_CTRL_CORRECT_EN_MASK           0x00000001u  /* taken in each codeword's result cycle */
#define TME_RSFEC_CTRL_CORRECT_EN_SHIFT          0
#define TME_RSFEC_CTRL_RESTART_MASK              0x00000100u  /* write 1, reads 0 */
#define TME_RSFEC_CTRL_RESTART_SHIFT             8
#define TME_RSFEC_CTRL_RESET                     0x00000001u

#define TME_RSFEC_LOCK_CFG_OFFSET                0x00Cu
#define TME_RSFEC_LOCK_CFG_LOCK_GOOD_MASK        0x0000000Fu  /* 1 to 15 */
#define TME_RSFEC_LOCK_CFG_LOCK_GOOD_SHIFT       0
#define TME_RSFEC_LOCK_CFG_LOSS_BAD_MASK         0x00000F00u  /* 1 to 15 */
#define TME_RSFEC_LOCK_CFG_LOSS_BAD_SHIFT        8
#define TME_RSFEC_LOCK_CFG_RESET                 0x00000303u

/* STATUS AND COUNTS */
#define TME_RSFEC_STATUS_OFFSET                  0x010u
#define TME_RSFEC_STATUS_LOCK_MASK               0x00000001u
#define TME_RSFEC_STATUS_LOCK_SHIFT              0
#define TME_RSFEC_STATUS_DEGRADED_MASK           0x00000002u
#define TME_RSFEC_STATUS_DEGRADED_SHIFT          1
#define TME_RSFEC_STATUS_STATE_MASK              0x0000000Cu  /* 0 HUNT, 1 CONFIRM, 2 LOCKED */
#define TME_RSFEC_STATUS_STATE_SHIFT             2
#define TME_RSFEC_STATUS_RESET_MASK              0x00000010u  /* rst_n low */
#define TME_RSFEC_STATUS_RESET_SHIFT             4
#define TME_RSFEC_STATUS_OFFSET_MASK             0x1FFF0000u  /* codeword offset, 0 to 5439 */
#define TME_RSFEC_STATUS_OFFSET_SHIFT            16
#define TME_RSFEC_STATE_HUNT                     0u
#define TME_RSFEC_STATE_CONFIRM                  1u
#define TME_RSFEC_STATE_LOCKED                   2u

#define TME_RSFEC_LOCK_LOST_OFFSET               0x014u  /* a write clears it */
#define TME_RSFEC_LOCK_LOST_COUNT_MASK           0x0000FFFFu
#define TME_RSFEC_LOCK_LOST_COUNT_SHIFT          0

#define TME_RSFEC_SLIPS_OFFSET                   0x018u  /* a write clears it */

/* INTERRUPTS */
#define TME_RSFEC_IRQ_STATUS_OFFSET              0x01Cu  /* write 1 to clear */
#define TME_RSFEC_IRQ_ENABLE_OFFSET              0x020u
#define TME_RSFEC_IRQ_LOCK_MASK                  0x00000001u
#define TME_RSFEC_IRQ_LOCK_SHIFT                 0
#define TME_RSFEC_IRQ_LOCK_LOST_MASK             0x00000002u
#define TME_RSFEC_IRQ_LOCK_LOST_SHIFT            1
#define TME_RSFEC_IRQ_DEGRADED_SET_MASK          0x00000004u
#define TME_RSFEC_IRQ_DEGRADED_SET_SHIFT         2
#define TME_RSFEC_IRQ_DEGRADED_CLEARED_MASK      0x00000008u
#define TME_RSFEC_IRQ_DEGRADED_CLEARED_SHIFT     3

/* MONITOR */
#define TME_RSFEC_MON_CTRL_OFFSET                0x024u
#define TME_RSFEC_MON_CTRL_SNAPSHOT_MASK         0x00000001u  /* write 1, reads 0 */
#define TME_RSFEC_MON_CTRL_SNAPSHOT_SHIFT        0
#define TME_RSFEC_MON_CTRL_CLEAR_MASK            0x00000002u  /* counters restart at each snapshot */
#define TME_RSFEC_MON_CTRL_CLEAR_SHIFT           1

#define TME_RSFEC_DEGRADE_CFG_OFFSET             0x028u
#define TME_RSFEC_DEGRADE_CFG_WINDOW_MASK        0x0000001Fu  /* 0 to 20, windows of 2^WINDOW codewords */
#define TME_RSFEC_DEGRADE_CFG_WINDOW_SHIFT       0
#define TME_RSFEC_DEGRADE_CFG_RESET              0x0000000Au

#define TME_RSFEC_DEGRADE_ACT_OFFSET             0x02Cu  /* not below DEGRADE_DEACT */
#define TME_RSFEC_DEGRADE_ACT_RESET              0x00000800u
#define TME_RSFEC_DEGRADE_DEACT_OFFSET           0x030u  /* not above DEGRADE_ACT */
#define TME_RSFEC_DEGRADE_DEACT_RESET            0x00000400u
#define TME_RSFEC_DEGRADE_LAST_OFFSET            0x034u  /* symbol errors of the last window */

/* SNAPSHOT COUNTERS */
/* Each counter is two words: bits 31:0 at the offset and the rest at offset + 4. */
#define TME_RSFEC_CODEWORDS_OFFSET               0x100u
#define TME_RSFEC_CORRECTED_CW_OFFSET            0x108u
#define TME_RSFEC_UNCORRECTABLE_OFFSET           0x110u
#define TME_RSFEC_SYMBOLS_OFFSET                 0x118u
#define TME_RSFEC_BITS_OFFSET                    0x120u
#define TME_RSFEC_HIST_OFFSET(bin)               (0x140u + 8u * (bin))  /* bin 16 is uncorrectable */
#define TME_RSFEC_HIST_BINS                      17u
#define TME_RSFEC_HIGH_WORD                      0x004u

#endif
