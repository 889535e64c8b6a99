/* Reference model of Helike-EC: the echo tail beyond the span. */
#include "hek_model_int.h"

/* A, B and NORM of each POLE code, B = 0 leaving its term out */
const struct hek_tail_pole hek_tail_poles[16] = {
    {4, 0, 1984}, {5, 6, 1500}, {5, 7, 1255}, {5, 8, 1132}, {5, 0, 1008}, {6, 7, 759},
    {6, 8, 634},  {6, 9, 571},  {6, 0, 508},  {7, 8, 382},  {7, 9, 318},  {7, 0, 255},
    {8, 9, 191},  {8, 0, 128},  {9, 10, 96},  {9, 0, 64},
};

/* arithmetic */

/* both shifts round, so that u's mean does not drift */
int64_t hek_m_tail_decay(int64_t z, int pole) {
  const struct hek_tail_pole *entry = &hek_tail_poles[pole & 15];
  int64_t value = z - hek_asr(z + ((int64_t)1 << (entry->a - 1)), entry->a);
  if (entry->b != 0) value -= hek_asr(z + ((int64_t)1 << (entry->b - 1)), entry->b);
  return value;
}

int32_t hek_m_tail_unit_next(int32_t u, int x, int pole) {
  return (int32_t)hek_sat(hek_m_tail_decay(u, pole) + (int64_t)x * 65536, 24);
}

/* the last 512 symbols of the period that starts with x[0] */
void hek_m_tail_period_end(uint32_t pn_seed, int symbols[HEK_TAIL_WARM_SYMBOLS]) {
  uint32_t s = pn_seed & 0x7FFFu;
  int m;
  for (m = 0; m < HEK_PERIOD; m++) {
    uint32_t f = (((s >> 14) ^ (s >> 13)) & 1u) | (s == 0 ? 1u : 0u);
    s = ((s << 1) | f) & 0x7FFFu;
    if (m >= HEK_PERIOD - HEK_TAIL_WARM_SYMBOLS) {
      symbols[m - (HEK_PERIOD - HEK_TAIL_WARM_SYMBOLS)] = f ? 1 : -1;
    }
  }
}

int32_t hek_m_tail_unit_warm(uint32_t pn_seed, int pole) {
  int symbols[HEK_TAIL_WARM_SYMBOLS];
  int32_t u = 0;
  int i;
  hek_m_tail_period_end(pn_seed, symbols);
  for (i = 0; i < HEK_TAIL_WARM_SYMBOLS; i++) u = hek_m_tail_unit_next(u, symbols[i], pole);
  return u;
}

int32_t hek_m_tail_v(int32_t u) { return (int32_t)hek_sat(hek_asr((int64_t)u + 512, 10), 14); }

int64_t hek_m_tail_product_sum(int64_t sum, int y, int32_t u, int first) {
  int64_t product = (int64_t)y * hek_m_tail_v(u);
  if (first) return product;
  return hek_sat(sum + product, 32);
}

int32_t hek_m_tail_gain(int64_t sum, int64_t c, int pole) {
  const struct hek_tail_pole *entry = &hek_tail_poles[pole & 15];
  int64_t big_k = hek_sat(hek_asr(sum + 32768, 16), 14);
  int64_t k = hek_asr(big_k * entry->norm, 3) + 4 * c - 2 * hek_asr(c, entry->a);
  if (entry->b != 0) k -= 2 * hek_asr(c, entry->b);
  return (int32_t)(4 * hek_sat(k, 24));
}

/* t_p takes the gain without its two lowest bits */
int32_t hek_m_tail_state_first(int32_t k, int32_t u) {
  return (int32_t)hek_sat(hek_asr(hek_asr(k, 2) * hek_m_tail_v(u), 6), 28);
}

int32_t hek_m_tail_state_next(int32_t w, int x, int32_t k, int pole) {
  return (int32_t)hek_sat(hek_m_tail_decay(w, pole) + (int64_t)x * hek_asr(k, 2), 28);
}

int hek_m_tail_shift(int step) { return step < HEK_TAIL_SHIFT_MAX ? step : HEK_TAIL_SHIFT_MAX; }

/* A step of k_p that saturates leaves t_p without its correction. */
void hek_m_tail_lms_step(int32_t k, int32_t t, int32_t u_previous, int32_t u, int32_t res, int step,
                         int32_t *k_next, int32_t *w) {
  int shift = hek_m_tail_shift(step);
  int sigma = hek_sgn(res) * hek_sgn(u_previous);
  int64_t moved = (int64_t)k + sigma * ((int64_t)1 << (HEK_TAIL_K_FRACTION - shift));
  *k_next = (int32_t)hek_sat(moved, HEK_TAIL_K_BITS);
  if (*k_next != moved) {
    *w = t;
  } else {
    *w = (int32_t)hek_sat((int64_t)t + sigma * hek_asr(u, shift), 28);
  }
}

/* HEK_TAIL_GAIN: bits 25 to 10 of each k_p, Q7.8 */
uint32_t hek_m_tail_gain_read(int32_t k0, int32_t k1) {
  int fraction_dropped = HEK_TAIL_K_FRACTION - 8;
  return (((uint32_t)hek_asr(k0, fraction_dropped) << HEK_TAIL_GAIN_K0_SHIFT) & HEK_TAIL_GAIN_K0_MASK) |
         (((uint32_t)hek_asr(k1, fraction_dropped) << HEK_TAIL_GAIN_K1_SHIFT) & HEK_TAIL_GAIN_K1_MASK);
}

/* schedule */

void hek_m_tail_quiet_entry(struct hek_model *m) {
  m->tail_pole = (int)hek_field(m->tail, HEK_TAIL_POLE_MASK, HEK_TAIL_POLE_SHIFT);
  m->tail_on = (int)hek_field(m->tail, HEK_TAIL_EN_MASK, HEK_TAIL_EN_SHIFT);
}

/* u[s] and t_p[s] at the start of slot s, before its estimate */
void hek_m_tail_slot(struct hek_model *m) {
  long long a = m->attempt;
  long long s = m->slot;
  int latency = m->latency;
  int p;
  if (!m->attempt_active) return;
  if (a == 0) {
    m->tail_u = 0;
    m->tail_u_previous = 0;
    m->tail_state_valid = 0;
    m->tail_update_due = 0;
    m->tail_undefined = 0;
    for (p = 0; p < 2; p++) {
      m->tail_k[p] = 0;
      m->tail_t[p] = 0;
      m->tail_w[p] = 0;
    }
  }

  if (a == latency + HEK_TAIL_WARM) {
    m->tail_u_previous = m->tail_u;
    m->tail_u = hek_m_tail_unit_warm(m->pn_attempt_seed, m->tail_pole);
  } else if (a > latency + HEK_TAIL_WARM) {
    m->tail_u_previous = m->tail_u;
    m->tail_u = hek_m_tail_unit_next(m->tail_u, hek_m_x(m, s - 97 - latency), m->tail_pole);
  }

  if (!m->tail_on) return;
  for (p = 0; p < 2; p++) {
    if (a == latency + HEK_TAIL_STATE_FIRST) {
      m->tail_t[p] = hek_m_tail_state_first(m->tail_k[p], m->tail_u);
    } else if (a > latency + HEK_TAIL_STATE_FIRST && m->tail_state_valid) {
      m->tail_t[p] = hek_m_tail_state_next(m->tail_w[p], hek_m_x(m, s - 97 - latency),
                                           m->tail_k[p], m->tail_pole);
    }
    m->tail_w[p] = m->tail_t[p];
  }
  if (a == latency + HEK_TAIL_STATE_FIRST) m->tail_state_valid = 1;
}

/* the product of one raw sample of the correlation window */
void hek_m_tail_sample(struct hek_model *m, int p, int y) {
  long long a = m->attempt;
  int latency = m->latency;
  if (!m->attempt_active || a < latency + HEK_CORR_FIRST || a > latency + HEK_LEAD_IN + HEK_PERIOD) return;
  m->tail_sum[p] = hek_m_tail_product_sum(m->tail_sum[p], y, m->tail_u, a == latency + HEK_CORR_FIRST);
}

/* at the slot boundary: the update of an LMS slot, and the gain at the end of
   slot L + 32867 */
void hek_m_tail_slot_end(struct hek_model *m) {
  int p;
  if (m->tail_update_due) {
    for (p = 0; p < 2; p++) {
      m->tail_k[p] = m->tail_k_next[p];
      m->tail_w[p] = m->tail_w_next[p];
    }
    m->tail_update_due = 0;
  }
  if (m->cut || !m->attempt_active || !m->tail_on) return;
  if (m->attempt != m->latency + HEK_TAIL_GAIN_SLOT) return;
  for (p = 0; p < 2; p++) m->tail_k[p] = hek_m_tail_gain(m->tail_sum[p], m->corr_c[p], m->tail_pole);
}

/* Slot cycle 3, the first with both residuals of pair s - 1. The update lands
   at the next slot start, and a cut slot, which has no update cycles, drops it. */
void hek_m_tail_lms(struct hek_model *m) {
  int step;
  int p;
  if (!m->filter_slot || !m->filter_previous) return;
  if (m->lms_res_pair != m->slot - 1 || !hek_m_eq_phase(m->lms_tag)) return;
  if ((m->ctrl & HEK_CTRL_EC_FREEZE_MASK) || !m->tail_on || !m->tail_state_valid) return;
  step = (int)hek_field(m->tail, HEK_TAIL_STEP_MASK, HEK_TAIL_STEP_SHIFT);
  for (p = 0; p < 2; p++) {
    hek_m_tail_lms_step(m->tail_k[p], m->tail_t[p], m->tail_u_previous, m->tail_u, m->lms_res[p], step,
                        &m->tail_k_next[p], &m->tail_w_next[p]);
  }
  m->tail_update_due = 1;
  if (m->hooks.tail_lms) m->hooks.tail_lms(m, m->hooks.user);
}

/* k_p is 0 until the load, so only a cut gain slot leaves it undefined, until
   the next attempt's slot 0 */
void hek_m_tail_cut(struct hek_model *m) {
  m->tail_update_due = 0;
  if (m->attempt_active && m->tail_on && m->attempt == m->latency + HEK_TAIL_GAIN_SLOT) {
    m->tail_undefined = 1;
  }
}
