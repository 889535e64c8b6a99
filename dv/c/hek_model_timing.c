/* Reference model of Helike-EC: slave-mode timing loop. */
#include "hek_model_int.h"

/* first CONVERGE slot */
void hek_m_timing_start(struct hek_model *m) {
  m->timing_integ = 0;
  m->timing_pacc = 0;
  m->timing_q = 0;
  m->timing_d = 0;
}

static void loop_due(struct hek_model *m, long long slot, int dir) {
  int i = (int)(slot & (HEK_STEP_RING - 1));
  m->loop_due[i] = 1;
  m->loop_due_slot[i] = slot;
  m->loop_due_dir[i] = dir;
}

/* Mueller-Mueller detector and second-order loop for symbol n, once q[n] and
   d[n] are known. Every symbol of the equalizer comes through here, so that
   q[n - 1] and d[n - 1] are at hand when the loop starts. */
void hek_m_timing_symbol(struct hek_model *m, long long n, int32_t q, int d) {
  int kp = (int)hek_field(m->timing, HEK_TIMING_KP_SHIFT_MASK, HEK_TIMING_KP_SHIFT_SHIFT);
  int ki = (int)hek_field(m->timing, HEK_TIMING_KI_SHIFT_MASK, HEK_TIMING_KI_SHIFT_SHIFT);
  int gain = ki > kp ? ki - kp : 0;
  int64_t threshold = (int64_t)1 << (14 + ki);
  int64_t u = (int64_t)m->timing_d * q - (int64_t)d * m->timing_q;
  int run = m->role == 1 && !(m->ctrl & HEK_CTRL_TIMING_FREEZE_MASK) &&
            n - m->eq_first >= HEK_TIMING_FIRST;

  m->timing_q = q;
  m->timing_d = d;
  if (!run) return;

  /* integral and phase paths */
  m->timing_integ = hek_sat(m->timing_integ + u, 22);
  m->timing_pacc = hek_sat(m->timing_pacc + u * ((int64_t)1 << gain) + m->timing_integ, 32);

  /* d[n] is made in slot n + 2, so the step goes out in slot n + 3 */
  if (m->timing_pacc >= threshold) {
    m->timing_pacc -= threshold;
    loop_due(m, n + 3, 0);
  } else if (m->timing_pacc <= -threshold) {
    m->timing_pacc += threshold;
    loop_due(m, n + 3, 1);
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
