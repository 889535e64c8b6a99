/* Reference model of Helike-EC: slave-mode timing loop. */
#include <stdio.h>
#include <stdlib.h>

#include "hek_model_int.h"

static struct hek_timing_symbol *entry(struct hek_model *m, long long n) {
  return &m->timing_ring[n & (HEK_EQ_RING - 1)];
}

/* reset */
void hek_m_timing_reset(struct hek_model *m) {
  int i;
  for (i = 0; i < HEK_EQ_RING; i++) m->timing_ring[i].symbol = -1;
  m->timing_waiting = 0;
  m->timing_armed_slot = -1;
  hek_m_timing_start(m);
}

/* first CONVERGE slot */
void hek_m_timing_start(struct hek_model *m) {
  m->timing_integ = 0;
  m->timing_pacc = 0;
  m->timing_tracking = 0;
  m->timing_below = 0;
}

/* Symbol n at the phase-1 strobe of its pair, with ROLE, TIMING_FREEZE and the
   gains in force there */
void hek_m_timing_pair(struct hek_model *m, long long n, int32_t q, int d) {
  struct hek_timing_symbol *e = entry(m, n);
  e->symbol = n;
  e->strobe = m->cycle;
  e->q = q;
  e->d = d;
  e->timing = m->timing;
  e->slave = m->role == 1;
  e->frozen = (m->ctrl & HEK_CTRL_TIMING_FREEZE_MASK) != 0;
}

/* Acquisition: symbol n judged with the mse after it and the GATE_THR of the
   MSE gate. The count runs in slave mode whether or not the loop is frozen. */
void hek_m_timing_judge(struct hek_model *m, long long n, int32_t mse, uint32_t gate_thr) {
  const struct hek_timing_symbol *e = entry(m, n);
  if (e->symbol != n || !e->slave || m->timing_tracking) return;
  m->timing_below = (uint32_t)mse < gate_thr ? m->timing_below + 1 : 0;
  if (m->timing_below >= HEK_TIMING_ACQUIRE) m->timing_tracking = 1;
}

static void step_due(struct hek_model *m, long long strobe, int dir) {
  /* One step waits in normal operation, two after a cut slot. */
  if (m->timing_waiting == HEK_TIMING_WAIT) {
    fprintf(stderr, "hek_model: more than %d timing loop steps wait for a slot\n", HEK_TIMING_WAIT);
    abort();
  }
  m->timing_wait[m->timing_waiting].strobe = strobe;
  m->timing_wait[m->timing_waiting].dir = dir;
  m->timing_waiting++;
}

/* Mueller-Mueller detector and second-order loop for symbol n. It runs at the
   start of slot n + 2, once symbol n - 1 has been judged, so the gain follows
   the acquisition state that symbol left. */
void hek_m_timing_symbol(struct hek_model *m, long long n) {
  const struct hek_timing_symbol *e = entry(m, n);
  const struct hek_timing_symbol *before = entry(m, n - 1);
  int kp = (int)hek_field(e->timing, HEK_TIMING_KP_SHIFT_MASK, HEK_TIMING_KP_SHIFT_SHIFT);
  int ki = (int)hek_field(e->timing, HEK_TIMING_KI_SHIFT_MASK, HEK_TIMING_KI_SHIFT_SHIFT);
  int gain = m->timing_tracking ? (ki > kp ? ki - kp : 0) : ki;
  int64_t threshold = (int64_t)1 << (14 + ki);
  int64_t q_before = before->symbol == n - 1 ? before->q : 0;
  int d_before = before->symbol == n - 1 ? before->d : 0;
  int64_t u;

  if (e->symbol != n || !e->slave || e->frozen || n - m->eq_first < HEK_TIMING_FIRST) return;
  u = d_before * (int64_t)e->q - e->d * q_before;

  /* integral and phase paths */
  m->timing_integ = hek_sat(m->timing_integ + u, 22);
  m->timing_pacc = hek_sat(m->timing_pacc + u * ((int64_t)1 << gain) + m->timing_integ, 32);

  if (m->timing_pacc >= threshold) {
    m->timing_pacc -= threshold;
    step_due(m, e->strobe, 0);
  } else if (m->timing_pacc <= -threshold) {
    m->timing_pacc += threshold;
    step_due(m, e->strobe, 1);
  }
}

/* Slot start: a waiting step goes out in this slot once the slot starts at
   least 18 cycles after its pair's phase-1 strobe. Only one step goes out per
   slot, so when two come due together the earlier symbol's goes out and the
   other is lost. */
void hek_m_timing_slot(struct hek_model *m, long long slot, long long start_cycle) {
  int kept = 0;
  int i;
  for (i = 0; i < m->timing_waiting; i++) {
    const struct hek_timing_step *w = &m->timing_wait[i];
    if (start_cycle - w->strobe < HEK_TIMING_STEP_CYCLES) {
      m->timing_wait[kept++] = *w;
    } else if (m->timing_armed_slot != slot) {
      m->timing_armed_slot = slot;
      m->timing_armed_dir = w->dir;
    }
  }
  m->timing_waiting = kept;
}

/* the loop step of this slot, if any; it is gone once taken */
int hek_m_timing_take(struct hek_model *m, long long slot, int *dir) {
  if (m->timing_armed_slot != slot) return 0;
  m->timing_armed_slot = -1;
  *dir = m->timing_armed_dir;
  return 1;
}
