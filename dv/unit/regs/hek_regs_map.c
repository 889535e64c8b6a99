/* Register header values for the hek_regs unit testbench */
#include "hek_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int hek_header_offset(int index)
{
  static const unsigned offsets[] = {
    HEK_ID, HEK_CTRL, HEK_TRAIN, HEK_STATUS, HEK_IRQ_STATUS, HEK_IRQ_ENABLE,
    HEK_TDR, HEK_TDR_START, HEK_QUIET, HEK_RESID, HEK_CLIP, HEK_CONVERGE,
    HEK_MSE_THR, HEK_BACKOFF, HEK_EC_GEAR, HEK_FFE_GEAR, HEK_DFE_GEAR,
    HEK_TIMING, HEK_STEP, HEK_AGC, HEK_AGC_DC, HEK_MSE, HEK_PN_SEED,
    HEK_COEF_SEL, HEK_COEF_DATA, HEK_DC_CFG, HEK_PEER, HEK_DATA_GATE,
    HEK_TAIL, HEK_TAIL_GAIN};
  if (index < 0 || index >= (int)(sizeof offsets / sizeof offsets[0])) {
    return -1;
  }
  return (int)offsets[index];
}

/* Reset value by offset for the registers with a fixed one, -1 otherwise */
long long hek_header_reset(int offset)
{
  switch ((unsigned)offset) {
  case HEK_ID: return HEK_ID_VALUE;
  case HEK_CTRL: return HEK_CTRL_RESET;
  case HEK_TRAIN: return HEK_TRAIN_RESET;
  case HEK_IRQ_STATUS: return HEK_IRQ_STATUS_RESET;
  case HEK_IRQ_ENABLE: return HEK_IRQ_ENABLE_RESET;
  case HEK_TDR_START: return HEK_TDR_START_RESET;
  case HEK_QUIET: return HEK_QUIET_RESET;
  case HEK_RESID: return HEK_RESID_RESET;
  case HEK_CLIP: return HEK_CLIP_RESET;
  case HEK_CONVERGE: return HEK_CONVERGE_RESET;
  case HEK_MSE_THR: return HEK_MSE_THR_RESET;
  case HEK_BACKOFF: return HEK_BACKOFF_RESET;
  case HEK_EC_GEAR: return HEK_EC_GEAR_RESET;
  case HEK_FFE_GEAR: return HEK_FFE_GEAR_RESET;
  case HEK_DFE_GEAR: return HEK_DFE_GEAR_RESET;
  case HEK_TIMING: return HEK_TIMING_RESET;
  case HEK_STEP: return HEK_STEP_RESET;
  case HEK_AGC: return HEK_AGC_RESET;
  case HEK_PN_SEED: return HEK_PN_SEED_RESET;
  case HEK_COEF_SEL: return HEK_COEF_SEL_RESET;
  case HEK_DC_CFG: return HEK_DC_CFG_RESET;
  case HEK_PEER: return HEK_PEER_RESET;
  case HEK_DATA_GATE: return HEK_DATA_GATE_RESET;
  case HEK_TAIL: return HEK_TAIL_RESET;
  default: return -1;
  }
}

/* Union of the field masks of one register, 0 for an unknown offset */
long long hek_header_fields(int offset)
{
  switch ((unsigned)offset) {
  case HEK_ID: return 0xFFFFFFFFu;
  case HEK_CTRL:
    return HEK_CTRL_ROLE_MASK | HEK_CTRL_EC_FREEZE_MASK | HEK_CTRL_FFE_FREEZE_MASK |
           HEK_CTRL_DFE_FREEZE_MASK | HEK_CTRL_TIMING_FREEZE_MASK |
           HEK_CTRL_CONV_LATENCY_MASK | HEK_CTRL_FFE_MAIN_MASK;
  case HEK_TRAIN:
    return HEK_TRAIN_START_MASK | HEK_TRAIN_STOP_MASK | HEK_TRAIN_RETRIES_MASK;
  case HEK_STATUS:
    return HEK_STATUS_PHASE_MASK | HEK_STATUS_RETRIES_LEFT_MASK | HEK_STATUS_CAUSE_MASK |
           HEK_STATUS_LINK_MASK | HEK_STATUS_GATE_EXPIRED_MASK;
  case HEK_IRQ_STATUS:
  case HEK_IRQ_ENABLE: return HEK_IRQ_ALL_MASK;
  case HEK_TDR: return HEK_TDR_LAG_MASK | HEK_TDR_AMPLITUDE_MASK;
  case HEK_TDR_START: return HEK_TDR_START_TDR_START_MASK;
  case HEK_QUIET: return HEK_QUIET_THR_MASK | HEK_QUIET_BLOCKS_MASK | HEK_QUIET_TIMEOUT_MASK;
  case HEK_RESID:
    return HEK_RESID_THR_MASK | HEK_RESID_SETTLE_EXP_MASK | HEK_RESID_CHECK_SHIFT_MASK;
  case HEK_CLIP: return HEK_CLIP_LIMIT_MASK;
  case HEK_CONVERGE:
    return HEK_CONVERGE_CONV_TIMEOUT_MASK | HEK_CONVERGE_HOLD_EXP_MASK |
           HEK_CONVERGE_ACT_MIN_MASK;
  case HEK_MSE_THR: return HEK_MSE_THR_DATA_THR_MASK | HEK_MSE_THR_LOSS_THR_MASK;
  case HEK_BACKOFF:
    return HEK_BACKOFF_SEED_MASK | HEK_BACKOFF_WIDTH_MASK | HEK_BACKOFF_UNIT_MASK;
  case HEK_EC_GEAR:
  case HEK_FFE_GEAR:
  case HEK_DFE_GEAR: return HEK_GEAR0_MASK | HEK_GEAR1_MASK | HEK_GEAR2_MASK;
  case HEK_TIMING: return HEK_TIMING_KP_SHIFT_MASK | HEK_TIMING_KI_SHIFT_MASK;
  case HEK_STEP: return HEK_STEP_REQUEST_MASK | HEK_STEP_DIR_MASK;
  case HEK_AGC: return HEK_AGC_INIT_MASK | HEK_AGC_BLOCKS_MASK | HEK_AGC_TARGET_MASK;
  case HEK_AGC_DC: return HEK_AGC_DC_CODE_MASK | HEK_AGC_DC_DC_MASK;
  case HEK_MSE: return HEK_MSE_MSE_MASK;
  case HEK_PN_SEED: return HEK_PN_SEED_PN_SEED_MASK;
  case HEK_COEF_SEL: return HEK_COEF_SEL_INDEX_MASK | HEK_COEF_SEL_BANK_MASK;
  case HEK_COEF_DATA: return HEK_COEF_DATA_DATA_MASK | HEK_COEF_DATA_VALID_MASK;
  case HEK_DC_CFG: return HEK_DC_CFG_DC_SHIFT_MASK;
  case HEK_PEER:
    return HEK_PEER_BLOCKS_MASK | HEK_PEER_TIMEOUT_MASK | HEK_PEER_SLAVE_QUIET_MASK;
  case HEK_DATA_GATE: return HEK_DATA_GATE_THR_MASK | HEK_DATA_GATE_WINDOWS_MASK;
  case HEK_TAIL: return HEK_TAIL_POLE_MASK | HEK_TAIL_EN_MASK | HEK_TAIL_STEP_MASK;
  case HEK_TAIL_GAIN: return HEK_TAIL_GAIN_K0_MASK | HEK_TAIL_GAIN_K1_MASK;
  default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
