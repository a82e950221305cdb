/* Register header values for tb_mrd_ctl, looked up by name */
#include <string.h>

#include "../../include/mrd_regs.h"

struct entry {
  const char *name;
  unsigned value;
};

static const struct entry addr_table[] = {
    {"ID", MRD_ID},
    {"BUILD", MRD_BUILD},
    {"CTRL", MRD_CTRL},
    {"STATUS", MRD_STATUS},
    {"ACTION", MRD_ACTION},
    {"MODE", MRD_MODE},
    {"SBPS", MRD_SBPS},
    {"SPREAD", MRD_SPREAD},
    {"FEST", MRD_FEST},
    {"NCO_CTRL", MRD_NCO_CTRL},
    {"NCO_FREQ", MRD_NCO_FREQ},
    {"FREQ_EST", MRD_FREQ_EST},
    {"FE_CTRL", MRD_FE_CTRL},
    {"FE_SKEW", MRD_FE_SKEW},
    {"FE_DC_X", MRD_FE_DC_X},
    {"FE_DC_Y", MRD_FE_DC_Y},
    {"FE_IQ_X", MRD_FE_IQ_X},
    {"FE_IQ_Y", MRD_FE_IQ_Y},
    {"EQ_CTRL", MRD_EQ_CTRL},
    {"TED_CTRL", MRD_TED_CTRL},
    {"RESID_FREQ", MRD_RESID_FREQ},
    {"EVM_X", MRD_EVM_X},
    {"EVM_Y", MRD_EVM_Y},
    {"EVM_LEN", MRD_EVM_LEN},
    {"SLIPS", MRD_SLIPS},
    {"PILOT_ERR", MRD_PILOT_ERR},
    {"LOL_COUNT", MRD_LOL_COUNT},
    {"IRQ_STATUS", MRD_IRQ_STATUS},
    {"IRQ_ENABLE", MRD_IRQ_ENABLE},
    {"TAP", MRD_TAP_BASE},
    {0, 0}};

/* Union of the field masks of each register */
static const struct entry mask_table[] = {
    {"BUILD", MRD_BUILD_PARALLEL_MASK | MRD_BUILD_LATENCY_MASK},
    {"CTRL", MRD_CTRL_ACQUIRE_MASK | MRD_CTRL_FORCE_FORMAT_MASK},
    {"STATUS", MRD_STATUS_LOCK_MASK | MRD_STATUS_FRAME_LOCK_MASK | MRD_STATUS_FRAMED_X_MASK |
                   MRD_STATUS_FRAMED_Y_MASK | MRD_STATUS_SWAP_MASK | MRD_STATUS_SAME_POL_MASK |
                   MRD_STATUS_COMMIT_BUSY_MASK | MRD_STATUS_FORMAT_PENDING_MASK |
                   MRD_STATUS_FORMAT_MASK | MRD_STATUS_SEQ_STATE_MASK |
                   MRD_STATUS_XY_OFFSET_MASK},
    {"ACTION", MRD_ACTION_RESTART_MASK | MRD_ACTION_COUNTER_CLEAR_MASK | MRD_ACTION_TAP_LOAD_MASK},
    {"MODE", MRD_MODE_FORMAT_MASK | MRD_MODE_JOINT_POL_MASK},
    {"SBPS", MRD_SBPS_STAGES_MASK | MRD_SBPS_WINDOW_MASK},
    {"SPREAD", MRD_SPREAD_AVG_LOG2_MASK | MRD_SPREAD_RING_L_MASK | MRD_SPREAD_SECTIONS_MASK |
                   MRD_SPREAD_DEADZONE_MASK},
    {"FEST", MRD_FEST_SIZE_MASK | MRD_FEST_ENABLE_MASK | MRD_FEST_INTERVAL_US_MASK},
    {"NCO_CTRL", MRD_NCO_CTRL_MANUAL_MASK},
    {"NCO_FREQ", MRD_NCO_FREQ_FREQ_MASK},
    {"FREQ_EST", MRD_FREQ_EST_FREQ_MASK | MRD_FREQ_EST_FLOOR_MASK},
    {"FE_CTRL", MRD_FE_CTRL_DC_EN_MASK | MRD_FE_CTRL_IQ_EN_MASK | MRD_FE_CTRL_SKEW_EN_MASK |
                    MRD_FE_CTRL_FREEZE_MASK | MRD_FE_CTRL_DC_SHIFT_MASK | MRD_FE_CTRL_IQ_SHIFT_MASK},
    {"FE_SKEW", MRD_FE_SKEW_X_MASK | MRD_FE_SKEW_Y_MASK},
    {"EQ_CTRL", MRD_EQ_CTRL_FREEZE_MASK | MRD_EQ_CTRL_MODE_MASK | MRD_EQ_CTRL_MU_SHIFT_MASK |
                    MRD_EQ_CTRL_LEAK_SHIFT_MASK},
    {"TED_CTRL", MRD_TED_CTRL_MANUAL_MASK | MRD_TED_CTRL_PI_CODE_MASK | MRD_TED_CTRL_KP_SHIFT_MASK |
                     MRD_TED_CTRL_KI_SHIFT_MASK},
    {"RESID_FREQ", MRD_PAIR_X_MASK | MRD_PAIR_Y_MASK},
    {"EVM_X", MRD_EVM_VALUE_MASK},
    {"EVM_Y", MRD_EVM_VALUE_MASK},
    {"EVM_LEN", MRD_EVM_LEN_LOG2_MASK},
    {"LOL_COUNT", MRD_LOL_COUNT_VALUE_MASK},
    {"SLIPS", MRD_PAIR_X_MASK | MRD_PAIR_Y_MASK},
    {"PILOT_ERR", MRD_PAIR_X_MASK | MRD_PAIR_Y_MASK},
    {"IRQ_STATUS", MRD_IRQ_LOCK | MRD_IRQ_LOSS_OF_LOCK | MRD_IRQ_SLIP_X | MRD_IRQ_SLIP_Y |
                       MRD_IRQ_POL_GUARD | MRD_IRQ_FEST_FLOOR | MRD_IRQ_COMMIT_DONE |
                       MRD_IRQ_FORMAT_CHANGE},
    {"IRQ_BITS", (MRD_IRQ_LOCK == 1u) | (MRD_IRQ_LOSS_OF_LOCK == 2u) << 1 |
                     (MRD_IRQ_SLIP_X == 4u) << 2 | (MRD_IRQ_SLIP_Y == 8u) << 3 |
                     (MRD_IRQ_POL_GUARD == 16u) << 4 | (MRD_IRQ_FEST_FLOOR == 32u) << 5 |
                     (MRD_IRQ_COMMIT_DONE == 64u) << 6 | (MRD_IRQ_FORMAT_CHANGE == 128u) << 7},
    {"ID_VALUE", MRD_ID_VALUE},
    {"TAP_LAST", MRD_TAP_LAST},
    {"TAP_COUNT", MRD_TAP_COUNT},
    {"TAP_ONE", MRD_TAP_ONE},
    {"TAP_RE_3_7", MRD_TAP_RE(3, 7)},
    {"TAP_IM_3_7", MRD_TAP_IM(3, 7)},
    {"DEADZONE_0P1RAD", MRD_SPREAD_DEADZONE_0P1RAD},
    {0, 0}};

static unsigned lookup(const struct entry *table, const char *name) {
  for (; table->name; table++)
    if (strcmp(table->name, name) == 0) return table->value;
  return 0xDEADBEEFu;
}

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

unsigned tb_hdr_addr(const char *name) { return lookup(addr_table, name); }

unsigned tb_hdr_value(const char *name) { return lookup(mask_table, name); }

#ifdef __cplusplus
}
#endif
