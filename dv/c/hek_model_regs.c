/* Reference model of Helike-EC: registers, interrupt, coefficient readback and read masks. */
#include "hek_model_int.h"

/* register index of a byte offset, -1 when unmapped */
static int reg_index(int addr) {
  if (addr < 0 || (addr & 3) != 0 || addr >= (int)(HEK_REG_COUNT * 4)) return -1;
  return addr >> 2;
}

/* Cycles over which a bit must hold still before a read may check it. The
   specification ties phase changes and events to slot cycles but leaves the
   register path latency open, and the front end and equalizer deliver their
   values some cycles after the model, which settles each pair as it closes. */
static int settle_cycles(int index) {
  switch (index << 2) {
    case HEK_STATUS:
      return 3;
    case HEK_IRQ_STATUS:
      return 4;
    case HEK_TDR:
    case HEK_COEF_DATA:
      return 2;
    case HEK_AGC_DC:
    case HEK_MSE:
      return 30;
    default:
      return 0;
  }
}

void hek_m_regs_reset(struct hek_model *m) {
  m->ctrl = HEK_CTRL_RESET;
  m->train = HEK_TRAIN_RESET;
  m->irq_enable = HEK_IRQ_ENABLE_RESET;
  m->tdr_start = HEK_TDR_START_RESET;
  m->quiet = HEK_QUIET_RESET;
  m->resid = HEK_RESID_RESET;
  m->clip = HEK_CLIP_RESET;
  m->converge = HEK_CONVERGE_RESET;
  m->mse_thr = HEK_MSE_THR_RESET;
  m->backoff = HEK_BACKOFF_RESET;
  m->ec_gear = HEK_EC_GEAR_RESET;
  m->ffe_gear = HEK_FFE_GEAR_RESET;
  m->dfe_gear = HEK_DFE_GEAR_RESET;
  m->timing = HEK_TIMING_RESET;
  m->agc = HEK_AGC_RESET;
  m->pn_seed = HEK_PN_SEED_RESET;
  m->coef_sel = HEK_COEF_SEL_RESET;
  m->dc_cfg = HEK_DC_CFG_RESET;
  m->peer = HEK_PEER_RESET;
  m->data_gate = HEK_DATA_GATE_RESET;
  m->gate_expired = 0;
  m->tail = HEK_TAIL_RESET;
  m->irq_status = HEK_IRQ_STATUS_RESET;
  m->tdr = HEK_TDR_RESET;
}

/* changes of FFE and DFE words, for the readback mask */
void hek_m_coef_log(struct hek_model *m, int bank, int index, int32_t before) {
  struct hek_coef_update *entry = &m->coef_log[m->coef_log_count % HEK_COEF_LOG];
  entry->cycle = m->cycle;
  entry->bank = bank;
  entry->index = index;
  entry->before = before;
  m->coef_log_count++;
}

static int32_t coef_word(const struct hek_model *m, int bank, int index) {
  if (bank == (int)HEK_BANK_FFE) return m->ffe[index];
  if (bank == (int)HEK_BANK_DFE) return m->dfe[index + 1];
  return (int32_t)hek_asr(m->word[index], 8);
}

static int coef_in_range(int bank, int index) {
  if (bank == (int)HEK_BANK_EC) return index < HEK_TAPS;
  if (bank == (int)HEK_BANK_FFE) return index < HEK_FFE_TAPS;
  if (bank == (int)HEK_BANK_DFE) return index < HEK_DFE_TAPS;
  return 0;
}

static void coef_request(struct hek_model *m, uint32_t data) {
  long long slot = m->pair_closed ? m->slot - 1 : m->slot;
  m->coef_sel = data & (HEK_COEF_SEL_INDEX_MASK | HEK_COEF_SEL_BANK_MASK);
  m->coef_bank = (int)hek_field(data, HEK_COEF_SEL_BANK_MASK, HEK_COEF_SEL_BANK_SHIFT);
  m->coef_index = (int)hek_field(data, HEK_COEF_SEL_INDEX_MASK, HEK_COEF_SEL_INDEX_SHIFT);
  m->coef_write_cycle = m->cycle;
  m->coef_slots = 0;
  m->coef_valid = 0;
  m->coef_pending = coef_in_range(m->coef_bank, m->coef_index);
  /* The FFE words have no defined value before the first CONVERGE slot. A DFE
     request in the first two CONVERGE slots, or in the cycle before them, waits
     for the end of slot m_c + 3 (see also hek_m_coef_converge). */
  m->coef_undefined = m->coef_bank == (int)HEK_BANK_FFE && m->converge_slot < 0;
  m->coef_late = m->coef_bank == (int)HEK_BANK_DFE && hek_m_eq_phase(m->phase) &&
                 m->converge_slot >= 0 && slot <= m->converge_slot + 1;
  /* The EC capture has no bound yet, so VALID, DATA and COEF_READY stay
     unchecked after an EC request until a later request replaces it. */
  if (m->coef_pending && m->coef_bank == (int)HEK_BANK_EC) m->coef_ready_unsure = 2;
  else if (m->coef_ready_unsure == 2) m->coef_ready_unsure = 1;
}

/* A DFE request in the last twelve cycles before the first CONVERGE slot, at
   the entry to CONVERGE */
void hek_m_coef_converge(struct hek_model *m) {
  if (m->coef_pending && m->coef_bank == (int)HEK_BANK_DFE && m->cycle - m->coef_write_cycle <= 11) {
    m->coef_late = 1;
  }
}

/* An FFE or DFE capture is certain within two slots while the equalizer runs
   and within 20 cycles when it does not. We settle it at the later bound, so a
   read from 21 cycles after the write on must see it. A late DFE request
   settles at the end of slot m_c + 3. */
void hek_m_coef_cycle(struct hek_model *m) {
  long long age;
  int running;
  if (!m->coef_pending || m->coef_bank == (int)HEK_BANK_EC) return;
  if (m->pair_closed) m->coef_slots++;
  age = m->cycle - m->coef_write_cycle;
  running = hek_m_eq_phase(m->phase);
  if (age < 20) return;
  if (running && m->coef_late) {
    long long last = m->converge_slot + 3;
    if (m->slot < last || (m->slot == last && !m->pair_closed)) return;
  } else if (running && m->coef_slots < 3) {
    return;
  }
  {
    int32_t value = coef_word(m, m->coef_bank, m->coef_index);
    uint32_t unsure = 0;
    long long first = m->coef_log_count > HEK_COEF_LOG ? m->coef_log_count - HEK_COEF_LOG : 0;
    long long i;
    for (i = m->coef_log_count - 1; i >= first; i--) {
      const struct hek_coef_update *entry = &m->coef_log[i % HEK_COEF_LOG];
      if (entry->cycle < m->coef_write_cycle - 30) break;
      if (entry->bank == m->coef_bank && entry->index == m->coef_index) {
        unsure |= (uint32_t)(entry->before ^ value);
      }
    }
    if (m->coef_undefined) unsure = HEK_COEF_DATA_DATA_MASK;
    m->coef_data = value;
    m->coef_unsure = unsure & HEK_COEF_DATA_DATA_MASK;
    m->coef_valid = 1;
    m->coef_pending = 0;
    hek_m_event(m, IRQ_COEF_READY);
  }
}

/* value of a register in the current cycle, and the bits the model cannot know */
static uint32_t reg_value(const struct hek_model *m, int index, uint32_t *unknown) {
  uint32_t value = 0;
  *unknown = 0;
  switch (index << 2) {
    case HEK_ID:
      value = HEK_ID_VALUE;
      break;
    case HEK_CTRL:
      value = m->ctrl;
      break;
    case HEK_TRAIN:
      value = m->train & HEK_TRAIN_RETRIES_MASK;
      break;
    case HEK_STATUS:
      value = (uint32_t)m->phase | ((uint32_t)m->retries_left << HEK_STATUS_RETRIES_LEFT_SHIFT) |
              ((uint32_t)m->cause << HEK_STATUS_CAUSE_SHIFT) |
              (m->phase == PH_DATA ? HEK_STATUS_LINK_MASK : 0u) |
              (m->gate_expired ? HEK_STATUS_GATE_EXPIRED_MASK : 0u);
      if (!m->retries_known) *unknown |= HEK_STATUS_RETRIES_LEFT_MASK;
      break;
    case HEK_IRQ_STATUS:
      value = m->irq_status;
      if (m->coef_ready_unsure) *unknown |= HEK_IRQ_COEF_READY_MASK;
      if (m->coef_pending) *unknown |= HEK_IRQ_COEF_READY_MASK;
      if (m->cycle <= m->tdr_unsure_until) *unknown |= HEK_IRQ_TDR_DONE_MASK;
      break;
    case HEK_IRQ_ENABLE:
      value = m->irq_enable;
      break;
    case HEK_TDR:
      value = m->tdr;
      if (m->cycle <= m->tdr_unsure_until) *unknown = 0xFFFFF0FFu;
      break;
    case HEK_TDR_START:
      value = m->tdr_start;
      break;
    case HEK_QUIET:
      value = m->quiet;
      break;
    case HEK_RESID:
      value = m->resid;
      break;
    case HEK_CLIP:
      value = m->clip;
      break;
    case HEK_CONVERGE:
      value = m->converge;
      break;
    case HEK_MSE_THR:
      value = m->mse_thr;
      break;
    case HEK_BACKOFF:
      value = m->backoff;
      break;
    case HEK_EC_GEAR:
      value = m->ec_gear;
      break;
    case HEK_FFE_GEAR:
      value = m->ffe_gear;
      break;
    case HEK_DFE_GEAR:
      value = m->dfe_gear;
      break;
    case HEK_TIMING:
      value = m->timing;
      break;
    case HEK_STEP:
      value = 0;
      break;
    case HEK_AGC:
      value = m->agc;
      break;
    case HEK_AGC_DC:
      value = ((uint32_t)m->agc_code & HEK_AGC_DC_CODE_MASK) |
              (((uint32_t)m->dc << HEK_AGC_DC_DC_SHIFT) & HEK_AGC_DC_DC_MASK);
      /* dc_seed is taken back if the load-pass slot is cut, which we learn
         only at its phase-1 strobe, so dc is not predicted in that slot */
      if (m->seed_slot) *unknown |= HEK_AGC_DC_DC_MASK;
      break;
    case HEK_MSE:
      value = (uint32_t)m->mse & HEK_MSE_MSE_MASK;
      if (!m->mse_known) *unknown |= HEK_MSE_MSE_MASK;
      break;
    case HEK_PN_SEED:
      value = m->pn_seed;
      break;
    case HEK_COEF_SEL:
      value = m->coef_sel;
      break;
    case HEK_COEF_DATA:
      if (m->coef_valid) {
        value = HEK_COEF_DATA_VALID_MASK | ((uint32_t)m->coef_data & HEK_COEF_DATA_DATA_MASK);
        *unknown = m->coef_unsure;
      } else if (m->coef_pending) {
        *unknown = HEK_COEF_DATA_VALID_MASK | HEK_COEF_DATA_DATA_MASK;
      } else {
        *unknown = HEK_COEF_DATA_DATA_MASK;
      }
      break;
    case HEK_DC_CFG:
      value = m->dc_cfg;
      break;
    case HEK_PEER:
      value = m->peer;
      break;
    case HEK_DATA_GATE:
      value = m->data_gate;
      break;
    case HEK_TAIL:
      value = m->tail;
      break;
    case HEK_TAIL_GAIN:
      value = hek_m_tail_gain_read(m->tail_k[0], m->tail_k[1]);
      if (m->tail_undefined) *unknown = HEK_TAIL_GAIN_K0_MASK | HEK_TAIL_GAIN_K1_MASK;
      break;
    default:
      break;
  }
  return value;
}

void hek_m_snapshot(struct hek_model *m) {
  int i;
  uint32_t unknown;
  for (i = 0; i < HEK_NUM_REGS; i++) {
    m->history[m->cycle % HEK_HISTORY][i] = reg_value(m, i, &unknown);
  }
  m->history_cycle = m->cycle;
}

int hek_m_read(struct hek_model *m, int addr, uint32_t *data, uint32_t *mask) {
  int index = reg_index(addr);
  uint32_t unknown;
  uint32_t value;
  uint32_t moved = 0;
  int settle;
  int i;
  if (index < 0) {
    *data = 0;
    *mask = 0;
    return 0;
  }
  value = reg_value(m, index, &unknown);
  settle = settle_cycles(index);
  for (i = 1; i <= settle && i <= m->cycle && i < HEK_HISTORY; i++) {
    moved |= value ^ m->history[(m->cycle - i) % HEK_HISTORY][index];
  }
  *data = value;
  *mask = ~(unknown | moved);
  return 1;
}

/* writes of this cycle, at its closing edge */
void hek_m_apply_writes(struct hek_model *m) {
  uint32_t clear = 0;
  int i;
  for (i = 0; i < m->write_count; i++) {
    uint32_t data = m->writes[i].data;
    switch ((uint32_t)m->writes[i].addr) {
      case HEK_CTRL:
        m->ctrl = data & 0x0000F71Fu;
        break;
      case HEK_TRAIN:
        m->train = data & HEK_TRAIN_RETRIES_MASK;
        if (data & HEK_TRAIN_STOP_MASK) {
          m->command = 2;
          m->command_cycle = m->cycle;
        } else if (data & HEK_TRAIN_START_MASK) {
          m->command = 1;
          m->command_cycle = m->cycle;
        }
        break;
      case HEK_IRQ_STATUS:
        clear |= data & HEK_IRQ_ALL_MASK;
        break;
      case HEK_IRQ_ENABLE:
        m->irq_enable = data & HEK_IRQ_ALL_MASK;
        break;
      case HEK_TDR_START:
        m->tdr_start = data & HEK_TDR_START_TDR_START_MASK;
        break;
      case HEK_QUIET:
        m->quiet = data;
        break;
      case HEK_RESID:
        m->resid = data & 0x00FFFFFFu;
        break;
      case HEK_CLIP:
        m->clip = data & HEK_CLIP_LIMIT_MASK;
        break;
      case HEK_CONVERGE:
        m->converge = data & 0x00FF0FFFu;
        break;
      case HEK_MSE_THR:
        m->mse_thr = data;
        break;
      case HEK_BACKOFF:
        m->backoff = data & 0xFF07FFFFu;
        m->seed_load = 1;
        m->seed_value = data & HEK_BACKOFF_SEED_MASK;
        break;
      case HEK_EC_GEAR:
        m->ec_gear = data & 0x00FFFFFFu;
        break;
      case HEK_FFE_GEAR:
        m->ffe_gear = data & 0x00FFFFFFu;
        break;
      case HEK_DFE_GEAR:
        m->dfe_gear = data & 0x00FFFFFFu;
        break;
      case HEK_TIMING:
        m->timing = data & 0x00000F0Fu;
        break;
      case HEK_STEP:
        if (data & HEK_STEP_REQUEST_MASK) {
          m->step_command = 1;
          m->step_command_dir = (int)hek_field(data, HEK_STEP_DIR_MASK, HEK_STEP_DIR_SHIFT);
        }
        break;
      case HEK_AGC:
        m->agc = data & 0x03FFFF3Fu;
        break;
      case HEK_PN_SEED:
        m->pn_seed = data & HEK_PN_SEED_PN_SEED_MASK;
        break;
      case HEK_COEF_SEL:
        coef_request(m, data);
        break;
      case HEK_DC_CFG:
        m->dc_cfg = data & HEK_DC_CFG_DC_SHIFT_MASK;
        break;
      case HEK_PEER:
        m->peer = data & (HEK_PEER_BLOCKS_MASK | HEK_PEER_TIMEOUT_MASK | HEK_PEER_SLAVE_QUIET_MASK);
        break;
      case HEK_DATA_GATE:
        m->data_gate = data & (HEK_DATA_GATE_THR_MASK | HEK_DATA_GATE_WINDOWS_MASK);
        break;
      case HEK_TAIL:
        m->tail = data & (HEK_TAIL_POLE_MASK | HEK_TAIL_EN_MASK | HEK_TAIL_STEP_MASK);
        break;
      default:
        break;
    }
  }
  m->write_count = 0;
  if ((clear & HEK_IRQ_COEF_READY_MASK) && m->coef_ready_unsure == 1) m->coef_ready_unsure = 0;
  /* A clear while an FFE or DFE capture is pending may land before or after the
     block's capture, which the model settles only at the bound. */
  if ((clear & HEK_IRQ_COEF_READY_MASK) && m->coef_ready_unsure == 0
      && (m->coef_pending || (m->events & HEK_IRQ_COEF_READY_MASK))) {
    m->coef_ready_unsure = 1;
  }
  m->irq_status = ((m->irq_status & ~clear) | m->events) & HEK_IRQ_ALL_MASK;
}
