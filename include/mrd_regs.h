/* Mardin-CR register map */
#ifndef MRD_REGS_H
#define MRD_REGS_H

#include <stdint.h>

#define MRD_FIELD(reg, field, value) \
  ((((uint32_t)(value)) << MRD_##reg##_##field##_SHIFT) & MRD_##reg##_##field##_MASK)
#define MRD_GET(reg, field, word) \
  ((((uint32_t)(word)) & MRD_##reg##_##field##_MASK) >> MRD_##reg##_##field##_SHIFT)

/* Addresses */
#define MRD_ID            0x000u
#define MRD_BUILD         0x004u
#define MRD_CTRL          0x010u
#define MRD_STATUS        0x014u
#define MRD_ACTION        0x018u
#define MRD_MODE          0x020u
#define MRD_SBPS          0x024u
#define MRD_SPREAD        0x028u
#define MRD_FEST          0x030u
#define MRD_NCO_CTRL      0x034u
#define MRD_NCO_FREQ      0x038u
#define MRD_FREQ_EST      0x03Cu
#define MRD_FE_CTRL       0x040u
#define MRD_FE_SKEW       0x044u
#define MRD_FE_DC_X       0x048u
#define MRD_FE_DC_Y       0x04Cu
#define MRD_FE_IQ_X       0x050u
#define MRD_FE_IQ_Y       0x054u
#define MRD_EQ_CTRL       0x060u
#define MRD_TED_CTRL      0x070u
#define MRD_RESID_FREQ    0x080u
#define MRD_EVM_X         0x084u
#define MRD_EVM_Y         0x088u
#define MRD_EVM_LEN       0x08Cu
#define MRD_SLIPS         0x090u
#define MRD_PILOT_ERR     0x094u
#define MRD_LOL_COUNT     0x098u
#define MRD_IRQ_STATUS    0x0A0u
#define MRD_IRQ_ENABLE    0x0A4u
#define MRD_TAP_BASE      0x400u
#define MRD_TAP_LAST      0x55Cu

#define MRD_ID_VALUE      0x4D524443u

/* Tap window: filter f (0 xx, 1 xy, 2 yx, 3 yy), position k (0..10) */
#define MRD_TAP_COUNT     44u
#define MRD_TAP_RE(f, k)  (MRD_TAP_BASE + 8u * (11u * (uint32_t)(f) + (uint32_t)(k)))
#define MRD_TAP_IM(f, k)  (MRD_TAP_RE(f, k) + 4u)
#define MRD_TAP_ONE       (1 << 18)

/* BUILD */
#define MRD_BUILD_PARALLEL_SHIFT   0
#define MRD_BUILD_PARALLEL_MASK    0x000000FFu
#define MRD_BUILD_LATENCY_SHIFT    8
#define MRD_BUILD_LATENCY_MASK     0x0000FF00u

/* CTRL */
#define MRD_CTRL_ACQUIRE_SHIFT       0
#define MRD_CTRL_ACQUIRE_MASK        0x00000001u
#define MRD_CTRL_FORCE_FORMAT_SHIFT  1
#define MRD_CTRL_FORCE_FORMAT_MASK   0x00000002u

/* STATUS */
#define MRD_STATUS_LOCK_SHIFT            0
#define MRD_STATUS_LOCK_MASK             0x00000001u
#define MRD_STATUS_FRAME_LOCK_SHIFT      1
#define MRD_STATUS_FRAME_LOCK_MASK       0x00000002u
#define MRD_STATUS_FRAMED_X_SHIFT        2
#define MRD_STATUS_FRAMED_X_MASK         0x00000004u
#define MRD_STATUS_FRAMED_Y_SHIFT        3
#define MRD_STATUS_FRAMED_Y_MASK         0x00000008u
#define MRD_STATUS_SWAP_SHIFT            4
#define MRD_STATUS_SWAP_MASK             0x00000010u
#define MRD_STATUS_SAME_POL_SHIFT        5
#define MRD_STATUS_SAME_POL_MASK         0x00000020u
#define MRD_STATUS_COMMIT_BUSY_SHIFT     6
#define MRD_STATUS_COMMIT_BUSY_MASK      0x00000040u
#define MRD_STATUS_FORMAT_PENDING_SHIFT  7
#define MRD_STATUS_FORMAT_PENDING_MASK   0x00000080u
#define MRD_STATUS_FORMAT_SHIFT          8
#define MRD_STATUS_FORMAT_MASK           0x00000100u
#define MRD_STATUS_SEQ_STATE_SHIFT       12
#define MRD_STATUS_SEQ_STATE_MASK        0x0000F000u
#define MRD_STATUS_XY_OFFSET_SHIFT       16
#define MRD_STATUS_XY_OFFSET_MASK        0x00FF0000u

/* ACTION (write only) */
#define MRD_ACTION_RESTART_SHIFT        0
#define MRD_ACTION_RESTART_MASK         0x00000001u
#define MRD_ACTION_COUNTER_CLEAR_SHIFT  1
#define MRD_ACTION_COUNTER_CLEAR_MASK   0x00000002u
#define MRD_ACTION_TAP_LOAD_SHIFT       2
#define MRD_ACTION_TAP_LOAD_MASK        0x00000004u

/* MODE (committed at a frame boundary) */
#define MRD_MODE_FORMAT_SHIFT     0
#define MRD_MODE_FORMAT_MASK      0x00000001u
#define MRD_MODE_JOINT_POL_SHIFT  4
#define MRD_MODE_JOINT_POL_MASK   0x00000010u
#define MRD_FORMAT_QPSK           0u
#define MRD_FORMAT_16QAM          1u

/* SBPS (committed at a frame boundary) */
#define MRD_SBPS_STAGES_SHIFT  0
#define MRD_SBPS_STAGES_MASK   0x00000007u
#define MRD_SBPS_WINDOW_SHIFT  4
#define MRD_SBPS_WINDOW_MASK   0x00000030u
#define MRD_SBPS_WINDOW_8      0u
#define MRD_SBPS_WINDOW_16     1u
#define MRD_SBPS_WINDOW_32     2u

/* SPREAD (committed at a frame boundary) */
#define MRD_SPREAD_AVG_LOG2_SHIFT  0
#define MRD_SPREAD_AVG_LOG2_MASK   0x0000000Fu
#define MRD_SPREAD_RING_L_SHIFT    4
#define MRD_SPREAD_RING_L_MASK     0x00000070u
#define MRD_SPREAD_SECTIONS_SHIFT  8
#define MRD_SPREAD_SECTIONS_MASK   0x00000700u
#define MRD_SPREAD_DEADZONE_SHIFT  16
#define MRD_SPREAD_DEADZONE_MASK   0x1FFF0000u
/* 0.1 rad in units of 2*pi/65536 rad */
#define MRD_SPREAD_DEADZONE_0P1RAD 1043u

/* FEST */
#define MRD_FEST_SIZE_SHIFT         0
#define MRD_FEST_SIZE_MASK          0x00000003u
#define MRD_FEST_ENABLE_SHIFT       4
#define MRD_FEST_ENABLE_MASK        0x00000010u
#define MRD_FEST_INTERVAL_US_SHIFT  16
#define MRD_FEST_INTERVAL_US_MASK   0xFFFF0000u

/* NCO */
#define MRD_NCO_CTRL_MANUAL_SHIFT  0
#define MRD_NCO_CTRL_MANUAL_MASK   0x00000001u
#define MRD_NCO_FREQ_FREQ_SHIFT    0
#define MRD_NCO_FREQ_FREQ_MASK     0x00FFFFFFu
#define MRD_FREQ_EST_FREQ_SHIFT    0
#define MRD_FREQ_EST_FREQ_MASK     0x00FFFFFFu
#define MRD_FREQ_EST_FLOOR_SHIFT   31
#define MRD_FREQ_EST_FLOOR_MASK    0x80000000u

/* FE */
#define MRD_FE_CTRL_DC_EN_SHIFT     0
#define MRD_FE_CTRL_DC_EN_MASK      0x00000001u
#define MRD_FE_CTRL_IQ_EN_SHIFT     1
#define MRD_FE_CTRL_IQ_EN_MASK      0x00000002u
#define MRD_FE_CTRL_SKEW_EN_SHIFT   2
#define MRD_FE_CTRL_SKEW_EN_MASK    0x00000004u
#define MRD_FE_CTRL_FREEZE_SHIFT    3
#define MRD_FE_CTRL_FREEZE_MASK     0x00000008u
#define MRD_FE_CTRL_DC_SHIFT_SHIFT  8
#define MRD_FE_CTRL_DC_SHIFT_MASK   0x00000F00u
#define MRD_FE_CTRL_IQ_SHIFT_SHIFT  12
#define MRD_FE_CTRL_IQ_SHIFT_MASK   0x0000F000u
#define MRD_FE_SKEW_X_SHIFT         0
#define MRD_FE_SKEW_X_MASK          0x0000003Fu
#define MRD_FE_SKEW_Y_SHIFT         8
#define MRD_FE_SKEW_Y_MASK          0x00003F00u

/* EQ */
#define MRD_EQ_CTRL_FREEZE_SHIFT      0
#define MRD_EQ_CTRL_FREEZE_MASK       0x00000001u
#define MRD_EQ_CTRL_MODE_SHIFT        4
#define MRD_EQ_CTRL_MODE_MASK         0x00000030u
#define MRD_EQ_CTRL_MU_SHIFT_SHIFT    8
#define MRD_EQ_CTRL_MU_SHIFT_MASK     0x00000F00u
#define MRD_EQ_CTRL_LEAK_SHIFT_SHIFT  12
#define MRD_EQ_CTRL_LEAK_SHIFT_MASK   0x0000F000u

/* TED */
#define MRD_TED_CTRL_MANUAL_SHIFT    0
#define MRD_TED_CTRL_MANUAL_MASK     0x00000001u
#define MRD_TED_CTRL_PI_CODE_SHIFT   8
#define MRD_TED_CTRL_PI_CODE_MASK    0x0000FF00u
#define MRD_TED_CTRL_KP_SHIFT_SHIFT  16
#define MRD_TED_CTRL_KP_SHIFT_MASK   0x000F0000u
#define MRD_TED_CTRL_KI_SHIFT_SHIFT  20
#define MRD_TED_CTRL_KI_SHIFT_MASK   0x00F00000u

/* Monitors */
#define MRD_EVM_LEN_LOG2_SHIFT     0
#define MRD_EVM_LEN_LOG2_MASK      0x0000001Fu
#define MRD_EVM_VALUE_SHIFT        0
#define MRD_EVM_VALUE_MASK         0x00FFFFFFu
#define MRD_LOL_COUNT_VALUE_SHIFT  0
#define MRD_LOL_COUNT_VALUE_MASK   0x0000FFFFu
#define MRD_PAIR_X_SHIFT           0
#define MRD_PAIR_X_MASK            0x0000FFFFu
#define MRD_PAIR_Y_SHIFT           16
#define MRD_PAIR_Y_MASK            0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define MRD_IRQ_LOCK           (1u << 0)
#define MRD_IRQ_LOSS_OF_LOCK   (1u << 1)
#define MRD_IRQ_SLIP_X         (1u << 2)
#define MRD_IRQ_SLIP_Y         (1u << 3)
#define MRD_IRQ_POL_GUARD      (1u << 4)
#define MRD_IRQ_FEST_FLOOR     (1u << 5)
#define MRD_IRQ_COMMIT_DONE    (1u << 6)
#define MRD_IRQ_FORMAT_CHANGE  (1u << 7)

#endif
