/* Senecio-EC management registers and coefficient windows */
#ifndef SEC_REGS_H
#define SEC_REGS_H

/*
 * Every address here is a word address on s_mm. A byte-addressed master
 * reaches word a at byte offset 4 * a from the block's base.
 */

/* Coefficient windows */
#define SEC_LIVE_BASE    0x1000u
#define SEC_SHADOW_BASE  0x2000u
#define SEC_WIN_OFS_W    12

#define SEC_OFS_ECHO     0x000u
#define SEC_OFS_NEXT     0x500u
#define SEC_OFS_FEXT     0xB00u
#define SEC_OFS_FFE      0xC00u
#define SEC_OFS_DFE      0xC80u
#define SEC_OFS_THP      0xD00u
#define SEC_OFS_TRAINING 0xD80u

/*
 * Strides are the full-size tap counts and stay the same in a reduced
 * build, where the words past a filter's tap count are unmapped.
 */
#define SEC_ECHO_STRIDE     320u
#define SEC_NEXT_STRIDE     128u
#define SEC_FEXT_STRIDE     16u
#define SEC_FFE_STRIDE      32u
#define SEC_DFE_STRIDE      24u
#define SEC_THP_STRIDE      24u
#define SEC_FEXT_FIRST_LAG  2u

/* Word offsets inside a window */
/* p victim pair, s aggressor slot (other pairs in increasing order), k tap, l FEXT lag */
#define SEC_ECHO_WORD(p, k)    (SEC_OFS_ECHO + SEC_ECHO_STRIDE * (p) + (k))
#define SEC_NEXT_WORD(p, s, k) (SEC_OFS_NEXT + SEC_NEXT_STRIDE * (3u * (p) + (s)) + (k))
#define SEC_FEXT_WORD(p, s, l) \
    (SEC_OFS_FEXT + SEC_FEXT_STRIDE * (3u * (p) + (s)) + (l) - SEC_FEXT_FIRST_LAG)
#define SEC_FFE_WORD(p, k)     (SEC_OFS_FFE + SEC_FFE_STRIDE * (p) + (k))
#define SEC_DFE_WORD(p, k)     (SEC_OFS_DFE + SEC_DFE_STRIDE * (p) + (k) - 1u)
#define SEC_THP_WORD(p, k)     (SEC_OFS_THP + SEC_THP_STRIDE * (p) + (k) - 1u)
/* Training feedback set, live window only (THP build) */
#define SEC_TRAINING_WORD(p, k) (SEC_OFS_TRAINING + SEC_THP_STRIDE * (p) + (k) - 1u)

/* A coefficient sits in bits [17:0] and reads back sign-extended */
#define SEC_COEF_MASK  0x0003FFFFu

/* Register addresses */
#define SEC_REG_ID            0x000u
#define SEC_REG_BUILD         0x001u
#define SEC_REG_TAPS          0x002u
#define SEC_REG_TAPS2         0x003u
#define SEC_REG_CTRL          0x004u
#define SEC_REG_CMD           0x005u
#define SEC_REG_STATUS        0x006u
#define SEC_REG_IRQ_STATUS    0x008u
#define SEC_REG_IRQ_ENABLE    0x009u
#define SEC_REG_TRIM0         0x010u
#define SEC_REG_DELAY0        0x014u
#define SEC_REG_CLIP_CFG      0x018u
#define SEC_REG_CLIP_COUNT0   0x020u
#define SEC_REG_SNR0          0x024u
#define SEC_REG_MSE0          0x028u
#define SEC_REG_CANCEL_LEN    0x040u
#define SEC_REG_EQUALIZE_LEN  0x041u
#define SEC_REG_GEAR_LEN_0    0x042u
#define SEC_REG_CANCEL_CHECK  0x043u
#define SEC_REG_MSE_EQ        0x044u
#define SEC_REG_MSE_DIV       0x045u
#define SEC_REG_DIV_COUNT     0x046u
#define SEC_REG_MSE_CFG       0x047u
#define SEC_REG_FFE_HOLD      0x048u
#define SEC_REG_FFE_INIT      0x049u
#define SEC_REG_FILT_CFG      0x04Au
#define SEC_REG_GEAR_LEN_1    0x04Bu
#define SEC_REG_GEAR_LEN_2    0x04Cu
#define SEC_REG_TIMING_CFG    0x050u
#define SEC_REG_PHASE_CFG     0x051u
#define SEC_REG_LOCK_CFG      0x052u
#define SEC_REG_PHASE         0x053u
#define SEC_REG_LOCK_LIMIT    0x054u
#define SEC_REG_LOCK_MSE      0x055u
#define SEC_REG_ACQ_TRY       0x056u
#define SEC_REG_CAPTURE_CFG   0x058u
#define SEC_REG_EXCHANGE_LEN  0x04Du
#define SEC_REG_LINK          0x04Eu
#define SEC_REG_STEP0         0x060u
#define SEC_REG_STEP_RULE     0x080u
#define SEC_REG_STEP_OFFSET   0x081u
#define SEC_REG_W_CAP         0x082u
#define SEC_STEP_REGS         30

/* Per-pair registers, p = 0 to 3 */
#define SEC_REG_TRIM(p)        (SEC_REG_TRIM0 + (p))
#define SEC_REG_DELAY(p)       (SEC_REG_DELAY0 + (p))
#define SEC_REG_CLIP_COUNT(p)  (SEC_REG_CLIP_COUNT0 + (p))
#define SEC_REG_SNR(p)         (SEC_REG_SNR0 + (p))
#define SEC_REG_MSE(p)         (SEC_REG_MSE0 + (p))

/* Step table, class c (echo 0, NEXT 1, FEXT 2, FFE 3, DFE 4), phase h (CANCEL 0, EQUALIZE 1,
   TRACK 2), word w (gears 0 to 3 in word 0, gears 4 to 7 in word 1) */
#define SEC_REG_STEP(c, h, w)  (SEC_REG_STEP0 + 2u * (3u * (c) + (h)) + (w))

/* ID, BUILD, TAPS, TAPS2 */
#define SEC_ID_VALUE                0x53454301u
#define SEC_ID_ID_SHIFT             0
#define SEC_ID_ID_MASK              0xFFFFFFFFu
#define SEC_BUILD_THP_SHIFT         0
#define SEC_BUILD_THP_MASK          0x00000001u
#define SEC_BUILD_ECHO_TAPS_SHIFT   16
#define SEC_BUILD_ECHO_TAPS_MASK    0xFFFF0000u
#define SEC_TAPS_NEXT_TAPS_SHIFT    0
#define SEC_TAPS_NEXT_TAPS_MASK     0x0000FFFFu
#define SEC_TAPS_FFE_TAPS_SHIFT     16
#define SEC_TAPS_FFE_TAPS_MASK      0x00FF0000u
#define SEC_TAPS_FB_TAPS_SHIFT      24
#define SEC_TAPS_FB_TAPS_MASK       0xFF000000u
#define SEC_TAPS2_FEXT_TAPS_SHIFT   0
#define SEC_TAPS2_FEXT_TAPS_MASK    0x000000FFu
#define SEC_TAPS2_FFE_PRE_SHIFT     8
#define SEC_TAPS2_FFE_PRE_MASK      0x0000FF00u

/* CTRL */
#define SEC_CTRL_RATE_SHIFT            0
#define SEC_CTRL_RATE_MASK             0x00000001u
#define SEC_CTRL_MASTER_SHIFT          1
#define SEC_CTRL_MASTER_MASK           0x00000002u
#define SEC_CTRL_AUTO_START_SHIFT      2
#define SEC_CTRL_AUTO_START_MASK       0x00000004u
#define SEC_CTRL_AUTO_RETRAIN_SHIFT    3
#define SEC_CTRL_AUTO_RETRAIN_MASK     0x00000008u
#define SEC_CTRL_FREEZE_SHIFT          4
#define SEC_CTRL_FREEZE_MASK           0x00000010u
#define SEC_CTRL_QUIET_SHIFT           5
#define SEC_CTRL_QUIET_MASK            0x00000020u
#define SEC_CTRL_FILTERED_ERROR_SHIFT  6
#define SEC_CTRL_FILTERED_ERROR_MASK   0x00000040u
#define SEC_CTRL_RESET                 0x0000004Cu

/* CMD, fields act once and read zero */
#define SEC_CMD_START_SHIFT       0
#define SEC_CMD_START_MASK        0x00000001u
#define SEC_CMD_HALT_SHIFT        1
#define SEC_CMD_HALT_MASK         0x00000002u
#define SEC_CMD_SWAP_SHIFT        2
#define SEC_CMD_SWAP_MASK         0x00000004u
#define SEC_CMD_SWAP_CLASS_SHIFT  4
#define SEC_CMD_SWAP_CLASS_MASK   0x00000030u
#define SEC_CMD_CAPTURE_SHIFT     6
#define SEC_CMD_CAPTURE_MASK      0x00000040u
#define SEC_CMD_ARM_SHIFT         7
#define SEC_CMD_ARM_MASK          0x00000080u

/* Swap classes for CMD.SWAP_CLASS */
#define SEC_SWAP_RX    1u
#define SEC_SWAP_TX    2u
#define SEC_SWAP_BOTH  3u

/* STATUS */
#define SEC_STATUS_SWAP_PENDING_SHIFT  0
#define SEC_STATUS_SWAP_PENDING_MASK   0x00000001u
#define SEC_STATUS_INIT_BUSY_SHIFT     1
#define SEC_STATUS_INIT_BUSY_MASK      0x00000002u
#define SEC_STATUS_CAPTURE_BUSY_SHIFT  2
#define SEC_STATUS_CAPTURE_BUSY_MASK   0x00000004u
#define SEC_STATUS_LOCK_SHIFT          3
#define SEC_STATUS_LOCK_MASK           0x00000008u
#define SEC_STATUS_FROZEN_SHIFT        4
#define SEC_STATUS_FROZEN_MASK         0x00000010u
#define SEC_STATUS_SET_READY_SHIFT     5
#define SEC_STATUS_SET_READY_MASK      0x00000020u
#define SEC_STATUS_PRECODER_ARMED_SHIFT 6
#define SEC_STATUS_PRECODER_ARMED_MASK 0x00000040u
#define SEC_STATUS_TRAIN_STATE_SHIFT   8
#define SEC_STATUS_TRAIN_STATE_MASK    0x00000700u

/* Sequencer states in STATUS.TRAIN_STATE and on train_state */
#define SEC_ST_IDLE      0u
#define SEC_ST_INIT      1u
#define SEC_ST_CANCEL    2u
#define SEC_ST_QUIET     3u
#define SEC_ST_EQUALIZE  4u
#define SEC_ST_TRACK     5u
#define SEC_ST_EXCHANGE  6u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define SEC_IRQ_STATUS_SWAP_DONE_SHIFT     0
#define SEC_IRQ_STATUS_SWAP_DONE_MASK      0x00000001u
#define SEC_IRQ_STATUS_CADENCE_ERR_SHIFT   1
#define SEC_IRQ_STATUS_CADENCE_ERR_MASK    0x00000002u
#define SEC_IRQ_STATUS_CLIP_SHIFT          2
#define SEC_IRQ_STATUS_CLIP_MASK           0x0000003Cu
#define SEC_IRQ_STATUS_OVF_INGRESS_SHIFT   6
#define SEC_IRQ_STATUS_OVF_INGRESS_MASK    0x00000040u
#define SEC_IRQ_STATUS_OVF_CANCEL_SHIFT    7
#define SEC_IRQ_STATUS_OVF_CANCEL_MASK     0x00000080u
#define SEC_IRQ_STATUS_OVF_FEXT_SHIFT      8
#define SEC_IRQ_STATUS_OVF_FEXT_MASK       0x00000100u
#define SEC_IRQ_STATUS_OVF_FFE_SHIFT       9
#define SEC_IRQ_STATUS_OVF_FFE_MASK        0x00000200u
#define SEC_IRQ_STATUS_OVF_SLICER_SHIFT    10
#define SEC_IRQ_STATUS_OVF_SLICER_MASK     0x00000400u
#define SEC_IRQ_STATUS_OVF_THP_SHIFT       11
#define SEC_IRQ_STATUS_OVF_THP_MASK        0x00000800u
#define SEC_IRQ_STATUS_TRAIN_FAIL_SHIFT    12
#define SEC_IRQ_STATUS_TRAIN_FAIL_MASK     0x00001000u
#define SEC_IRQ_STATUS_DIVERGE_SHIFT       13
#define SEC_IRQ_STATUS_DIVERGE_MASK        0x00002000u
#define SEC_IRQ_STATUS_TRAIN_DONE_SHIFT    14
#define SEC_IRQ_STATUS_TRAIN_DONE_MASK     0x00004000u
#define SEC_IRQ_STATUS_LOCK_LOST_SHIFT     15
#define SEC_IRQ_STATUS_LOCK_LOST_MASK      0x00008000u
#define SEC_IRQ_STATUS_CAPTURE_DONE_SHIFT  16
#define SEC_IRQ_STATUS_CAPTURE_DONE_MASK   0x00010000u
#define SEC_IRQ_STATUS_OVF_TIMING_SHIFT    17
#define SEC_IRQ_STATUS_OVF_TIMING_MASK     0x00020000u
#define SEC_IRQ_STATUS_SET_READY_SHIFT     18
#define SEC_IRQ_STATUS_SET_READY_MASK      0x00040000u
#define SEC_IRQ_ENABLE_ENABLE_SHIFT        0
#define SEC_IRQ_ENABLE_ENABLE_MASK         0x0007FFFFu
#define SEC_IRQ_ENABLE_RESET               0x00000000u

/* TRIM_p, DELAY_p */
#define SEC_TRIM_OFFSET_SHIFT  0
#define SEC_TRIM_OFFSET_MASK   0x000003FFu
#define SEC_TRIM_GAIN_SHIFT    16
#define SEC_TRIM_GAIN_MASK     0x0FFF0000u
#define SEC_TRIM_RESET         0x04000000u
#define SEC_DELAY_BULK_SHIFT   0
#define SEC_DELAY_BULK_MASK    0x0000001Fu
#define SEC_DELAY_ALIGN_SHIFT  8
#define SEC_DELAY_ALIGN_MASK   0x00003F00u
#define SEC_DELAY_RESET        0x00000000u

/* Clip detection and counters */
#define SEC_CLIP_CFG_LEVEL_SHIFT     0
#define SEC_CLIP_CFG_LEVEL_MASK      0x000001FFu
#define SEC_CLIP_CFG_HOLDOFF_SHIFT   16
#define SEC_CLIP_CFG_HOLDOFF_MASK    0xFFFF0000u
#define SEC_CLIP_CFG_RESET           0x010001FFu
#define SEC_CLIP_COUNT_COUNT_SHIFT   0
#define SEC_CLIP_COUNT_COUNT_MASK    0x0000FFFFu

/* SNR_p (dB, unsigned Q8.8) and MSE_p (Q8.16) */
#define SEC_SNR_SNR_SHIFT  0
#define SEC_SNR_SNR_MASK   0x0000FFFFu
#define SEC_MSE_MSE_SHIFT  0
#define SEC_MSE_MSE_MASK   0x00FFFFFFu

/* Start-up sequence */
#define SEC_CANCEL_LEN_LEN_SHIFT        0
#define SEC_CANCEL_LEN_LEN_MASK         0x000FFFFFu
#define SEC_CANCEL_LEN_RESET            0x00018000u
#define SEC_EQUALIZE_LEN_LEN_SHIFT      0
#define SEC_EQUALIZE_LEN_LEN_MASK       0x000FFFFFu
#define SEC_EQUALIZE_LEN_RESET          0x0000C000u
#define SEC_GEAR_LEN_0_LEN_SHIFT        0
#define SEC_GEAR_LEN_0_LEN_MASK         0x000FFFFFu
#define SEC_GEAR_LEN_0_RESET            0x00000800u
#define SEC_GEAR_LEN_1_LEN_SHIFT        0
#define SEC_GEAR_LEN_1_LEN_MASK         0x000FFFFFu
#define SEC_GEAR_LEN_1_GAIN_GEARS_SHIFT 24
#define SEC_GEAR_LEN_1_GAIN_GEARS_MASK  0x07000000u
#define SEC_GEAR_LEN_1_RESET            0x00000400u
#define SEC_GEAR_LEN_2_LEN_SHIFT        0
#define SEC_GEAR_LEN_2_LEN_MASK         0x000FFFFFu
#define SEC_GEAR_LEN_2_RESET            0x00002000u
#define SEC_EXCHANGE_LEN_LEN_SHIFT      0
#define SEC_EXCHANGE_LEN_LEN_MASK       0x000FFFFFu
#define SEC_EXCHANGE_LEN_RESET          0x00002000u
#define SEC_LINK_PARTNER_ARMED_SHIFT    0
#define SEC_LINK_PARTNER_ARMED_MASK     0x00000001u
#define SEC_LINK_RESET                  0x00000000u
#define SEC_CANCEL_CHECK_SHIFT_SHIFT    0
#define SEC_CANCEL_CHECK_SHIFT_MASK     0x0000001Fu
#define SEC_CANCEL_CHECK_RESET          0x00000007u
#define SEC_MSE_EQ_THRESH_SHIFT         0
#define SEC_MSE_EQ_THRESH_MASK          0x00FFFFFFu
#define SEC_MSE_EQ_RESET                0x0000C000u
#define SEC_MSE_DIV_THRESH_SHIFT        0
#define SEC_MSE_DIV_THRESH_MASK         0x00FFFFFFu
#define SEC_MSE_DIV_RESET               0x00002600u
#define SEC_MSE_DIV_THP_RESET           0x00002600u
#define SEC_DIV_COUNT_COUNT_SHIFT       0
#define SEC_DIV_COUNT_COUNT_MASK        0x000FFFFFu
#define SEC_DIV_COUNT_RESET             0x00001000u
#define SEC_MSE_CFG_LEAK_SHIFT          0
#define SEC_MSE_CFG_LEAK_MASK           0x0000000Fu
#define SEC_MSE_CFG_RESET               0x0000000Au
#define SEC_FFE_HOLD_VALUE_SHIFT        0
#define SEC_FFE_HOLD_VALUE_MASK         0x0003FFFFu
#define SEC_FFE_HOLD_RATIO_SHIFT        18
#define SEC_FFE_HOLD_RATIO_MASK         0x03FC0000u
#define SEC_FFE_HOLD_DRIFT_SHIFT        29
#define SEC_FFE_HOLD_DRIFT_MASK         0x20000000u
#define SEC_FFE_HOLD_SOURCE_SHIFT       30
#define SEC_FFE_HOLD_SOURCE_MASK        0x40000000u
#define SEC_FFE_HOLD_ENABLE_SHIFT       31
#define SEC_FFE_HOLD_ENABLE_MASK        0x80000000u
#define SEC_FFE_HOLD_RESET              0xC3C00000u
#define SEC_FFE_INIT_VALUE_SHIFT        0
#define SEC_FFE_INIT_VALUE_MASK         0x0003FFFFu
#define SEC_FFE_INIT_RESET              0x00002000u
#define SEC_FILT_CFG_SHIFT_SHIFT        0
#define SEC_FILT_CFG_SHIFT_MASK         0x0000000Fu
#define SEC_FILT_CFG_RESET              0x00000007u

/* Canceller step rule (STEP_OFFSET fields are signed quarter bits) */
#define SEC_STEP_RULE_ENABLE_SHIFT      0
#define SEC_STEP_RULE_ENABLE_MASK       0x00000001u
#define SEC_STEP_RULE_RESET             0x00000001u
#define SEC_STEP_OFFSET_ECHO_SHIFT      0
#define SEC_STEP_OFFSET_ECHO_MASK       0x000003FFu
#define SEC_STEP_OFFSET_NEXT_SHIFT      16
#define SEC_STEP_OFFSET_NEXT_MASK       0x03FF0000u
#define SEC_STEP_OFFSET_RESET           0x000E000Eu
#define SEC_W_CAP_CAP_SHIFT             0
#define SEC_W_CAP_CAP_MASK              0xFFFFFFFFu
#define SEC_W_CAP_RESET                 0x00300000u

/* Timing recovery */
#define SEC_TIMING_CFG_PAIRS_SHIFT        0
#define SEC_TIMING_CFG_PAIRS_MASK         0x0000000Fu
#define SEC_TIMING_CFG_KP_SHIFT_SHIFT     8
#define SEC_TIMING_CFG_KP_SHIFT_MASK      0x00001F00u
#define SEC_TIMING_CFG_KI_SHIFT_SHIFT     16
#define SEC_TIMING_CFG_KI_SHIFT_MASK      0x001F0000u
#define SEC_TIMING_CFG_RESET              0x0010080Fu
#define SEC_PHASE_CFG_MASTER_CODE_SHIFT   0
#define SEC_PHASE_CFG_MASTER_CODE_MASK    0x0000007Fu
#define SEC_PHASE_CFG_RESET               0x00000000u
#define SEC_LOCK_CFG_WINDOW_SHIFT         0
#define SEC_LOCK_CFG_WINDOW_MASK          0x0000FFFFu
#define SEC_LOCK_CFG_RESET                0x00000100u
#define SEC_PHASE_CODE_SHIFT              0
#define SEC_PHASE_CODE_MASK               0x0000007Fu
#define SEC_LOCK_LIMIT_LEN_SHIFT          0
#define SEC_LOCK_LIMIT_LEN_MASK           0x000FFFFFu
#define SEC_LOCK_LIMIT_RESET              0x00008000u
#define SEC_LOCK_MSE_THRESH_SHIFT         0
#define SEC_LOCK_MSE_THRESH_MASK          0x00FFFFFFu
#define SEC_LOCK_MSE_RESET                0x00002600u
#define SEC_LOCK_MSE_THP_RESET            0x00002600u
#define SEC_ACQ_TRY_LIMIT_SHIFT           0
#define SEC_ACQ_TRY_LIMIT_MASK            0x000FFFFFu
#define SEC_ACQ_TRY_RETRIES_SHIFT         24
#define SEC_ACQ_TRY_RETRIES_MASK          0x0F000000u
#define SEC_ACQ_TRY_RESET                 0x00000000u

/* Echo snapshot */
#define SEC_CAPTURE_CFG_FIRST_SHIFT  0
#define SEC_CAPTURE_CFG_FIRST_MASK   0x000001FFu
#define SEC_CAPTURE_CFG_COUNT_SHIFT  16
#define SEC_CAPTURE_CFG_COUNT_MASK   0x01FF0000u
#define SEC_CAPTURE_CFG_PAIR_SHIFT   28
#define SEC_CAPTURE_CFG_PAIR_MASK    0x30000000u
#define SEC_CAPTURE_CFG_RESET        0x01400000u

/* STEP_c_h_w, one 5-bit step shift per gear g, in word g / 4 (31 stops the class) */
#define SEC_STEP_GEAR_SHIFT(g)  (8u * ((g) % 4u))
#define SEC_STEP_GEAR_MASK(g)   (0x1Fu << SEC_STEP_GEAR_SHIFT(g))

/* STEP_c_h_w after reset, n = 2(3c + h) + w */
#define SEC_STEP_RESET_0  0x0C0B0A0Au
#define SEC_STEP_RESET_1  0x0F0F0F0Eu
#define SEC_STEP_RESET_2  0x1F1F1F1Fu
#define SEC_STEP_RESET_3  0x11111110u
#define SEC_STEP_RESET_4  0x13121111u
#define SEC_STEP_RESET_5  0x14141413u
#define SEC_STEP_RESET_6  0x0C0B0A0Au
#define SEC_STEP_RESET_7  0x0F0F0F0Eu
#define SEC_STEP_RESET_8  0x1F1F1F1Fu
#define SEC_STEP_RESET_9  0x11111110u
#define SEC_STEP_RESET_10 0x13121111u
#define SEC_STEP_RESET_11 0x14141413u
#define SEC_STEP_RESET_12 0x1F1F1F1Fu
#define SEC_STEP_RESET_13 0x1F1F1F1Fu
#define SEC_STEP_RESET_14 0x1F1F1F1Fu
#define SEC_STEP_RESET_15 0x13131211u
#define SEC_STEP_RESET_16 0x15141414u
#define SEC_STEP_RESET_17 0x16161615u
#define SEC_STEP_RESET_18 0x1F1F1F1Fu
#define SEC_STEP_RESET_19 0x1F1F1F1Fu
#define SEC_STEP_RESET_20 0x14141414u
#define SEC_STEP_RESET_21 0x17171513u
#define SEC_STEP_RESET_22 0x18181717u
#define SEC_STEP_RESET_23 0x19191918u
#define SEC_STEP_RESET_24 0x1F1F1F1Fu
#define SEC_STEP_RESET_25 0x1F1F1F1Fu
#define SEC_STEP_RESET_26 0x0D0D0D0Du
#define SEC_STEP_RESET_27 0x1111100Eu
#define SEC_STEP_RESET_28 0x12121211u
#define SEC_STEP_RESET_29 0x13131313u

#endif
