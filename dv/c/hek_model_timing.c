/* Reference model of Helike-EC: slave-mode timing loop. */
#include "hek_model_int.h"

/* first CONVERGE slot */
void hek_m_timing_start(struct hek_model *m) {
  m->timing_integ = 0;
  m->timing_pacc = 0;
}

static void loop_due(struct hek_model *m, long long slot, int dir) {
  int i = (int)(slot & (HEK_STEP_RING - 1));
  m->loop_due[i] = 1;
  m->loop_due_slot[i] = slot;
  m->loop_due_dir[i] = dir;
}

/* Gardner detector and second-order loop for symbol n, when its pair is complete */
void hek_m_timing_symbol(struct hek_model *m, long long n) {
  int kp = (int)hek_field(m->timing, HEK_TIMING_KP_SHIFT_MASK, HEK_TIMING_KP_SHIFT_SHIFT);
  int ki = (int)hek_field(m->timing, HEK_TIMING_KI_SHIFT_MASK, HEK_TIMING_KI_SHIFT_SHIFT);
  int gain = ki > kp ? ki - kp : 0;
  int64_t threshold = (int64_t)1 << (14 + ki);
  int64_t a;
  int64_t b;
  int64_t c;
  int64_t u;

  if (m->role != 1 || (m->ctrl & HEK_CTRL_TIMING_FREEZE_MASK)) return;

  /* detector */
  a = hek_m_eq_r(m, n - 1, 0);
  b = hek_m_eq_r(m, n - 1, 1);
  c = hek_m_eq_r(m, n, 0);
  u = hek_asr(b * (a - c), 4);

  /* integral and phase paths */
  m->timing_integ = hek_sat(m->timing_integ + u, 22);
  m->timing_pacc = hek_sat(m->timing_pacc + u * ((int64_t)1 << gain) + m->timing_integ, 32);

  /* one step at most per symbol, issued two slots on */
  if (m->timing_pacc >= threshold) {
    m->timing_pacc -= threshold;
    loop_due(m, n + 2, 0);
  } else if (m->timing_pacc <= -threshold) {
    m->timing_pacc += threshold;
    loop_due(m, n + 2, 1);
  }
}

/* the loop step due in this slot, if any; it is gone once taken */
int hek_m_timing_take(struct hek_model *m, long long slot, int *dir) {
  int i = (int)(slot & (HEK_STEP_RING - 1));
  if (!m->loop_due[i] || m->loop_due_slot[i] != slot) return 0;
  m->loop_due[i] = 0;
  *dir = m->loop_due_dir[i];
  return 1;
}
