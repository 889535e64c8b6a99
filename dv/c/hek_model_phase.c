/* Reference model of Helike-EC: phase machine, backoff, PN15 and the transmit path. */
#include <string.h>

#include "hek_model_int.h"

static int checked_phase(int phase) { return phase != PH_IDLE && phase != PH_FAIL; }

static int pn_step(struct hek_model *m) {
  uint32_t s = m->pn & 0x7FFFu;
  uint32_t f = (((s >> 14) ^ (s >> 13)) & 1u) | (s == 0 ? 1u : 0u);
  m->pn = ((s << 1) | f) & 0x7FFFu;
  return f ? 1 : -1;
}

static uint32_t lfsr_next(uint32_t b) {
  uint32_t f = ((b >> 15) ^ (b >> 14) ^ (b >> 12) ^ (b >> 3)) & 1u;
  if ((b & 0xFFFFu) == 0) f = 1;
  return ((b << 1) | f) & 0xFFFFu;
}

/* entry actions of a phase */
void hek_m_enter(struct hek_model *m, int phase, int at_slot_start) {
  m->phase = phase;
  m->phase_slots = 0;
  m->quiet_fresh = 0;
  switch (phase) {
    case PH_QUIET:
      m->latency = (int)hek_field(m->ctrl, HEK_CTRL_CONV_LATENCY_MASK, HEK_CTRL_CONV_LATENCY_SHIFT);
      m->role = (int)hek_field(m->ctrl, HEK_CTRL_ROLE_MASK, HEK_CTRL_ROLE_SHIFT);
      m->pn_attempt_seed = m->pn_seed & 0x7FFFu;
      hek_m_tail_quiet_entry(m);
      m->strobe_phase = 0;
      m->attempt_active = 0;
      m->attempt = -1;
      m->measuring = 0;
      m->quiet_count = 0;
      m->slave_state = SQ_SEEK_QUIET;
      m->run_count = 0;
      m->filter_slot = 0;
      /* entered between slots, the timer and the blocks start at the next slot start */
      if (at_slot_start) hek_m_energy_restart(m);
      else m->quiet_fresh = 1;
      if (m->hooks.quiet_entry) m->hooks.quiet_entry(m, m->hooks.user);
      break;
    case PH_PROBE:
      m->attempt_active = 1;
      m->probe_slot = m->slot;
      m->attempt = 0;
      m->head = 0;
      m->pn = m->pn_attempt_seed;
      m->loaded_slot = -1;
      m->sums_ready = 0;
      m->tdr_best_k = -1;
      break;
    case PH_HOLD:
      m->peer_count = 0;
      hek_m_energy_restart(m);
      break;
    case PH_CONVERGE:
      m->converge_slot = m->slot;
      m->gate_waiting = 0;
      m->gate_start = -1;
      m->gate_ends = 0;
      memset(m->gate_ring, 0, sizeof(m->gate_ring));
      hek_m_eq_start(m);
      break;
    case PH_DATA:
      m->gate_expired = m->data_due_expired;
      hek_m_event(m, IRQ_LINK_UP);
      break;
    case PH_FAIL:
      hek_m_event(m, IRQ_FAILED);
      /* fall through */
    case PH_IDLE:
    case PH_BACKOFF:
      m->attempt_active = 0;
      m->attempt = -1;
      m->filter_slot = 0;
      m->measuring = 0;
      break;
    default:
      break;
  }
}

/* A failed attempt at a slot start, with b the LFSR before this slot's advance.
   A slave backs off for one slot, so the master alone orders the link. */
static int backoff(struct hek_model *m, uint32_t b) {
  uint32_t width = hek_field(m->backoff, HEK_BACKOFF_WIDTH_MASK, HEK_BACKOFF_WIDTH_SHIFT);
  m->backoff_draw = m->role == 1 ? 0 : (long long)(b & ((1u << width) - 1u));
  m->backoff_units = 0;
  m->backoff_unit_slots = 0;
  return PH_BACKOFF;
}

static int fail_attempt(struct hek_model *m, int cause, uint32_t b) {
  m->cause = cause;
  hek_m_event(m, IRQ_ATTEMPT_FAILED);
  if (m->retries_left > 0) {
    m->retries_left--;
    return backoff(m, b);
  }
  return PH_FAIL;
}

/* HOLD without a loud block: no retry is used, even at zero */
static int hold_timeout(struct hek_model *m, uint32_t b) {
  m->cause = CAUSE_TIMEOUT;
  hek_m_event(m, IRQ_ATTEMPT_FAILED);
  return backoff(m, b);
}

/* one block decision of a slave in QUIET, 1 when PROBE is due */
static int slave_quiet_block(struct hek_model *m, int loud) {
  uint32_t needed = hek_field(m->peer, HEK_PEER_SLAVE_QUIET_MASK, HEK_PEER_SLAVE_QUIET_SHIFT);
  if (needed == 0) needed = 1;
  switch (m->slave_state) {
    case SQ_SEEK_QUIET:
      if (!loud) m->slave_state = SQ_SEEK_LOUD;
      break;
    case SQ_SEEK_LOUD:
      if (loud) {
        m->slave_state = SQ_RUN;
        m->run_count = 1;
        m->phase_slots = 0;
      }
      break;
    case SQ_RUN:
      if (!loud) {
        m->slave_state = SQ_SEEK_LOUD;
      } else if (++m->run_count >= HEK_ARM_BLOCKS) {
        m->slave_state = SQ_ARMED;
        m->quiet_count = 0;
      }
      break;
    default:
      if (!loud) {
        m->quiet_count++;
        if ((uint32_t)m->quiet_count >= needed) return 1;
      } else if (m->quiet_count > 0) {
        m->slave_state = SQ_RUN;
        m->run_count = 1;
        m->phase_slots = 0;
      }
      break;
  }
  return 0;
}

static void apply_command(struct hek_model *m, int *next) {
  if (m->command == 2) {
    *next = PH_IDLE;
  } else if (m->command == 1) {
    m->retries_left =
        (int)hek_field(m->train, HEK_TRAIN_RETRIES_MASK, HEK_TRAIN_RETRIES_SHIFT);
    m->retries_known = 1;
    m->cause = CAUSE_NONE;
    m->gate_expired = 0;
    *next = PH_QUIET;
  }
  m->command = 0;
}

/* per-symbol state of the MSE gate, read at the symbol's decision slot */
enum { GATE_WAITING = 1, GATE_HOLDS_TIMEOUT = 2 };

/* One CONVERGE symbol n, judged at slot start n + 3: the good-symbol count and
   the MSE gate's wait. The flags are kept for the timeout of the next slot start. */
void hek_m_converge_symbol(struct hek_model *m, long long n, int good, int window_end, int32_t mse) {
  uint32_t hold_exp = hek_field(m->converge, HEK_CONVERGE_HOLD_EXP_MASK, HEK_CONVERGE_HOLD_EXP_SHIFT);
  uint32_t gate_thr = hek_field(m->data_gate, HEK_DATA_GATE_THR_MASK, HEK_DATA_GATE_THR_SHIFT);
  uint32_t windows = hek_field(m->data_gate, HEK_DATA_GATE_WINDOWS_MASK, HEK_DATA_GATE_WINDOWS_SHIFT);
  int flags = 0;

  m->hold = good ? m->hold + 1 : 0;
  if (!good) {
    m->gate_waiting = 0;
  } else {
    int started = 0;
    int bound_out;
    if (!m->gate_waiting && m->hold >= (1LL << hold_exp)) {
      m->gate_waiting = 1;
      m->gate_start = n;
      m->gate_ends = 0;
      started = 1;
    } else if (m->gate_waiting && window_end) {
      m->gate_ends++;
    }
    if (m->gate_waiting) {
      bound_out = started ? windows == 0 : window_end && m->gate_ends >= (long long)windows;
      if (started) flags |= GATE_HOLDS_TIMEOUT;
      if ((uint32_t)mse < gate_thr || bound_out) {
        m->data_due = 1;
        m->data_due_expired = (uint32_t)mse >= gate_thr;
        flags |= GATE_HOLDS_TIMEOUT;
      }
    }
  }
  if (m->gate_waiting) flags |= GATE_WAITING;
  m->gate_ring[n & (HEK_EQ_RING - 1)] = flags;
}

/* The CONVERGE timeout at slot start s waits while a wait ran before s, and
   yields to the symbol decided at s when it starts a wait or enters DATA. */
static int gate_holds_timeout(const struct hek_model *m, long long s) {
  int before = s - 4 >= m->converge_slot ? m->gate_ring[(s - 4) & (HEK_EQ_RING - 1)] : 0;
  int decided = s - 3 >= m->converge_slot ? m->gate_ring[(s - 3) & (HEK_EQ_RING - 1)] : 0;
  return (before & GATE_WAITING) || (decided & GATE_HOLDS_TIMEOUT);
}

/* phase of the slot that starts in the next cycle */
void hek_m_slot_transition(struct hek_model *m) {
  long long s = m->slot;
  int old = m->phase;
  int next = old;
  int reenter = 0;
  uint32_t b = m->lfsr;
  long long a_next = m->attempt_active ? s - m->probe_slot : -1;
  struct hek_block block = m->block;
  int block_due = block.valid && block.pair <= s - 2;
  int data_due;
  int loss_due;

  hek_m_eq_judge(m, s - 3);
  hek_m_timing_symbol(m, s - 2);
  data_due = m->data_due;
  loss_due = m->loss_due;
  m->data_due = 0;
  m->loss_due = 0;
  if (block_due) m->block.valid = 0;
  m->phase_slots++;

  if (m->command != 0) {
    if (m->command == 1) reenter = 1;
    apply_command(m, &next);
  } else if (m->violation && checked_phase(old) && old != PH_BACKOFF) {
    /* A violation in BACKOFF only sets STROBE_ERR, so BACKOFF still ends on time below. */
    if (old == PH_DATA) {
      m->cause = CAUSE_SPACING;
      hek_m_event(m, IRQ_LINK_DOWN);
      next = PH_IDLE;
    } else {
      next = fail_attempt(m, CAUSE_SPACING, b);
    }
  } else {
    switch (old) {
      case PH_QUIET: {
        uint32_t blocks = hek_field(m->quiet, HEK_QUIET_BLOCKS_MASK, HEK_QUIET_BLOCKS_SHIFT);
        uint32_t timeout = hek_field(m->quiet, HEK_QUIET_TIMEOUT_MASK, HEK_QUIET_TIMEOUT_SHIFT);
        int passed = 0;
        if (m->quiet_fresh) {
          m->quiet_fresh = 0;
          m->phase_slots = 0;
          hek_m_energy_restart(m);
          break;
        }
        if (block_due && block.epoch == m->energy_epoch) {
          uint32_t thr = hek_field(m->quiet, HEK_QUIET_THR_MASK, HEK_QUIET_THR_SHIFT);
          int loud = block.value > (long long)thr;
          if (m->role == 1) {
            passed = slave_quiet_block(m, loud);
          } else {
            m->quiet_count = loud ? 0 : m->quiet_count + 1;
            if (blocks == 0) blocks = 1;
            if ((uint32_t)m->quiet_count >= blocks) passed = 1;
          }
        }
        /* A quiet window that completes in the timeout slot wins. A slave's
           timer restarts on entering RUN and does not run in SEEK_LOUD. */
        if (passed) {
          next = PH_PROBE;
        } else if (m->phase_slots >= (long long)timeout * 1024 &&
                   !(m->role == 1 && m->slave_state == SQ_SEEK_LOUD)) {
          next = fail_attempt(m, CAUSE_BUSY, b);
        }
        break;
      }
      case PH_PROBE:
        if (a_next == HEK_LEAD_IN) next = PH_CORRELATE;
        break;
      case PH_CORRELATE:
        if (a_next == HEK_LEAD_IN + HEK_PERIOD) next = PH_LOAD;
        break;
      case PH_LOAD: {
        uint32_t limit = hek_field(m->clip, HEK_CLIP_LIMIT_MASK, HEK_CLIP_LIMIT_SHIFT);
        if (a_next == m->latency + HEK_FILTER_FIRST && (uint32_t)m->clip_count > limit) {
          next = fail_attempt(m, CAUSE_CLIP, b);
        } else if (block_due && m->measuring && block.epoch == m->energy_epoch) {
          uint32_t thr = hek_field(m->resid, HEK_RESID_THR_MASK, HEK_RESID_THR_SHIFT);
          if (block.value > (long long)thr) {
            next = fail_attempt(m, CAUSE_RESIDUAL, b);
          } else if (block.number == HEK_RESID_BLOCKS - 1) {
            next = m->role == 1 ? PH_CONVERGE : PH_HOLD;
          }
        }
        break;
      }
      case PH_HOLD: {
        uint32_t needed = hek_field(m->peer, HEK_PEER_BLOCKS_MASK, HEK_PEER_BLOCKS_SHIFT);
        uint32_t timeout = hek_field(m->peer, HEK_PEER_TIMEOUT_MASK, HEK_PEER_TIMEOUT_SHIFT);
        if (needed == 0) needed = 1;
        if (block_due && block.epoch == m->energy_epoch) {
          uint32_t thr = hek_field(m->resid, HEK_RESID_THR_MASK, HEK_RESID_THR_SHIFT);
          if (block.value > (long long)thr) {
            m->peer_count++;
            if ((uint32_t)m->peer_count >= needed) next = PH_CONVERGE;
          } else if (m->peer_count > 0) {
            next = fail_attempt(m, CAUSE_TIMEOUT, b);
          }
        }
        /* a loud block decided in the timeout slot wins */
        if (next == old && m->peer_count == 0 && m->phase_slots >= (long long)timeout * 1024) {
          next = hold_timeout(m, b);
        }
        break;
      }
      case PH_CONVERGE: {
        uint32_t timeout =
            hek_field(m->converge, HEK_CONVERGE_CONV_TIMEOUT_MASK, HEK_CONVERGE_CONV_TIMEOUT_SHIFT);
        /* DATA entry and the gate's wait win over the timeout */
        if (data_due) {
          next = PH_DATA;
        } else if (m->phase_slots >= (long long)timeout * 1024 && !gate_holds_timeout(m, s)) {
          next = fail_attempt(m, CAUSE_TIMEOUT, b);
        }
        break;
      }
      case PH_DATA:
        if (loss_due) {
          m->cause = CAUSE_LINK_LOSS;
          hek_m_event(m, IRQ_LINK_DOWN);
          next = PH_IDLE;
        }
        break;
      case PH_BACKOFF: {
        /* A unit ends at the first slot whose count reaches the UNIT of that slot
           start, so a new UNIT changes the unit under way and no earlier one. */
        long long unit = (long long)hek_field(m->backoff, HEK_BACKOFF_UNIT_MASK, HEK_BACKOFF_UNIT_SHIFT);
        if (m->backoff_unit_slots == 0 && (m->backoff_units >= m->backoff_draw || unit == 0)) {
          next = PH_QUIET;
        } else if (m->backoff_unit_slots + 1 >= unit) {
          m->backoff_units++;
          m->backoff_unit_slots = 0;
        } else {
          m->backoff_unit_slots++;
        }
        break;
      }
      default:
        break;
    }
  }
  m->violation = 0;

  /* the LFSR advances at every slot start, unless a seed reaches it in this cycle */
  if (!m->seed_load) m->lfsr = lfsr_next(b);

  if (next != old || reenter) hek_m_enter(m, next, 1);
  if (!checked_phase(m->phase)) {
    m->gap_armed = 0;
    m->pair_armed = 0;
  }

  /* the new slot */
  m->attempt = m->attempt_active ? s - m->probe_slot : -1;
  if (m->phase == PH_PROBE || m->phase == PH_CORRELATE || m->phase == PH_LOAD) {
    m->x[s & (HEK_X_RING - 1)] = pn_step(m);
  } else {
    m->x[s & (HEK_X_RING - 1)] = 0;
  }
  hek_m_timing_slot(m, s, m->slot_start_cycle);
  hek_m_slot_dsp(m);
  hek_m_eq_slot(m);
  hek_m_push(m, HEK_S_PHASE, s, m->phase, 0, 0);
  if (m->hooks.slot_start) m->hooks.slot_start(m, m->hooks.user);
}

/* START or STOP with no slot start, and strobe loss */
void hek_m_midslot(struct hek_model *m) {
  int equalizing = hek_m_eq_phase(m->phase);
  if (m->command != 0 && m->cycle + 1 - m->command_cycle >= HEK_CMD_WAIT) {
    int next = m->phase;
    apply_command(m, &next);
    if (equalizing && !hek_m_eq_phase(next)) hek_m_eq_leave(m);
    hek_m_enter(m, next, 0);
    m->quiet_run = 0;
    if (!checked_phase(m->phase)) {
      m->gap_armed = 0;
      m->pair_armed = 0;
    }
    return;
  }
  if (checked_phase(m->phase) && m->quiet_run >= HEK_LOSS_CYCLES) {
    if (equalizing) hek_m_eq_leave(m);
    m->cause = CAUSE_STROBE_LOSS;
    hek_m_enter(m, PH_FAIL, 0);
    m->quiet_run = 0;
    m->gap_armed = 0;
    m->pair_armed = 0;
    m->violation = 0;
  }
}

/* TX request, DAC strobe, phase step and LMS cycles at their slot cycles */
void hek_m_slot_events(struct hek_model *m, int pcs_symbol) {
  long long s = m->slot;
  switch (m->slot_cycle) {
    case 1:
      if (hek_m_eq_phase(m->phase)) {
        int symbol = pcs_symbol;
        if (symbol < -1 || symbol > 1) {
          symbol = 0;
          hek_m_event(m, IRQ_TX_CODE);
        }
        m->x[s & (HEK_X_RING - 1)] = symbol;
        hek_m_push(m, HEK_S_TXREQ, s, 0, 0, 0);
      }
      break;
    case 2: {
      int loop_dir = 0;
      int loop_step = hek_m_timing_take(m, s, &loop_dir);
      hek_m_push(m, HEK_S_DAC, s, hek_m_x(m, s), 0, 0);
      if (m->step_armed) {
        /* a manual step wins and the loop's step of this slot is lost */
        hek_m_push(m, HEK_S_STEP, s, m->step_armed_dir, 0, 0);
      } else if (loop_step) {
        hek_m_push(m, HEK_S_STEP, s, loop_dir, 0, 0);
      }
      break;
    }
    case 3:
      hek_m_tail_lms(m);
      break;
    case 8:
      if (m->held) {
        m->held = 0;
        hek_m_sample(m, 0, m->held_y);
      }
      hek_m_lms_cycle(m);
      break;
    case 9:
      hek_m_lms_cycle(m);
      break;
    default:
      break;
  }
}

/* A manual request reaches the timing unit a cycle after its write and is armed
   at the next slot start. A later request disarms a step in slot cycle 0 only,
   so a write that completes in slot cycle 1 or 2 lets the armed step go out. */
void hek_m_step_request(struct hek_model *m) {
  int slot_start = m->slot_running && m->slot_cycle == 0;
  int step_cycle = m->slot_running && m->slot_cycle == 2;
  if (m->step_command) {
    m->step_request = 1;
    m->step_request_dir = m->step_command_dir;
    m->step_armed = 0;
    m->step_command = 0;
  } else if (slot_start) {
    m->step_armed = m->step_request;
    m->step_armed_dir = m->step_request_dir;
    m->step_request = 0;
  } else if (step_cycle) {
    m->step_armed = 0;
  }
}
