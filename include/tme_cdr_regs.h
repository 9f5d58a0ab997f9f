#ifndef TME_CDR_REGS_H
#define TME_CDR_REGS_H

/* IDENTIFICATION */
/* Masks are in register position, so a field is (reg & MASK) >> SHIFT. */
#define TME_CDR_ID_OFFSET                        0x000u
#define TME_CDR_ID_VALUE                         0x544D4303u

#define TME_CDR_PARAM_OFFSET                     0x004u
#define TME_CDR_PARAM_P_MASK                     0x000000FFu
#define TME_CDR_PARAM_P_SHIFT                    0
#define TME_CDR_PARAM_SPS_MASK                   0x00000300u
#define TME_CDR_PARAM_SPS_SHIFT                  8
#define TME_CDR_PARAM_ADC_W_MASK                 0x00003C00u
#define TME_CDR_PARAM_ADC_W_SHIFT                10
#define TME_CDR_PARAM_BUILD_MASK                 0x00004000u  /* 0 DFE, 1 MLSE */
#define TME_CDR_PARAM_BUILD_SHIFT                14
#define TME_CDR_PARAM_KP_LIMIT_MASK              0x000F0000u  /* largest legal KP and KP_ACQ */
#define TME_CDR_PARAM_KP_LIMIT_SHIFT             16

/* CONTROL */
#define TME_CDR_CTRL_OFFSET                      0x008u
#define TME_CDR_CTRL_ENABLE_MASK                 0x00000001u
#define TME_CDR_CTRL_ENABLE_SHIFT                0
#define TME_CDR_CTRL_FREEZE_MASK                 0x00000002u
#define TME_CDR_CTRL_FREEZE_SHIFT                1
#define TME_CDR_CTRL_OVERRIDE_MASK               0x00000004u
#define TME_CDR_CTRL_OVERRIDE_SHIFT              2
#define TME_CDR_CTRL_SRC_MASK                    0x00000008u  /* 0 early, 1 decided; refused in the MLSE build */
#define TME_CDR_CTRL_SRC_SHIFT                   3
#define TME_CDR_CTRL_FD_EN_MASK                  0x00000020u
#define TME_CDR_CTRL_FD_EN_SHIFT                 5
#define TME_CDR_CTRL_RESTART_MASK                0x00000100u  /* write 1, reads 0 */
#define TME_CDR_CTRL_RESTART_SHIFT               8
#define TME_CDR_CTRL_RESET                       0x00000021u

#define TME_CDR_GAIN_OFFSET                      0x00Cu
#define TME_CDR_GAIN_KP_MASK                     0x0000000Fu  /* 0 to KP_LIMIT */
#define TME_CDR_GAIN_KP_SHIFT                    0
#define TME_CDR_GAIN_KI_MASK                     0x000000F0u
#define TME_CDR_GAIN_KI_SHIFT                    4
#define TME_CDR_GAIN_KP_ACQ_MASK                 0x00000F00u  /* 0 to KP_LIMIT */
#define TME_CDR_GAIN_KP_ACQ_SHIFT                8
#define TME_CDR_GAIN_KI_ACQ_MASK                 0x0000F000u
#define TME_CDR_GAIN_KI_ACQ_SHIFT                12
#define TME_CDR_GAIN_FD_SHIFT_MASK               0x001F0000u  /* 0 to 24 */
#define TME_CDR_GAIN_FD_SHIFT_SHIFT              16
#define TME_CDR_GAIN_RESET                       0x0013BB6Au

#define TME_CDR_SLEW_OFFSET                      0x010u
#define TME_CDR_SLEW_MAX_STEP_MASK               0x00000007u  /* 1 to 4 */
#define TME_CDR_SLEW_MAX_STEP_SHIFT              0
#define TME_CDR_SLEW_RESET                       0x00000004u

#define TME_CDR_PHASE_OFFSET_OFFSET              0x014u
#define TME_CDR_PHASE_OFFSET_CODE_MASK           0x0000007Fu
#define TME_CDR_PHASE_OFFSET_CODE_SHIFT          0

#define TME_CDR_OVERRIDE_CODE_OFFSET             0x018u
#define TME_CDR_OVERRIDE_CODE_CODE_MASK          0x0000007Fu
#define TME_CDR_OVERRIDE_CODE_CODE_SHIFT         0

#define TME_CDR_CODE_INIT_OFFSET                 0x01Cu
#define TME_CDR_CODE_INIT_CODE_MASK              0x0000007Fu
#define TME_CDR_CODE_INIT_CODE_SHIFT             0

/* LOCK AND ACQUISITION */
#define TME_CDR_LOCK_CFG_OFFSET                  0x020u
#define TME_CDR_LOCK_CFG_LOCK_WIN_MASK           0x0000000Fu  /* 2 to 10, windows of 2^LOCK_WIN words */
#define TME_CDR_LOCK_CFG_LOCK_WIN_SHIFT          0
#define TME_CDR_LOCK_CFG_THR_LOCK_MASK           0x0000FF00u
#define TME_CDR_LOCK_CFG_THR_LOCK_SHIFT          8
#define TME_CDR_LOCK_CFG_THR_LOST_MASK           0x00FF0000u  /* at least THR_LOCK */
#define TME_CDR_LOCK_CFG_THR_LOST_SHIFT          16
#define TME_CDR_LOCK_CFG_LOCK_RUN_MASK           0x0F000000u  /* 1 to 15, good windows in a row for lock */
#define TME_CDR_LOCK_CFG_LOCK_RUN_SHIFT          24
#define TME_CDR_LOCK_CFG_RESET                   0x01705808u  /* product setting in PAM4 */
#define TME_CDR_LOCK_CFG_NRZ                     0x01A08008u  /* product setting in NRZ */

#define TME_CDR_ACQ_CFG_OFFSET                   0x024u
#define TME_CDR_ACQ_CFG_ACQ_WINDOWS_MASK         0x000000FFu  /* 1 to 255 */
#define TME_CDR_ACQ_CFG_ACQ_WINDOWS_SHIFT        0
#define TME_CDR_ACQ_CFG_RESET                    0x00000010u

/* STATUS AND READBACK */
#define TME_CDR_STATUS_OFFSET                    0x028u
#define TME_CDR_STATUS_LOCK_MASK                 0x00000001u
#define TME_CDR_STATUS_LOCK_SHIFT                0
#define TME_CDR_STATUS_AID_MASK                  0x00000002u  /* frequency aid running */
#define TME_CDR_STATUS_AID_SHIFT                 1
#define TME_CDR_STATUS_HELD_MASK                 0x00000004u
#define TME_CDR_STATUS_HELD_SHIFT                2
#define TME_CDR_STATUS_OVERRIDE_MASK             0x00000008u
#define TME_CDR_STATUS_OVERRIDE_SHIFT            3
#define TME_CDR_STATUS_RESET_MASK                0x00000010u  /* rst_n low */
#define TME_CDR_STATUS_RESET_SHIFT               4
#define TME_CDR_STATUS_F_LIMIT_MASK              0x00000020u  /* F at +FMAX or -FMAX */
#define TME_CDR_STATUS_F_LIMIT_SHIFT             5
#define TME_CDR_STATUS_PAM4_MASK                 0x00000040u  /* modulation of the early words */
#define TME_CDR_STATUS_PAM4_SHIFT                6
#define TME_CDR_STATUS_OFFSET_MOVING_MASK        0x00000080u  /* applied offset still moving */
#define TME_CDR_STATUS_OFFSET_MOVING_SHIFT       7

#define TME_CDR_FREQ_OFFSET                      0x02Cu  /* F sign-extended, 2^-32 UI per cycle */

#define TME_CDR_PHASE_OFFSET                     0x030u
#define TME_CDR_PHASE_PH_MASK                    0x00FFFFFFu
#define TME_CDR_PHASE_PH_SHIFT                   0
#define TME_CDR_PHASE_CODE_MASK                  0x7F000000u
#define TME_CDR_PHASE_CODE_SHIFT                 24

#define TME_CDR_LEVEL_OFFSET                     0x034u
#define TME_CDR_LEVEL_LVI_MASK                   0x0000FFFFu
#define TME_CDR_LEVEL_LVI_SHIFT                  0

#define TME_CDR_WINDOW_ERROR_OFFSET              0x038u  /* S of the last window, saturated */

#define TME_CDR_LOCK_LOST_OFFSET                 0x03Cu  /* a write clears it */
#define TME_CDR_LOCK_LOST_COUNT_MASK             0x0000FFFFu
#define TME_CDR_LOCK_LOST_COUNT_SHIFT            0

/* INTERRUPTS */
#define TME_CDR_IRQ_STATUS_OFFSET                0x040u  /* write 1 to clear */
#define TME_CDR_IRQ_ENABLE_OFFSET                0x044u
#define TME_CDR_IRQ_LOCK_MASK                    0x00000001u
#define TME_CDR_IRQ_LOCK_SHIFT                   0
#define TME_CDR_IRQ_LOCK_LOST_MASK               0x00000002u
#define TME_CDR_IRQ_LOCK_LOST_SHIFT              1
#define TME_CDR_IRQ_ESCAPE_MASK                  0x00000004u
#define TME_CDR_IRQ_ESCAPE_SHIFT                 2
#define TME_CDR_IRQ_F_LIMIT_MASK                 0x00000008u
#define TME_CDR_IRQ_F_LIMIT_SHIFT                3

#endif
