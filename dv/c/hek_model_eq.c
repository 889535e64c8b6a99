/* Reference model of Helike-EC: FFE, DFE, slicer, MSE, activity and decisions. */
#include "hek_model_int.h"

static long long ring(long long n) { return n & (HEK_EQ_RING - 1); }

int32_t hek_m_eq_r(const struct hek_model *m, long long n, int p) {
  if (n < m->eq_first || n > m->slot) return 0;
  return m->r_ring[ring(n)][p];
}

/* symbols of the equalizer hold, counted from m_c */
static long long eq_hold(const struct hek_model *m) {
  return m->role == 0 ? HEK_EQ_HOLD_MASTER : HEK_EQ_HOLD;
}

static int eq_d(const struct hek_model *m, long long n) {
  if (n < m->eq_first) return 0;
  return m->d_ring[ring(n)];
}

static void set_ffe(struct hek_model *m, int i, int32_t value) {
  if (m->ffe[i] == value) return;
  hek_m_coef_log(m, HEK_BANK_FFE, i, m->ffe[i]);
  m->ffe[i] = value;
}

static void set_dfe(struct hek_model *m, int i, int32_t value) {
  if (m->dfe[i] == value) return;
  hek_m_coef_log(m, HEK_BANK_DFE, i - 1, m->dfe[i]);
  m->dfe[i] = value;
}

/* first CONVERGE slot */
void hek_m_eq_start(struct hek_model *m) {
  int main_tap = (int)hek_field(m->ctrl, HEK_CTRL_FFE_MAIN_MASK, HEK_CTRL_FFE_MAIN_SHIFT);
  int i;
  m->main_tap = main_tap;
  m->phase_sum[0] = 0;
  m->phase_sum[1] = 0;
  m->update_hold = eq_hold(m);
  m->gear_start = m->role == 0 ? HEK_GEAR_OFFSET_MASTER : 0;
  m->reload_mse = 0;
  m->reloaded = 0;
  for (i = 0; i < HEK_FFE_TAPS; i++) set_ffe(m, i, i == main_tap ? (1 << 18) : 0);
  if (m->role == 1 && main_tap >= 2) set_ffe(m, main_tap - 2, HEK_FFE_PRECURSOR);
  for (i = 1; i <= HEK_DFE_TAPS; i++) set_dfe(m, i, 0);
  for (i = 0; i < HEK_EQ_RING; i++) {
    m->r_ring[i][0] = 0;
    m->r_ring[i][1] = 0;
    m->d_ring[i] = 0;
    m->err_ring[i] = 0;
    m->data_ring[i] = 0;
  }
  m->eq_first = m->slot;
  m->eq_last = m->slot - 1;
  m->dfe_done = m->slot - 1;
  m->eq_active = 1;
  m->mse = HEK_MSE_MAX;
  m->mse_known = 1;
  m->activity = 0;
  m->window_done = 0;
  m->window_active = 0;
  m->hold = 0;

  m->agc_code = (int)hek_field(m->agc, HEK_AGC_INIT_MASK, HEK_AGC_INIT_SHIFT);
  m->agc_sum = 0;
  m->agc_pairs = 0;
  m->agc_block = 0;
  hek_m_timing_start(m);
  hek_m_coef_converge(m);
  if (m->hooks.converge_start) m->hooks.converge_start(m, m->hooks.user);
}

/* Symbol after the window that measures the two T/2 phases, from m_c */
static long long measure_end(const struct hek_model *m) {
  return m->role == 0 ? HEK_EQ_HOLD_MASTER : HEK_RELOAD_AT;
}

/* Master mode: at the end of the equalizer's hold, move the unit main tap to
   the T/2 phase that was stronger over its last 256 pairs. Even taps take
   phase 1, odd taps phase 0. */
static void master_main_tap(struct hek_model *m) {
  int main_tap = m->main_tap;
  int own = 1 - (main_tap & 1);
  int i;
  if (m->phase_sum[1 - own] > m->phase_sum[own]) main_tap = main_tap == 15 ? 14 : main_tap + 1;
  for (i = 0; i < HEK_FFE_TAPS; i++) set_ffe(m, i, i == main_tap ? (1 << 18) : 0);
}

/* Slave mode, after pair m_c + 4095: reload the FFE half a symbol over when
   the mse showed a closed eye and the other phase was stronger, and start
   the equalizer's hold and gears again. */
static void slave_reload(struct hek_model *m, int tag) {
  int own = 1 - (m->main_tap & 1);
  int main_tap = m->main_tap == 15 ? 14 : m->main_tap + 1;
  int i;
  if (!m->reload_mse || tag != PH_CONVERGE || !(m->phase_sum[1 - own] > m->phase_sum[own])) return;
  for (i = 0; i < HEK_FFE_TAPS; i++) set_ffe(m, i, i == main_tap ? (1 << 18) : 0);
  if (main_tap >= 2) set_ffe(m, main_tap - 2, HEK_FFE_PRECURSOR);
  for (i = 1; i <= HEK_DFE_TAPS; i++) set_dfe(m, i, 0);
  m->main_tap = main_tap;
  m->update_hold = HEK_RELOAD_HOLD;
  m->gear_start = HEK_RELOAD_AT;
  m->reloaded = 1;
}

/* FFE, DFE and slicer for symbol n, when its pair is complete */
void hek_m_eq_symbol(struct hek_model *m, long long n, int tag) {
  int64_t acc = 0;
  int64_t feedback = 0;
  int32_t z;
  int32_t q;
  int32_t err;
  int d;
  int i;
  int64_t e;

  if (!m->eq_active || n < m->eq_first) return;

  for (i = 0; i < HEK_FFE_TAPS; i++) {
    acc += hek_asr(m->ffe[i], 6) * hek_m_eq_r(m, n - i / 2, 1 - (i & 1));
  }
  z = (int32_t)hek_sat(hek_asr(acc, 12), 14);
  hek_m_push(m, HEK_S_FFE, n, 0, z, 0);

  for (i = 1; i <= HEK_DFE_TAPS; i++) feedback += (int64_t)m->dfe[i] * eq_d(m, n - i);
  q = (int32_t)hek_sat(16 * (int64_t)z - feedback, 20);
  d = q > 4096 ? 1 : (q < -4096 ? -1 : 0);
  err = (int32_t)hek_sat((int64_t)q - 8192 * d, 20);
  m->d_ring[ring(n)] = d;
  m->err_ring[ring(n)] = err;
  m->data_ring[ring(n)] = tag == PH_DATA;
  m->eq_last = n;
  hek_m_push(m, HEK_S_SLICER, n, q, d, err);
  hek_m_timing_pair(m, n, q, d);

  /* MSE */
  e = hek_sat(hek_asr(err, 4), 11);
  {
    int64_t mse = m->mse + hek_asr(e * e - m->mse, 6);
    if (mse < 0) mse = 0;
    if (mse > HEK_MSE_MAX) mse = HEK_MSE_MAX;
    m->mse = (int32_t)mse;
  }

  /* activity windows */
  m->mse_ring[ring(n)] = m->mse;
  m->window_ring[ring(n)] = -1;
  if (d != 0) m->activity++;
  if ((n - m->eq_first) % HEK_ACT_WINDOW == HEK_ACT_WINDOW - 1) {
    m->window_ring[ring(n)] = m->activity;
    m->activity = 0;
  }

  /* phase strength for the main tap, which z[n] above did not see yet */
  if (n - m->eq_first >= measure_end(m) - HEK_MEASURE_PAIRS && n - m->eq_first < measure_end(m)) {
    int p;
    for (p = 0; p < 2; p++) {
      int32_t r = hek_m_eq_r(m, n, p);
      m->phase_sum[p] += r < 0 ? -(int64_t)r : r;
    }
    if (n - m->eq_first == measure_end(m) - 1) {
      if (m->role == 0) master_main_tap(m);
      else slave_reload(m, tag);
    }
  }
}

/* Symbol n against DATA_THR, LOSS_THR, ACT_MIN, the gate, the timing loop's
   acquisition and the slave's reload, at slot start n + 3. The specification leaves the cycle in slot
   n + 2 open, and we take its last one, the strobe cycle whose settings this
   slot start uses anyway. */
void hek_m_eq_judge(struct hek_model *m, long long n) {
  int window_end;
  int data;
  if (!m->eq_active || n < m->eq_first || n > m->eq_last) return;
  hek_m_timing_judge(m, n, m->mse_ring[ring(n)],
                     hek_field(m->data_gate, HEK_DATA_GATE_THR_MASK, HEK_DATA_GATE_THR_SHIFT));
  window_end = m->window_ring[ring(n)] >= 0;
  data = m->data_ring[ring(n)];
  if (m->role == 1 && n - m->eq_first == HEK_RELOAD_MSE) {
    uint32_t loss_thr = hek_field(m->mse_thr, HEK_MSE_THR_LOSS_THR_MASK, HEK_MSE_THR_LOSS_THR_SHIFT);
    m->reload_mse = (uint32_t)m->mse_ring[ring(n)] > loss_thr;
  }
  if (window_end) {
    uint32_t act_min = hek_field(m->converge, HEK_CONVERGE_ACT_MIN_MASK, HEK_CONVERGE_ACT_MIN_SHIFT);
    m->window_done = 1;
    m->window_active = (uint32_t)m->window_ring[ring(n)] >= act_min;
  }
  if (!data && m->phase == PH_CONVERGE) {
    uint32_t data_thr = hek_field(m->mse_thr, HEK_MSE_THR_DATA_THR_MASK, HEK_MSE_THR_DATA_THR_SHIFT);
    int good = (uint32_t)m->mse_ring[ring(n)] < data_thr && m->window_done && m->window_active &&
               n - m->eq_first >= eq_hold(m);
    hek_m_converge_symbol(m, n, good, window_end, m->mse_ring[ring(n)]);
  } else if (data && m->phase == PH_DATA) {
    uint32_t loss_thr = hek_field(m->mse_thr, HEK_MSE_THR_LOSS_THR_MASK, HEK_MSE_THR_LOSS_THR_SHIFT);
    int loss = (uint32_t)m->mse_ring[ring(n)] > loss_thr || (window_end && !m->window_active);
    if (loss) m->loss_due = 1;
  }
}

/* the FFE and DFE updates driven by err[k] */
static void eq_update(struct hek_model *m, long long k, int ffe_on, int dfe_on) {
  int sign = hek_sgn(m->err_ring[ring(k)]);
  long long age = k - m->eq_first;
  int held = age < m->update_hold;
  long long gear_age = age - m->gear_start;
  int i;
  if (dfe_on) m->dfe_done = k;
  if (ffe_on && !held && !(m->ctrl & HEK_CTRL_FFE_FREEZE_MASK) && sign != 0) {
    int shift = hek_m_gear_shift(m->ffe_gear, gear_age);
    /* the slave's precursor taps stay where m_c or the reload put them */
    for (i = m->role == 1 ? m->main_tap : 0; i < HEK_FFE_TAPS; i++) {
      int32_t u = hek_m_eq_r(m, k - i / 2, 1 - (i & 1));
      int32_t step = (u < 0 ? -u : u) >> shift;
      /* truncated towards zero, as the specification requires */
      set_ffe(m, i, (int32_t)hek_sat((int64_t)m->ffe[i] - sign * (u < 0 ? -step : step), 20));
    }
  }
  if (dfe_on && !held && !(m->ctrl & HEK_CTRL_DFE_FREEZE_MASK) && sign != 0) {
    int shift = hek_m_gear_shift(m->dfe_gear, gear_age);
    int step = shift >= 9 ? 0 : (256 >> shift);
    for (i = 1; i <= HEK_DFE_TAPS; i++) {
      set_dfe(m, i, (int32_t)hek_sat((int64_t)m->dfe[i] + sign * eq_d(m, k - i) * step, 16));
    }
  }
}

/* Slot start s: the update driven by err[s - 3] lands, so z[s] and q[s] use
   every update up to s - 3 and none later. Once the phase has left CONVERGE and
   DATA, with N their last pair, the FFE stops after err[N - 2] and the DFE
   after err[N - 1]. */
void hek_m_eq_update(struct hek_model *m) {
  long long k = m->slot - 3;
  if (m->eq_active && k >= m->eq_first && k <= m->eq_last) {
    int left = !hek_m_eq_phase(m->phase);
    eq_update(m, k, !left || k <= m->eq_last - 2,
              (!left || k <= m->eq_last - 1) && k > m->dfe_done);
  }
}

/* Slot start: d[s - 2] is delivered */
void hek_m_eq_slot(struct hek_model *m) {
  long long n = m->slot - 2;
  if (m->eq_active && n >= m->eq_first && n <= m->eq_last && m->data_ring[ring(n)] &&
      m->phase == PH_DATA) {
    hek_m_push(m, HEK_S_DECISION, n, 0, m->d_ring[ring(n)], 0);
  }
}

/* The phase left CONVERGE or DATA between slot starts, which only happens when
   the strobes have stopped, so the DFE update of err[N - 1] lands at once. */
void hek_m_eq_leave(struct hek_model *m) {
  long long k = m->eq_last - 1;
  if (m->eq_active && k >= m->eq_first && k > m->dfe_done) eq_update(m, k, 0, 1);
}
