#ifndef ABT_REGS_H
#define ABT_REGS_H

/* IDENTIFICATION */
#define ABT_ID_ADDR        0x0000u
#define ABT_ID_VALUE       0x41425445u
#define ABT_VERSION_ADDR   0x0004u
#define ABT_VERSION_VALUE  0x00010000u

/* MODES */
#define ABT_MODE_ADDR              0x0010u
#define ABT_MODE_RESET             0x00000800u
#define ABT_MODE_RATE_SHIFT        0u
#define ABT_MODE_RATE_MASK         0x00000001u
#define ABT_MODE_ROLE_SHIFT        1u
#define ABT_MODE_ROLE_MASK         0x00000002u
#define ABT_MODE_LMS_ONLY_SHIFT    2u
#define ABT_MODE_LMS_ONLY_MASK     0x00000004u
#define ABT_MODE_ECHO_PARTS_SHIFT  8u
#define ABT_MODE_ECHO_PARTS_MASK   0x00000F00u
#define ABT_MODE_RATE_5G           0u
#define ABT_MODE_RATE_2G5          1u
#define ABT_MODE_ROLE_MASTER       0u
#define ABT_MODE_ROLE_SLAVE        1u

/* COMMANDS */
/* Each bit written as 1 gives a one-cycle pulse. */
#define ABT_CMD_ADDR              0x0014u
#define ABT_CMD_START_SHIFT       0u
#define ABT_CMD_START_MASK        0x00000001u
#define ABT_CMD_PROCEED_SHIFT     1u
#define ABT_CMD_PROCEED_MASK      0x00000002u
#define ABT_CMD_STOP_SHIFT        2u
#define ABT_CMD_STOP_MASK         0x00000004u
#define ABT_CMD_RETRAIN_SHIFT     3u
#define ABT_CMD_RETRAIN_MASK      0x00000008u
#define ABT_CMD_CAPTURE_SHIFT     4u
#define ABT_CMD_CAPTURE_MASK      0x00000010u
#define ABT_CMD_THP_COMMIT_SHIFT  5u
#define ABT_CMD_THP_COMMIT_MASK   0x00000020u

/* SNAPSHOT CAPTURE */
#define ABT_CAPTURE_ADDR          0x0018u
#define ABT_CAPTURE_RESET         0x00011000u
#define ABT_CAPTURE_PERIOD_SHIFT  0u
#define ABT_CAPTURE_PERIOD_MASK   0x0000FFFFu
#define ABT_CAPTURE_AUTO_SHIFT    16u
#define ABT_CAPTURE_AUTO_MASK     0x00010000u

/* TRAINING LIMITS */
#define ABT_LIMIT_ADDR              0x0020u
#define ABT_LIMIT_RESET             0x00401000u
#define ABT_LIMIT_BLOCKS_SHIFT      0u
#define ABT_LIMIT_BLOCKS_MASK       0x0000FFFFu
#define ABT_LIMIT_AGC_BLOCKS_SHIFT  16u
#define ABT_LIMIT_AGC_BLOCKS_MASK   0x00FF0000u

/* MSE THRESHOLDS AND MARGINS */
#define ABT_MSE_THRESH_ADDR           0x0024u
#define ABT_MSE_THRESH_RESET          0xB1000A00u
#define ABT_MSE_THRESH_EQ_SHIFT       0u
#define ABT_MSE_THRESH_EQ_MASK        0x0000FFFFu
#define ABT_MSE_THRESH_FLOOR_SHIFT    16u
#define ABT_MSE_THRESH_FLOOR_MASK     0x0FFF0000u
#define ABT_MSE_THRESH_RATIO_SHIFT    28u
#define ABT_MSE_THRESH_RATIO_MASK     0xF0000000u
#define ABT_MSE_MARGIN_ADDR           0x0028u
#define ABT_MSE_MARGIN_RESET          0x02800400u
#define ABT_MSE_MARGIN_CAPTURE_SHIFT  0u
#define ABT_MSE_MARGIN_CAPTURE_MASK   0x0000FFFFu
#define ABT_MSE_MARGIN_RESTORE_SHIFT  16u
#define ABT_MSE_MARGIN_RESTORE_MASK   0xFFFF0000u
#define ABT_RESTORE_ADDR              0x002Cu
#define ABT_RESTORE_RESET             0x00000080u
#define ABT_RESTORE_WINDOW_SHIFT      0u
#define ABT_RESTORE_WINDOW_MASK       0x0000FFFFu

/* FREEZE */
#define ABT_FREEZE_ADDR         0x0030u
#define ABT_FREEZE_RESET        0x01000008u
#define ABT_FREEZE_HOLD_SHIFT   0u
#define ABT_FREEZE_HOLD_MASK    0x000000FFu
#define ABT_FREEZE_LIMIT_SHIFT  16u
#define ABT_FREEZE_LIMIT_MASK   0xFFFF0000u

/* AGC AND TIMING */
#define ABT_AGC_ADDR                     0x0034u
#define ABT_AGC_RESET                    0x00000340u
#define ABT_AGC_TARGET_SHIFT             0u
#define ABT_AGC_TARGET_MASK              0x00000FFFu
#define ABT_TIMING_ADDR                  0x0038u
#define ABT_TIMING_RESET                 0x04006000u
#define ABT_TIMING_PHASE_CODE_SHIFT      0u
#define ABT_TIMING_PHASE_CODE_MASK       0x000003FFu
#define ABT_TIMING_TED_TARGET_SHIFT      10u
#define ABT_TIMING_TED_TARGET_MASK       0x0000FC00u
#define ABT_TIMING_LOCK_THRESHOLD_SHIFT  16u
#define ABT_TIMING_LOCK_THRESHOLD_MASK   0xFFFF0000u

/* RECEIVE POLARITY */
/* One bit per pair, pair 0 in bit 0, set where the PCS reports the pair inverted. */
#define ABT_POLARITY_ADDR          0x001Cu
#define ABT_POLARITY_RESET         0x00000000u
#define ABT_POLARITY_INVERT_SHIFT  0u
#define ABT_POLARITY_INVERT_MASK   0x0000000Fu

/* DESKEW */
#define ABT_DESKEW_ADDR         0x003Cu
#define ABT_DESKEW_RESET        0x00000000u
#define ABT_DESKEW_PAIR0_SHIFT  0u
#define ABT_DESKEW_PAIR0_MASK   0x0000001Fu
#define ABT_DESKEW_PAIR1_SHIFT  8u
#define ABT_DESKEW_PAIR1_MASK   0x00001F00u
#define ABT_DESKEW_PAIR2_SHIFT  16u
#define ABT_DESKEW_PAIR2_MASK   0x001F0000u
#define ABT_DESKEW_PAIR3_SHIFT  24u
#define ABT_DESKEW_PAIR3_MASK   0x1F000000u

/* GEAR SCHEDULES */
#define ABT_GEAR_BASE_ADDR          0x0040u
#define ABT_GEAR_ECHO_ADDR          0x0040u
#define ABT_GEAR_NEXT_ADDR          0x0044u
#define ABT_GEAR_FFE_ADDR           0x0048u
#define ABT_GEAR_DFE_ADDR           0x004Cu
#define ABT_GEAR_TKP_ADDR           0x0050u
#define ABT_GEAR_TKI_ADDR           0x0054u
#define ABT_GEAR_AGC_ADDR           0x0058u
#define ABT_GEAR_SHIFT0_SHIFT       0u
#define ABT_GEAR_SHIFT0_MASK        0x0000001Fu
#define ABT_GEAR_SHIFT1_SHIFT       5u
#define ABT_GEAR_SHIFT1_MASK        0x000003E0u
#define ABT_GEAR_SHIFT_TRACK_SHIFT  10u
#define ABT_GEAR_SHIFT_TRACK_MASK   0x00007C00u
#define ABT_GEAR_DUR0_SHIFT         16u
#define ABT_GEAR_DUR0_MASK          0x00FF0000u
#define ABT_GEAR_DUR1_SHIFT         24u
#define ABT_GEAR_DUR1_MASK          0xFF000000u
#define ABT_GEAR_ECHO_RESET         0x081848E6u
#define ABT_GEAR_NEXT_RESET         0x20204906u
#define ABT_GEAR_FFE_RESET          0x2814398Bu
#define ABT_GEAR_DFE_RESET          0x2814358Bu
#define ABT_GEAR_TKP_RESET          0x0810316Au
#define ABT_GEAR_TKI_RESET          0x08106B16u
#define ABT_GEAR_AGC_RESET          0x02022906u

/* STATUS */
#define ABT_STATUS_ADDR                 0x0080u
#define ABT_STATUS_STATE_SHIFT          0u
#define ABT_STATUS_STATE_MASK           0x0000000Fu
#define ABT_STATUS_STATE_IDLE           0u
#define ABT_STATUS_STATE_LISTEN         1u
#define ABT_STATUS_STATE_AGC            2u
#define ABT_STATUS_STATE_ECHO           3u
#define ABT_STATUS_STATE_NEXT           4u
#define ABT_STATUS_STATE_SILENT         5u
#define ABT_STATUS_STATE_TIMING         6u
#define ABT_STATUS_STATE_EQ             7u
#define ABT_STATUS_STATE_EXCHANGE       8u
#define ABT_STATUS_STATE_DATA           9u
#define ABT_STATUS_STATE_RESTORE        10u
#define ABT_STATUS_RATE_SHIFT           4u
#define ABT_STATUS_RATE_MASK            0x00000010u
#define ABT_STATUS_ROLE_SHIFT           5u
#define ABT_STATUS_ROLE_MASK            0x00000020u
#define ABT_STATUS_ECHO_PARTS_SHIFT     8u
#define ABT_STATUS_ECHO_PARTS_MASK      0x00000F00u
#define ABT_STATUS_LINK_UP_SHIFT        12u
#define ABT_STATUS_LINK_UP_MASK         0x00001000u
#define ABT_STATUS_SNAP_VALID_SHIFT     13u
#define ABT_STATUS_SNAP_VALID_MASK      0x00002000u
#define ABT_STATUS_SNAP_BUSY_SHIFT      14u
#define ABT_STATUS_SNAP_BUSY_MASK       0x00004000u
#define ABT_STATUS_THP_ARMED_SHIFT      15u
#define ABT_STATUS_THP_ARMED_MASK       0x00008000u
#define ABT_STATUS_THP_PRECODING_SHIFT  16u
#define ABT_STATUS_THP_PRECODING_MASK   0x00010000u
#define ABT_STATUS_FREQ_LOCK_SHIFT      17u
#define ABT_STATUS_FREQ_LOCK_MASK       0x00020000u
#define ABT_STATUS_FREEZE_SHIFT         20u
#define ABT_STATUS_FREEZE_MASK          0x00F00000u
#define ABT_STATUS_MODULO_ACTIVE_SHIFT  24u
#define ABT_STATUS_MODULO_ACTIVE_MASK   0x0F000000u
#define ABT_EPOCH_ADDR                  0x0084u
#define ABT_EPOCH_BLOCK_SHIFT           0u
#define ABT_EPOCH_BLOCK_MASK            0x0000FFFFu
#define ABT_EPOCH_THP_SWAP_SHIFT        16u
#define ABT_EPOCH_THP_SWAP_MASK         0xFFFF0000u
#define ABT_FREQ_ADDR                   0x0088u
#define ABT_FREQ_VALUE_SHIFT            0u
#define ABT_FREQ_VALUE_MASK             0x000FFFFFu
#define ABT_PHASE_ADDR                  0x008Cu
#define ABT_PHASE_CODE_SHIFT            0u
#define ABT_PHASE_CODE_MASK             0x000003FFu

/* INTERRUPTS */
/* The bit layout is the same in IRQ_STATUS, IRQ_ENABLE and IRQ_RAW. */
#define ABT_IRQ_STATUS_ADDR            0x0090u
#define ABT_IRQ_ENABLE_ADDR            0x0094u
#define ABT_IRQ_RAW_ADDR               0x0098u
#define ABT_IRQ_ENABLE_RESET           0x00000000u
#define ABT_IRQ_DATA_UP_SHIFT          0u
#define ABT_IRQ_DATA_UP_MASK           0x00000001u
#define ABT_IRQ_TIMEOUT_SHIFT          1u
#define ABT_IRQ_TIMEOUT_MASK           0x00000002u
#define ABT_IRQ_FALLBACK_SHIFT         2u
#define ABT_IRQ_FALLBACK_MASK          0x00000004u
#define ABT_IRQ_RESTORE_DONE_SHIFT     3u
#define ABT_IRQ_RESTORE_DONE_MASK      0x00000008u
#define ABT_IRQ_RESTORE_REFUSED_SHIFT  4u
#define ABT_IRQ_RESTORE_REFUSED_MASK   0x00000010u
#define ABT_IRQ_CAPTURE_DONE_SHIFT     5u
#define ABT_IRQ_CAPTURE_DONE_MASK      0x00000020u
#define ABT_IRQ_FREEZE_LIMIT_SHIFT     6u
#define ABT_IRQ_FREEZE_LIMIT_MASK      0x00000040u
#define ABT_IRQ_THP_SWAP_SHIFT         7u
#define ABT_IRQ_THP_SWAP_MASK          0x00000080u
#define ABT_IRQ_CLIP_SHIFT             8u
#define ABT_IRQ_CLIP_MASK              0x00000100u
#define ABT_IRQ_FREQ_LOCK_SHIFT        9u
#define ABT_IRQ_FREQ_LOCK_MASK         0x00000200u
#define ABT_IRQ_MSE_CHECK_FAIL_SHIFT   10u
#define ABT_IRQ_MSE_CHECK_FAIL_MASK    0x00000400u

/* PER-PAIR MEASUREMENTS */
#define ABT_PAIR_BASE_ADDR        0x00C0u
#define ABT_PAIR_STRIDE           0x0010u
#define ABT_PAIR_MSE_OFFSET       0x0000u
#define ABT_PAIR_MSE_LT_OFFSET    0x0004u
#define ABT_PAIR_DC_OFFSET        0x0008u
#define ABT_PAIR_AGC_GAIN_OFFSET  0x000Cu
#define ABT_PAIR_MSE_SHIFT        0u
#define ABT_PAIR_MSE_MASK         0x0000FFFFu
#define ABT_PAIR_DC_SHIFT         0u
#define ABT_PAIR_DC_MASK          0x0000FFFFu
#define ABT_PAIR_AGC_GAIN_SHIFT   0u
#define ABT_PAIR_AGC_GAIN_MASK    0x00000FFFu

/* THP SHADOW AND DFE TAPS */
/* One s3.10 tap per word, read back sign-extended. */
#define ABT_THP_SHADOW_BASE_ADDR  0x0400u
#define ABT_DFE_TAP_BASE_ADDR     0x0600u
#define ABT_TAP_PAIR_STRIDE       0x0080u
#define ABT_TAP_COEF_SHIFT        0u
#define ABT_TAP_COEF_MASK         0x00003FFFu

/* SNAPSHOT WINDOW */
#define ABT_SNAP_BASE_ADDR  0x2000u
#define ABT_SNAP_WORDS      2048u

/* ADDRESS HELPERS */
#define ABT_GEAR_ADDR(gear) (ABT_GEAR_BASE_ADDR + 4u * (gear))
#define ABT_PAIR_MSE_ADDR(pair) \
  (ABT_PAIR_BASE_ADDR + ABT_PAIR_STRIDE * (pair) + ABT_PAIR_MSE_OFFSET)
#define ABT_PAIR_MSE_LT_ADDR(pair) \
  (ABT_PAIR_BASE_ADDR + ABT_PAIR_STRIDE * (pair) + ABT_PAIR_MSE_LT_OFFSET)
#define ABT_PAIR_DC_ADDR(pair) \
  (ABT_PAIR_BASE_ADDR + ABT_PAIR_STRIDE * (pair) + ABT_PAIR_DC_OFFSET)
#define ABT_PAIR_AGC_GAIN_ADDR(pair) \
  (ABT_PAIR_BASE_ADDR + ABT_PAIR_STRIDE * (pair) + ABT_PAIR_AGC_GAIN_OFFSET)
#define ABT_THP_SHADOW_ADDR(pair, tap) \
  (ABT_THP_SHADOW_BASE_ADDR + ABT_TAP_PAIR_STRIDE * (pair) + 4u * (tap))
#define ABT_DFE_TAP_ADDR(pair, tap) \
  (ABT_DFE_TAP_BASE_ADDR + ABT_TAP_PAIR_STRIDE * (pair) + 4u * (tap))
#define ABT_SNAP_ADDR(word) (ABT_SNAP_BASE_ADDR + 4u * (word))

/* FIELD HELPERS */
/* ABT_FIELD_GET(MODE_ECHO_PARTS, word) gives the echo partition count. */
#define ABT_FIELD_GET(field, value) (((value) & ABT_##field##_MASK) >> ABT_##field##_SHIFT)
#define ABT_FIELD_PUT(field, value) \
  (((unsigned long)(value) << ABT_##field##_SHIFT) & ABT_##field##_MASK)

#endif
