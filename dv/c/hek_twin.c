/* Double-precision twin of the Helike-EC DSP, on the schedule of its own model instance. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hek_model_int.h"
#include "hek_twin.h"

/* Units: residuals, estimates, dc and taps in ADC LSB, equalizer values in r
   units (the fixed-point r), FFE taps with 1.0 for the unit tap, DFE taps in
   r units. Nothing is rounded or saturated. */
struct hek_twin {
  struct hek_model schedule;
  int ready;

  double word[HEK_TAPS];
  double est[2];
  double est_used[2];
  double dc;
  double res[2];
  double lms_res[2];
  double sum_y[2];

  int agc_code;
  double agc_sum;
  int agc_pairs;
  int agc_block;

  double ffe[HEK_FFE_TAPS];
  double dfe[HEK_DFE_TAPS + 1];
  double r_ring[HEK_EQ_RING][2];
  int d_ring[HEK_EQ_RING];
  double err_ring[HEK_EQ_RING];
  long long eq_first;
  long long eq_last;
  int eq_active;
  int main_tap;
  double main_sum[2];
  long long age_first;
  long long hold_first;
  double mse;
  int was_data;

  double erle_echo;
  double erle_error;
  long long erle_samples;
  double snr_error;
  long long snr_count;

  /* echo tail of the specification, u in symbols, k_p and t_p in LSB */
  double tail_u;
  double tail_u_previous;
  double tail_sum[2];
  double tail_k[2];
  double tail_t[2];
  double tail_w[2];
  int tail_state_valid;
};

static struct hek_twin twin;

/* Slave-mode FFE: the taps in fixed_mask take no update, and f[FFE_MAIN - 2]
   starts at precursor. A fixed_mask of -1 stands for the taps ahead of FFE_MAIN,
   as specified; studies may set another mask or value. */
static struct {
  long long fixed_mask;
  double precursor;
} slave_ffe = {.fixed_mask = -1, .precursor = -3.0 / 32.0};

static unsigned slave_fixed_taps(const struct hek_twin *t, const struct hek_model *m) {
  if (m->role != 1) return 0u;
  if (slave_ffe.fixed_mask >= 0) return (unsigned)slave_ffe.fixed_mask;
  return (1u << t->main_tap) - 1u;
}

/* Slave-mode reload: at symbol m_c + at (and at every further multiple of
   at, up to count reloads), when the mse after symbol m_c + at - 4 shows no
   open eye (test 2: also the other phase's sum of abs(r) over the 256 pairs
   before m_c + at is the larger, as in the master's rule; test 3: that
   alone), the FFE is reloaded with its unit tap half a symbol over, as the
   master's rule does, and the equalizer starts again. test 0 compares the mse
   with LOSS_THR, 1 with DATA_THR, and a limit above 0 replaces either (a
   study raises LOSS_THR to keep the model's run going). gears 1 restarts the gear ages with the
   hold, dfe 0 keeps the DFE taps. The settings keep their values through
   hek_twin_reset. */
static struct {
  long long at;
  int count;
  int test;
  int gears;
  int dfe;
  double limit;
  int done;
  int due;
  long long last;
  double checked_mse;
  double sum[2];
} slave_reload = {.count = 1, .dfe = 1};

/* Master-mode main tap: HEK_TWIN_MAIN_SPEC is the rule of the specification,
   the others are study variants. */
static int main_rule = HEK_TWIN_MAIN_SPEC;
static long long main_pairs = HEK_TWIN_MAIN_PAIRS;
static long long main_hold = HEK_TWIN_MASTER_HOLD;

/* master-mode hold in symbols from m_c, and the window's first pair */
static long long master_hold(void) {
  if (main_rule == HEK_TWIN_MAIN_OFF) return 0;
  return main_hold < 0 ? main_pairs : main_hold;
}

static long long window_first(void) {
  long long first = master_hold() - main_pairs;
  return first < 0 ? 0 : first;
}

/* the master's FFE and DFE gears start this many symbols after m_c */
static long long master_gear_offset(void) {
  long long offset = master_hold() - HEK_EQ_HOLD;
  return offset < 0 ? 0 : offset;
}

/* Echo tail beyond the span, a study option (off unless configured). One
   unit state u, fed by the symbol that has just left the span, starts the
   correlation window warm, as if the period had run before the lead-in, so
   the window is cyclic for u as it is for the taps. Each phase keeps
   t_p = k_p * u. k_p is the least-squares gain of the period's samples on u,
   where the load constant C_p carries the share of the PN's mean and of the
   offset, and it adapts by sign-sign LMS in CONVERGE and DATA. The float
   form uses the exact pole and products, the fixed form the specification's
   widths and rounding. As a study option the fixed form's k_p can carry
   other than 2 fraction bits beyond 16 (frac) and t_p some of them too
   (state_frac, 0 in the specification). The load is always the 24-bit
   gain shifted up by frac. */
#define TAIL_WARM_STEPS 512
#define TAIL_LOAD_SLOT 32870
#define TAIL_U_BITS 24
#define TAIL_V_BITS 14
#define TAIL_P_BITS 32
#define TAIL_KC_BITS 14
#define TAIL_K_BITS 24
#define TAIL_T_BITS 28
/* a larger TAIL_STEP acts as this one, the smallest step k_p's 18 fraction bits hold */
#define TAIL_STEP_SMALLEST 18

static struct {
  int mode;
  int shift_a;
  int shift_b;
  int step;
  int lag;
  int warm;
  int lms_load;
  int floor_decay;
  int frac;
  int state_frac;
  int override[2];
  double override_gain[2];
  double ratio;
  int norm;
  int loaded;

  /* float form */
  double u;
  double u_previous;
  double p_sum[2];
  double gain[2];
  double gain_load[2];
  double state[2];

  /* fixed form */
  int64_t u_fixed;
  int64_t u_fixed_previous;
  int64_t p_fixed[2];
  int64_t kc[2];
  int64_t gain_fixed[2];
  int64_t state_fixed[2];
} tail = {.step = 18, .lag = HEK_SPAN, .warm = 1, .shift_a = 6, .shift_b = 7, .frac = 2};

static int tail_k_bits(void) { return TAIL_K_BITS + tail.frac; }
static int tail_t_bits(void) { return TAIL_T_BITS + tail.state_frac; }

/* k_p in the units of t_p */
static int64_t tail_state_gain(int p) { return hek_asr(tail.gain_fixed[p], tail.frac - tail.state_frac); }

static long long ring(long long n) { return n & (HEK_EQ_RING - 1); }

static double twin_r(const struct hek_twin *t, long long n, int p) {
  if (n < t->eq_first || n > t->schedule.slot) return 0.0;
  return t->r_ring[ring(n)][p];
}

static int twin_d(const struct hek_twin *t, long long n) {
  if (n < t->eq_first) return 0;
  return t->d_ring[ring(n)];
}

/* tail */

static int64_t tail_shift(int64_t value, int shift) {
  if (tail.floor_decay) return hek_asr(value, shift);
  return hek_asr(value + ((int64_t)1 << (shift - 1)), shift);
}

static int64_t tail_decay(int64_t value) {
  return value - tail_shift(value, tail.shift_a) - (tail.shift_b > 0 ? tail_shift(value, tail.shift_b) : 0);
}

static void tail_clear(void) {
  int p;
  tail.loaded = 0;
  tail.u = tail.u_previous = 0.0;
  tail.u_fixed = tail.u_fixed_previous = 0;
  for (p = 0; p < 2; p++) {
    tail.p_sum[p] = 0.0;
    tail.gain[p] = 0.0;
    tail.gain_load[p] = 0.0;
    tail.state[p] = 0.0;
    tail.p_fixed[p] = 0;
    tail.kc[p] = 0;
    tail.gain_fixed[p] = 0;
    tail.state_fixed[p] = 0;
  }
}

static int64_t tail_v(void) { return hek_sat(hek_asr(tail.u_fixed + (1 << 9), 10), TAIL_V_BITS); }

/* u after the last TAIL_WARM_STEPS symbols of the period that starts at
   x[0], run from 0: x[32767 - i] is the symbol i places before x[0]. */
static void tail_warm(uint32_t seed) {
  static int before[TAIL_WARM_STEPS];
  uint32_t s = seed & 0x7FFFu;
  int i;
  for (i = 0; i < HEK_PERIOD; i++) {
    uint32_t f = (((s >> 14) ^ (s >> 13)) & 1u) | (s == 0 ? 1u : 0u);
    s = ((s << 1) | f) & 0x7FFFu;
    if (i >= HEK_PERIOD - TAIL_WARM_STEPS) before[i - (HEK_PERIOD - TAIL_WARM_STEPS)] = f ? 1 : -1;
  }
  tail.u = 0.0;
  tail.u_fixed = 0;
  for (i = 0; i < TAIL_WARM_STEPS; i++) {
    tail.u = tail.ratio * tail.u + before[i];
    tail.u_fixed = hek_sat(tail_decay(tail.u_fixed) + before[i] * ((int64_t)1 << 16), TAIL_U_BITS);
  }
}

/* Slot start of slot s: u and t advance to their values for pair s. */
static void tail_advance(const struct hek_model *m) {
  long long a = m->attempt;
  int latency = m->latency;
  int x;
  int p;
  if (tail.mode == HEK_TWIN_TAIL_OFF || !m->attempt_active || a < 0) return;
  if (a == 0) tail_clear();
  if (a < latency + tail.lag) return;
  if (a == latency + tail.lag) {
    if (tail.warm) tail_warm(m->pn_attempt_seed);
    return;
  }
  x = hek_m_x(m, m->slot - 1 - latency - tail.lag);
  tail.u_previous = tail.u;
  tail.u = tail.ratio * tail.u + x;
  tail.u_fixed_previous = tail.u_fixed;
  tail.u_fixed = hek_sat(tail_decay(tail.u_fixed) + x * ((int64_t)1 << 16), TAIL_U_BITS);
  if (a == latency + TAIL_LOAD_SLOT) {
    for (p = 0; p < 2; p++) {
      tail.state[p] = tail.gain[p] * tail.u;
      tail.state_fixed[p] = hek_sat(hek_asr(tail_state_gain(p) * tail_v(), 6), tail_t_bits());
    }
    tail.loaded = 1;
  } else if (tail.loaded) {
    for (p = 0; p < 2; p++) {
      tail.state[p] = tail.ratio * tail.state[p] + x * tail.gain[p];
      tail.state_fixed[p] = hek_sat(tail_decay(tail.state_fixed[p]) + x * tail_state_gain(p), tail_t_bits());
    }
  }
}

static double tail_estimate(int p) {
  if (tail.mode == HEK_TWIN_TAIL_FLOAT) return tail.state[p];
  if (tail.mode == HEK_TWIN_TAIL_FIXED) return (double)hek_asr(tail.state_fixed[p], 8 + tail.state_frac) / 256.0;
  return 0.0;
}

/* correlation of one raw sample of a window pair */
static void tail_correlate(const struct hek_model *m, int p, int y) {
  long long a = m->attempt;
  int latency = m->latency;
  int first = a == latency + HEK_CORR_FIRST;
  if (tail.mode == HEK_TWIN_TAIL_OFF || !m->attempt_active) return;
  if (a < latency + HEK_CORR_FIRST || a > latency + HEK_LEAD_IN + HEK_PERIOD) return;
  tail.p_sum[p] = (first ? 0.0 : tail.p_sum[p]) + y * tail.u;
  tail.p_fixed[p] = hek_sat((first ? 0 : tail.p_fixed[p]) + y * tail_v(), TAIL_P_BITS);
}

/* Gains at the load pass, from the raw period sums (word = R, sum_y = S)
   before the load scales them: k = (1 - r^2) (P + C / a) / 32768. */
static void tail_gains(const struct hek_twin *t) {
  int p;
  if (tail.mode == HEK_TWIN_TAIL_OFF) return;
  for (p = 0; p < 2; p++) {
    int64_t r_sum = 0;
    int64_t d;
    int64_t q;
    int64_t c;
    int64_t share;
    double r_float = 0.0;
    double c_float;
    int j;
    for (j = 0; j < HEK_SPAN; j++) {
      r_sum += hek_asr((int64_t)llround(t->word[2 * j + p]), 8);
      r_float += t->word[2 * j + p];
    }
    d = 32672 * (int64_t)llround(t->sum_y[p]) - 256 * r_sum;
    q = hek_asr(d * 32865 + ((int64_t)1 << 29), 30);
    c = (int64_t)llround(t->sum_y[p]) - q;
    c_float = t->sum_y[p] - (32672.0 * t->sum_y[p] - r_float) / 32671.0;
    share = 4 * c - 2 * hek_asr(c, tail.shift_a) - (tail.shift_b > 0 ? 2 * hek_asr(c, tail.shift_b) : 0);
    tail.kc[p] = hek_sat(hek_asr(tail.p_fixed[p] + ((int64_t)1 << 15), 16), TAIL_KC_BITS);
    tail.gain_fixed[p] =
        hek_sat(hek_asr(tail.kc[p] * tail.norm, 3) + share, TAIL_K_BITS) * ((int64_t)1 << tail.frac);
    tail.gain[p] = (1.0 - tail.ratio * tail.ratio) * (tail.p_sum[p] + c_float / (1.0 - tail.ratio)) / 32768.0;
    if (tail.override[p]) {
      tail.gain[p] = tail.override_gain[p];
      tail.gain_fixed[p] = llround(ldexp(tail.override_gain[p], 16 + tail.frac));
    }
    tail.gain_load[p] =
        tail.mode == HEK_TWIN_TAIL_FIXED ? ldexp((double)tail.gain_fixed[p], -16 - tail.frac) : tail.gain[p];
  }
}

/* Sign-sign LMS of slot s on the residual of pair s - 1, after the estimate
   of pair s has used t. */
static void tail_lms(const struct hek_twin *t, const struct hek_model *m) {
  int allowed;
  int p;
  if (tail.mode == HEK_TWIN_TAIL_OFF || !tail.loaded || tail.step <= 0) return;
  if (tail.step > 16 + tail.frac) {
    fprintf(stderr, "hek_twin: tail step 2^-%d is finer than the gain's %d fraction bits\n", tail.step, 16 + tail.frac);
    abort();
  }
  allowed = m->filter_slot && m->lms_res_pair == m->slot - 1 && !(m->ctrl & HEK_CTRL_EC_FREEZE_MASK) &&
            (hek_m_eq_phase(m->lms_tag) || (tail.lms_load && m->lms_tag == PH_LOAD));
  if (!allowed) return;
  for (p = 0; p < 2; p++) {
    int error_sign = t->lms_res[p] > 0.0 ? 1 : (t->lms_res[p] < 0.0 ? -1 : 0);
    int sign_float = error_sign * (tail.u_previous > 0.0 ? 1 : (tail.u_previous < 0.0 ? -1 : 0));
    int sign_fixed = error_sign * hek_sgn(tail.u_fixed_previous);
    int64_t step_fixed;
    int64_t gain_next;
    double mu = ldexp(1.0, -tail.step);
    tail.gain[p] += mu * sign_float;
    tail.state[p] += mu * sign_float * tail.u;
    step_fixed = sign_fixed * ((int64_t)1 << (16 + tail.frac - tail.step));
    gain_next = hek_sat(tail.gain_fixed[p] + step_fixed, tail_k_bits());

    /* a saturated gain step leaves t alone, so t keeps following k * u */
    if (gain_next == tail.gain_fixed[p] + step_fixed) {
      tail.state_fixed[p] = hek_sat(
          tail.state_fixed[p] + sign_fixed * hek_asr(tail.u_fixed * ((int64_t)1 << tail.state_frac), tail.step),
          tail_t_bits());
    }
    tail.gain_fixed[p] = gain_next;
  }
}

/* The echo tail of the specification without rounding: the pole is the exact
   r of the POLE code, and the gain the least-squares one of the window. */
static double echo_tail_pole(const struct hek_model *m) {
  const struct hek_tail_pole *entry = &hek_tail_poles[m->tail_pole & 15];
  return 1.0 - ldexp(1.0, -entry->a) - (entry->b ? ldexp(1.0, -entry->b) : 0.0);
}

static void echo_tail_slot(struct hek_twin *t, const struct hek_model *m) {
  long long a = m->attempt;
  int latency = m->latency;
  double r = echo_tail_pole(m);
  int p;
  if (!m->attempt_active) return;
  if (a == 0) {
    t->tail_u = 0.0;
    t->tail_u_previous = 0.0;
    t->tail_state_valid = 0;
    for (p = 0; p < 2; p++) t->tail_k[p] = t->tail_t[p] = t->tail_w[p] = 0.0;
  }
  if (a == latency + HEK_TAIL_WARM) {
    int symbols[HEK_TAIL_WARM_SYMBOLS];
    int i;
    hek_m_tail_period_end(m->pn_attempt_seed, symbols);
    t->tail_u_previous = t->tail_u;
    t->tail_u = 0.0;
    for (i = 0; i < HEK_TAIL_WARM_SYMBOLS; i++) t->tail_u = r * t->tail_u + symbols[i];
  } else if (a > latency + HEK_TAIL_WARM) {
    t->tail_u_previous = t->tail_u;
    t->tail_u = r * t->tail_u + hek_m_x(m, m->slot - 97 - latency);
  }
  if (!m->tail_on) return;
  for (p = 0; p < 2; p++) {
    if (a == latency + HEK_TAIL_STATE_FIRST) {
      t->tail_t[p] = t->tail_k[p] * t->tail_u;
    } else if (a > latency + HEK_TAIL_STATE_FIRST && t->tail_state_valid) {
      t->tail_t[p] = r * t->tail_w[p] + hek_m_x(m, m->slot - 97 - latency) * t->tail_k[p];
    }
    t->tail_w[p] = t->tail_t[p];
  }
  if (a == latency + HEK_TAIL_STATE_FIRST) t->tail_state_valid = 1;
}

/* the slot's update, on the twin's own residual of pair s - 1 */
static void on_tail_lms(struct hek_model *m, void *user) {
  struct hek_twin *t = user;
  int step = (int)hek_field(m->tail, HEK_TAIL_STEP_MASK, HEK_TAIL_STEP_SHIFT);
  int p;
  if (step > TAIL_STEP_SMALLEST) step = TAIL_STEP_SMALLEST;
  for (p = 0; p < 2; p++) {
    double error = t->lms_res[p];
    int sigma = (error > 0.0) - (error < 0.0);
    sigma *= (t->tail_u_previous > 0.0) - (t->tail_u_previous < 0.0);
    t->tail_k[p] += sigma * ldexp(1.0, -step);
    t->tail_w[p] = t->tail_t[p] + sigma * ldexp(t->tail_u, -step);
  }
}

/* slot start: estimate, equalizer update for s - 3 */
static void on_slot_start(struct hek_model *m, void *user) {
  struct hek_twin *t = user;
  long long s = m->slot;
  long long k = s - 3;
  int p;
  tail_advance(m);
  echo_tail_slot(t, m);
  if (m->filter_slot) {
    for (p = 0; p < 2; p++) {
      double sum = 0.0;
      int j;
      for (j = 0; j < HEK_SPAN; j++) sum += t->word[2 * j + p] * hek_m_x(m, s - 1 - m->latency - j);
      t->est[p] = sum + tail_estimate(p) + t->tail_t[p];
    }
  } else {
    t->est[0] = 0.0;
    t->est[1] = 0.0;
  }
  tail_lms(t, m);

  if (t->eq_active && k >= t->eq_first && k <= t->eq_last) {
    double error = t->err_ring[ring(k)];
    int sign = error > 0.0 ? 1 : (error < 0.0 ? -1 : 0);
    long long age = k - t->age_first;
    long long gear_age = m->role == 0 ? age - master_gear_offset() : age;
    int held = m->role == 0 ? age < master_hold() : k - t->hold_first < HEK_EQ_HOLD;
    int i;
    if (age < 0) held = 1;
    if (held) sign = 0;
    if (!(m->ctrl & HEK_CTRL_FFE_FREEZE_MASK) && sign != 0) {
      double step = ldexp(1.0, -hek_m_gear_shift(m->ffe_gear, gear_age) - 18);
      unsigned fixed = slave_fixed_taps(t, m);
      for (i = 0; i < HEK_FFE_TAPS; i++) {
        if (!(fixed & (1u << i))) t->ffe[i] -= sign * twin_r(t, k - i / 2, 1 - (i & 1)) * step;
      }
    }
    if (!(m->ctrl & HEK_CTRL_DFE_FREEZE_MASK) && sign != 0) {
      double step = 16.0 * ldexp(1.0, -hek_m_gear_shift(m->dfe_gear, gear_age));
      for (i = 1; i <= HEK_DFE_TAPS; i++) t->dfe[i] += sign * twin_d(t, k - i) * step;
    }
  }

  if (m->phase == PH_DATA && !t->was_data) {
    t->snr_error = 0.0;
    t->snr_count = 0;
  }
  t->was_data = m->phase == PH_DATA;
}

static void agc_block_end(struct hek_twin *t, const struct hek_model *m) {
  uint32_t blocks = hek_field(m->agc, HEK_AGC_BLOCKS_MASK, HEK_AGC_BLOCKS_SHIFT);
  double target = hek_field(m->agc, HEK_AGC_TARGET_MASK, HEK_AGC_TARGET_SHIFT);
  if ((uint32_t)t->agc_block < blocks) {
    double mean = t->agc_sum / 128.0;
    if (mean > target * 1.125) {
      if (t->agc_code > 0) t->agc_code--;
    } else if (mean < target * 0.875) {
      if (t->agc_code < 63) t->agc_code++;
    }
  }
  if (t->agc_block < 1000000) t->agc_block++;
  t->agc_sum = 0.0;
  t->agc_pairs = 0;
}

static void on_sample(struct hek_model *m, void *user, int p, int y, int tag) {
  struct hek_twin *t = user;
  long long n = m->slot;
  double est = m->filter_slot ? t->est[p] : 0.0;
  double res = y - t->dc - est;
  long long a = m->attempt;
  int latency = m->latency;

  t->est_used[p] = est;
  t->res[p] = res;
  if (tag == PH_QUIET) {
    t->dc += res / 64.0;
  } else if (hek_m_eq_phase(tag)) {
    t->dc += ldexp(res, -8 - (int)hek_field(m->dc_cfg, HEK_DC_CFG_DC_SHIFT_MASK, HEK_DC_CFG_DC_SHIFT_SHIFT));
  }

  /* correlation */
  if (m->attempt_active && a >= latency + HEK_CORR_FIRST &&
      a <= latency + HEK_LEAD_IN + HEK_PERIOD) {
    int first = a == latency + HEK_CORR_FIRST;
    int j;
    for (j = 0; j < HEK_SPAN; j++) {
      double product = (double)y * hek_m_x(m, n - 1 - latency - j);
      t->word[2 * j + p] = first ? product : t->word[2 * j + p] + product;
    }
    t->sum_y[p] = first ? y : t->sum_y[p] + y;
    t->tail_sum[p] = first ? y * t->tail_u : t->tail_sum[p] + y * t->tail_u;
  }
  tail_correlate(m, p, y);

  if (hek_m_eq_phase(tag)) {
    double gain = (8 + (t->agc_code & 7)) * ldexp(1.0, (t->agc_code >> 3) & 7) / 8.0;
    double r = res * gain;
    t->r_ring[ring(n)][p] = r;
    t->agc_sum += fabs(r);
    if (n - t->eq_first >= window_first() && n - t->eq_first < master_hold()) t->main_sum[p] += fabs(r);
    if (m->role == 1 && slave_reload.at > 0) {
      long long age = n - t->eq_first - (slave_reload.done * slave_reload.at);
      if (age >= slave_reload.at - 256 && age < slave_reload.at) slave_reload.sum[p] += fabs(r);
      if (age == slave_reload.at - 256 && p == 0) slave_reload.sum[1] = 0.0;
      if (age == slave_reload.at - 256 && p == 0) slave_reload.sum[0] = fabs(r);
    }
  }
}

/* Reload the FFE as a unit tap on the stronger phase, from the sums over the
   last pairs of the hold. M' = M + 1 stays on the later side (M - 1 at the last tap),
   the variants take the other side. */
static void main_tap_place(struct hek_twin *t) {
  int main_tap = t->main_tap;
  int main_phase = 1 - (main_tap & 1);
  int i;
  if (main_rule == HEK_TWIN_MAIN_OFF) return;
  if (t->main_sum[1 - main_phase] > t->main_sum[main_phase]) {
    if (main_rule == HEK_TWIN_MAIN_EARLIER) {
      main_tap = main_tap == 0 ? 1 : main_tap - 1;
    } else {
      main_tap = main_tap == HEK_FFE_TAPS - 1 ? main_tap - 1 : main_tap + 1;
    }
  }
  for (i = 0; i < HEK_FFE_TAPS; i++) t->ffe[i] = i == main_tap ? 1.0 : 0.0;
  t->main_tap = main_tap;
}

/* Restart variant: while the MSE stays at or above DATA_THR, every
   HEK_TWIN_MAIN_RESTART_SYMBOLS symbols the unit tap moves to the other candidate,
   the DFE clears and the gears and the hold start again. */
static void main_tap_restart(struct hek_twin *t, long long n) {
  double data_thr = hek_field(t->schedule.mse_thr, HEK_MSE_THR_DATA_THR_MASK, HEK_MSE_THR_DATA_THR_SHIFT);
  int first = (int)hek_field(t->schedule.ctrl, HEK_CTRL_FFE_MAIN_MASK, HEK_CTRL_FFE_MAIN_SHIFT);
  int second = first == HEK_FFE_TAPS - 1 ? first - 1 : first + 1;
  int i;
  if (n <= t->age_first || (n - t->age_first) % HEK_TWIN_MAIN_RESTART_SYMBOLS != 0 || t->mse < data_thr) return;
  t->main_tap = t->main_tap == first ? second : first;
  for (i = 0; i < HEK_FFE_TAPS; i++) t->ffe[i] = i == t->main_tap ? 1.0 : 0.0;
  for (i = 0; i <= HEK_DFE_TAPS; i++) t->dfe[i] = 0.0;
  t->age_first = n + 1;
}

/* Slave reload for z[n], decided on the mse after n - 4 and, for tests 2
   and 3, on the sums of abs(r) over pairs n - 256 to n - 1. The unit tap
   goes to the other of FFE_MAIN and FFE_MAIN + 1 (FFE_MAIN - 1 at the last
   tap), with the slave's fixed precursor for the new index. */
static void slave_reload_check(struct hek_twin *t, long long n) {
  const struct hek_model *m = &t->schedule;
  long long age = n - t->eq_first;
  double limit;
  int first;
  int second;
  int i;
  if (m->role != 1 || slave_reload.at <= 0 || slave_reload.done >= slave_reload.count) return;
  if (age > 0 && (age + 3) % slave_reload.at == 0 && (age + 3) / slave_reload.at == slave_reload.done + 1) {
    limit = slave_reload.test == 1
                ? (double)hek_field(m->mse_thr, HEK_MSE_THR_DATA_THR_MASK, HEK_MSE_THR_DATA_THR_SHIFT)
                : (double)hek_field(m->mse_thr, HEK_MSE_THR_LOSS_THR_MASK, HEK_MSE_THR_LOSS_THR_SHIFT);
    if (slave_reload.limit > 0.0) limit = slave_reload.limit;
    if (slave_reload.done == 0) slave_reload.checked_mse = t->mse;
    slave_reload.due = slave_reload.test == 1 ? t->mse >= limit : t->mse > limit;
    if (slave_reload.test == 3) slave_reload.due = 1;
    if (!slave_reload.due) slave_reload.done = slave_reload.count;
    return;
  }
  if (!slave_reload.due || age % slave_reload.at != 0) return;
  if (slave_reload.test >= 2) {
    int main_phase = 1 - (t->main_tap & 1);
    if (!(slave_reload.sum[1 - main_phase] > slave_reload.sum[main_phase])) {
      slave_reload.due = 0;
      slave_reload.done = slave_reload.count;
      return;
    }
  }
  slave_reload.due = 0;
  slave_reload.done++;
  slave_reload.last = n;
  first = (int)hek_field(m->ctrl, HEK_CTRL_FFE_MAIN_MASK, HEK_CTRL_FFE_MAIN_SHIFT);
  second = first == HEK_FFE_TAPS - 1 ? first - 1 : first + 1;
  t->main_tap = t->main_tap == first ? second : first;
  for (i = 0; i < HEK_FFE_TAPS; i++) t->ffe[i] = i == t->main_tap ? 1.0 : 0.0;
  if (t->main_tap >= 2) t->ffe[t->main_tap - 2] = slave_ffe.precursor;
  if (slave_reload.dfe) {
    for (i = 0; i <= HEK_DFE_TAPS; i++) t->dfe[i] = 0.0;
  }
  t->hold_first = n;
  if (slave_reload.gears) t->age_first = n;
}

static void eq_symbol(struct hek_twin *t, long long n, int tag) {
  double z = 0.0;
  double q;
  double error;
  int d;
  int i;
  if (!t->eq_active || n < t->eq_first) return;
  slave_reload_check(t, n);
  if (t->schedule.role == 0 && n == t->eq_first + master_hold()) main_tap_place(t);
  if (t->schedule.role == 0 && main_rule == HEK_TWIN_MAIN_RESTART) main_tap_restart(t, n);
  for (i = 0; i < HEK_FFE_TAPS; i++) z += t->ffe[i] * twin_r(t, n - i / 2, 1 - (i & 1));
  q = z;
  for (i = 1; i <= HEK_DFE_TAPS; i++) q -= t->dfe[i] * twin_d(t, n - i);
  d = q > 256.0 ? 1 : (q < -256.0 ? -1 : 0);
  error = q - 512.0 * d;
  t->d_ring[ring(n)] = d;
  t->err_ring[ring(n)] = error;
  t->eq_last = n;
  {
    double e = error > 1023.0 ? 1023.0 : (error < -1024.0 ? -1024.0 : error);
    t->mse += (e * e - t->mse) / 64.0;
  }
  if (tag == PH_DATA) {
    t->snr_error += 256.0 * error * error;
    t->snr_count++;
  }
}

static void on_pair_done(struct hek_model *m, void *user, long long n, int tag) {
  struct hek_twin *t = user;
  (void)m;
  t->lms_res[0] = t->res[0];
  t->lms_res[1] = t->res[1];
  if (hek_m_eq_phase(tag)) {
    eq_symbol(t, n, tag);
    t->agc_pairs++;
    if (t->agc_pairs == HEK_BLOCK_PAIRS) agc_block_end(t, m);
  }
}

static void on_lms_cycle(struct hek_model *m, void *user, int w, int shift) {
  struct hek_twin *t = user;
  long long s = m->slot;
  int lane;
  for (lane = 0; lane < HEK_LANES; lane++) {
    int k = HEK_DEPTH * lane + w;
    int x = hek_m_x(m, s - 2 - m->latency - (k >> 1));
    t->word[k] += x * ldexp(t->lms_res[k & 1], -shift);
  }
}

/* Sum and load passes in one step: the period's DC is D_p / 32671 exactly. */
static void on_load_pass(struct hek_model *m, void *user) {
  struct hek_twin *t = user;
  double q[2];
  double c[2];
  int p;
  int k;
  (void)m;
  tail_gains(t);
  for (p = 0; p < 2; p++) {
    double r_sum = 0.0;
    int j;
    for (j = 0; j < HEK_SPAN; j++) r_sum += t->word[2 * j + p];
    q[p] = (32672.0 * t->sum_y[p] - r_sum) / 32671.0;
    c[p] = t->sum_y[p] - q[p];
  }
  for (k = 0; k < HEK_TAPS; k++) t->word[k] = (t->word[k] + c[k & 1]) / 32768.0;
  t->dc = (q[0] + q[1]) / 65536.0;
  if (m->tail_on) {
    double r = echo_tail_pole(m);
    for (p = 0; p < 2; p++) t->tail_k[p] = (1.0 - r * r) * (t->tail_sum[p] + c[p] / (1.0 - r)) / 32768.0;
  }
}

static void on_converge_start(struct hek_model *m, void *user) {
  struct hek_twin *t = user;
  int main_tap = (int)hek_field(m->ctrl, HEK_CTRL_FFE_MAIN_MASK, HEK_CTRL_FFE_MAIN_SHIFT);
  int i;
  for (i = 0; i < HEK_FFE_TAPS; i++) t->ffe[i] = i == main_tap ? 1.0 : 0.0;
  if (m->role == 1 && main_tap >= 2) t->ffe[main_tap - 2] = slave_ffe.precursor;
  for (i = 0; i <= HEK_DFE_TAPS; i++) t->dfe[i] = 0.0;
  t->main_tap = main_tap;
  t->main_sum[0] = 0.0;
  t->main_sum[1] = 0.0;
  t->age_first = m->slot;
  t->hold_first = m->slot;
  slave_reload.done = 0;
  slave_reload.due = 0;
  slave_reload.last = -1;
  slave_reload.checked_mse = -1.0;
  t->mse = HEK_MSE_MAX;
  memset(t->r_ring, 0, sizeof(t->r_ring));
  memset(t->d_ring, 0, sizeof(t->d_ring));
  memset(t->err_ring, 0, sizeof(t->err_ring));
  t->eq_first = m->slot;
  t->eq_last = m->slot - 1;
  t->eq_active = 1;
  t->agc_code = (int)hek_field(m->agc, HEK_AGC_INIT_MASK, HEK_AGC_INIT_SHIFT);
  t->agc_sum = 0.0;
  t->agc_pairs = 0;
  t->agc_block = 0;
}

static struct hek_twin *the_twin(void) {
  if (!twin.ready) hek_twin_reset();
  return &twin;
}

void hek_twin_tail_config(int mode, int shift_a, int shift_b) {
  if (mode < HEK_TWIN_TAIL_OFF || mode > HEK_TWIN_TAIL_FIXED || shift_a < 1 || shift_a > 12 || shift_b < 0 ||
      shift_b > 12) {
    fprintf(stderr, "hek_twin: bad tail setting %d %d %d\n", mode, shift_a, shift_b);
    abort();
  }
  tail.mode = mode;
  tail.shift_a = shift_a;
  tail.shift_b = shift_b;
  tail.ratio = 1.0 - ldexp(1.0, -shift_a) - (shift_b > 0 ? ldexp(1.0, -shift_b) : 0.0);
  tail.norm = (int)lround(16384.0 * (1.0 - tail.ratio * tail.ratio));
}

void hek_twin_tail_option(const char *key, double value) {
  if (strcmp(key, "step") == 0) {
    tail.step = (int)value;
  } else if (strcmp(key, "ratio") == 0) {
    tail.ratio = value;
  } else if (strcmp(key, "lag") == 0) {
    tail.lag = (int)value;
  } else if (strcmp(key, "warm") == 0) {
    tail.warm = (int)value;
  } else if (strcmp(key, "lms_load") == 0) {
    tail.lms_load = (int)value;
  } else if (strcmp(key, "floor_decay") == 0) {
    tail.floor_decay = (int)value;
  } else if (strcmp(key, "frac") == 0) {
    tail.frac = (int)value;
  } else if (strcmp(key, "state_frac") == 0) {
    tail.state_frac = (int)value;
  } else {
    fprintf(stderr, "hek_twin: unknown tail option %s\n", key);
    abort();
  }
  if (tail.frac < 0 || tail.frac > 8 || tail.state_frac < 0 || tail.state_frac > tail.frac || tail.step < 0 ||
      tail.lag < 90 || tail.lag > 100 || (strcmp(key, "step") == 0 && tail.step > 16 + tail.frac)) {
    fprintf(stderr, "hek_twin: tail option %s out of range\n", key);
    abort();
  }
}

void hek_twin_main_rule(int rule) {
  if (rule < HEK_TWIN_MAIN_OFF || rule > HEK_TWIN_MAIN_RESTART) {
    fprintf(stderr, "hek_twin: bad main tap rule %d\n", rule);
    abort();
  }
  main_rule = rule;
}

void hek_twin_main_pairs(long long pairs) {
  if (pairs < 1) {
    fprintf(stderr, "hek_twin: bad main tap window %lld\n", pairs);
    abort();
  }
  main_pairs = pairs;
}

void hek_twin_main_hold(long long symbols) {
  if (symbols < -1) {
    fprintf(stderr, "hek_twin: bad master hold %lld\n", symbols);
    abort();
  }
  main_hold = symbols;
}

long long hek_twin_eq_hold(void) { return the_twin()->schedule.role == 0 ? master_hold() : HEK_EQ_HOLD; }

int hek_twin_main_tap(void) { return the_twin()->main_tap; }

double hek_twin_mse(void) { return the_twin()->mse; }

void hek_twin_tail_override(int p, double gain) {
  if (p < 0 || p > 1) return;
  tail.override[p] = 1;
  tail.override_gain[p] = gain;
}

double hek_twin_tail_gain(int p) {
  if (p < 0 || p > 1) return 0.0;
  return tail.mode == HEK_TWIN_TAIL_FIXED ? ldexp((double)tail.gain_fixed[p], -16 - tail.frac) : tail.gain[p];
}

long long hek_twin_tail_value(const char *key, int p) {
  if (p < 0 || p > 1) return 0;
  if (strcmp(key, "p") == 0) return tail.p_fixed[p];
  if (strcmp(key, "kc") == 0) return tail.kc[p];
  if (strcmp(key, "k") == 0) return tail.gain_fixed[p];
  if (strcmp(key, "t") == 0) return tail.state_fixed[p];
  if (strcmp(key, "k_load_q16") == 0) return llround(ldexp(tail.gain_load[p], 16));
  if (strcmp(key, "norm") == 0) return tail.norm;
  if (strcmp(key, "u") == 0) return tail.u_fixed;
  return 0;
}

double hek_twin_echo_tail_gain(int p) { return p >= 0 && p < 2 ? the_twin()->tail_k[p] : 0.0; }

void hek_twin_reset(void) {
  struct hek_twin *t = &twin;
  struct hek_queue queue[HEK_S_COUNT];
  int s;
  memcpy(queue, t->schedule.queue, sizeof(queue));
  memset(t, 0, sizeof(*t));
  memcpy(t->schedule.queue, queue, sizeof(queue));
  for (s = 0; s < HEK_S_COUNT; s++) t->schedule.stream_on[s] = 0;
  t->schedule.hooks.user = t;
  t->schedule.hooks.slot_start = on_slot_start;
  t->schedule.hooks.sample = on_sample;
  t->schedule.hooks.pair_done = on_pair_done;
  t->schedule.hooks.lms_cycle = on_lms_cycle;
  t->schedule.hooks.load_pass = on_load_pass;
  t->schedule.hooks.converge_start = on_converge_start;
  t->schedule.hooks.tail_lms = on_tail_lms;
  hek_m_init(&t->schedule);
  t->eq_last = -1;
  t->ready = 1;
}

void hek_twin_cycle(int adc_strobe, int adc_data, int pcs_symbol) {
  hek_m_cycle(&the_twin()->schedule, adc_strobe, adc_data, pcs_symbol);
}

void hek_twin_apb_write(int addr, unsigned data) { hek_m_write(&the_twin()->schedule, addr, data); }

void hek_twin_truth(double echo) {
  struct hek_twin *t = the_twin();
  double error = echo - t->est_used[1 - t->schedule.strobe_phase];
  t->erle_echo += echo * echo;
  t->erle_error += error * error;
  t->erle_samples++;
}

double hek_twin_residual(void) {
  struct hek_twin *t = the_twin();
  return t->res[1 - t->schedule.strobe_phase];
}

void hek_twin_measure_start(void) {
  struct hek_twin *t = the_twin();
  t->erle_echo = 0.0;
  t->erle_error = 0.0;
  t->erle_samples = 0;
  t->snr_error = 0.0;
  t->snr_count = 0;
}

double hek_twin_error_db(void) {
  struct hek_twin *t = the_twin();
  if (t->erle_samples == 0) return 0.0;
  if (t->erle_error <= 0.0) return 300.0;
  return -10.0 * log10(t->erle_error / (double)t->erle_samples);
}

double hek_twin_erle_db(void) {
  struct hek_twin *t = the_twin();
  if (t->erle_samples == 0) return 0.0;
  if (t->erle_error <= 0.0) return 300.0;
  return 10.0 * log10(t->erle_echo / t->erle_error);
}

/* the testbench's definition: (2/3) A^2 over the mean squared slicer error, in q units */
double hek_twin_snr_db(void) {
  struct hek_twin *t = the_twin();
  if (t->snr_count == 0) return 0.0;
  if (t->snr_error <= 0.0) return 300.0;
  return 10.0 * log10((2.0 / 3.0) * 8192.0 * 8192.0 * (double)t->snr_count / t->snr_error);
}

int hek_twin_phase(void) { return the_twin()->schedule.phase; }
long long hek_twin_slot(void) { return the_twin()->schedule.slot; }

double hek_twin_tap(int k) {
  if (k < 0 || k >= HEK_TAPS) return 0.0;
  return the_twin()->word[k];
}

/* slicer, taps */

int hek_twin_slicer(long long n, double *q, int *d) {
  struct hek_twin *t = the_twin();
  if (!t->eq_active || n < t->eq_first || n > t->eq_last || n <= t->eq_last - HEK_EQ_RING) return 0;
  if (d != NULL) *d = t->d_ring[ring(n)];
  if (q != NULL) *q = 16.0 * (t->err_ring[ring(n)] + 512.0 * t->d_ring[ring(n)]);
  return 1;
}

double hek_twin_ffe_tap(int i) {
  if (i < 0 || i >= HEK_FFE_TAPS) return 0.0;
  return the_twin()->ffe[i];
}

double hek_twin_dfe_tap(int i) {
  if (i < 0 || i >= HEK_DFE_TAPS) return 0.0;
  return the_twin()->dfe[i + 1];
}

/* Slave-mode timing loop of the twin. The wrappers below stand in for the plain
   hooks once the loop is configured. By default the loop is the specified one,
   the Mueller-Mueller detector on q with the exact second-order loop and its
   acquisition gain, and the other detectors and forms are there for studies.
   The equalizer stays in double precision, while u, integ and pacc are
   integers, as in the block. */
enum {
  DETECTOR_Q,
  DETECTOR_Q_BEFORE_B1,
  DETECTOR_Z,
  DETECTOR_PRECURSOR,
  DETECTOR_POST_PRECURSOR,
  DETECTOR_POST_MM,
  DETECTOR_GARDNER,
  DETECTOR_COUNT
};

static struct {
  int loop_on;
  int symmetric_pairs;
  long long hold_symbols;
  int detector;
  int integ_bits;
  int pacc_bits;
  int step_bits;
  int ffe_extra_shift;
  int target_shift;
  double close_mse;
  long long close_count;
  int open_prop;
  int kp_open;
  int integ_open;
  unsigned pinned_closed;
  int closed;
  long long good_run;
  double mse;
  long long closed_at;
  int integ_raw;
  int exact;
  int gardner_variant;
  int gardner_sign;
  int gardner_in_shift;
  long long offset;
  long long integ_hold;
  long long integ;
  long long pacc;
  int step_slots;
  int due[HEK_STEP_RING];
  long long due_slot[HEK_STEP_RING];
  long long later;
  long long earlier;
  double ffe_before[HEK_FFE_TAPS];
  double last_u[DETECTOR_COUNT];
  double before[DETECTOR_COUNT];
  int d_before;
  double stat_sum[DETECTOR_COUNT];
  long long stat_count;
} timing = {.integ_bits = 22,
            .pacc_bits = 32,
            .step_bits = 14,
            .exact = 1,
            .step_slots = 3,
            .close_mse = -1.0,
            .close_count = 1024,
            .open_prop = 1,
            .kp_open = 0,
            .integ_open = 1,
            .closed_at = -1};

static int timing_active(const struct hek_model *m) {
  return timing.loop_on && m->role == 1 && !(m->ctrl & HEK_CTRL_TIMING_FREEZE_MASK) &&
         hek_m_eq_phase(m->phase);
}

/* a step due from symbol n goes out in slot n + step_slots, n + 3 in the block */
static void timing_due(long long n, int pending) {
  int i = (int)((n + timing.step_slots) & (HEK_STEP_RING - 1));
  timing.due[i] = pending;
  timing.due_slot[i] = n + timing.step_slots;
}

static long long shift_down(long long value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static long long saturate(long long value, int bits) {
  long long top;
  if (bits <= 0 || bits >= 62) return value;
  top = (1LL << (bits - 1)) - 1;
  if (value > top) return top;
  if (value < -top - 1) return -top - 1;
  return value;
}

/* Study rules of the FFE on each update: taps in pinned_closed keep their
   value once the loop has closed, the update of every tap is scaled down by a
   further 2^-extra, and we drop the antisymmetric part over the pairs of taps
   around the main tap, so the equalizer cannot absorb a timing offset there. */
static void timing_slot_start(struct hek_model *m, void *user) {
  struct hek_twin *t = user;
  int main_tap = (int)hek_field(m->ctrl, HEK_CTRL_FFE_MAIN_MASK, HEK_CTRL_FFE_MAIN_SHIFT);
  int k;
  memcpy(timing.ffe_before, t->ffe, sizeof(timing.ffe_before));
  on_slot_start(m, user);
  if (!t->eq_active) return;
  for (k = 0; k < HEK_FFE_TAPS; k++) {
    if ((timing.closed ? timing.pinned_closed : 0u) & (1u << k)) {
      t->ffe[k] = timing.ffe_before[k];
    } else if (timing.ffe_extra_shift > 0) {
      t->ffe[k] = timing.ffe_before[k] + ldexp(t->ffe[k] - timing.ffe_before[k], -timing.ffe_extra_shift);
    }
  }
  for (k = 1; k <= timing.symmetric_pairs; k++) {
    int late = main_tap + k;
    int early = main_tap - k;
    double odd;
    if (early < 0 || late >= HEK_FFE_TAPS) break;
    odd = 0.5 * ((t->ffe[late] - timing.ffe_before[late]) - (t->ffe[early] - timing.ffe_before[early]));
    t->ffe[late] -= odd;
    t->ffe[early] += odd;
  }
}

/* detector inputs of symbol n in q units: q, q before the b[1] feedback, 16 z */
static void detector_inputs(const struct hek_twin *t, const struct hek_model *m, long long n,
                            double value[DETECTOR_COUNT]) {
  int main_tap = (int)hek_field(m->ctrl, HEK_CTRL_FFE_MAIN_MASK, HEK_CTRL_FFE_MAIN_SHIFT);
  int d = t->d_ring[ring(n)];
  double z = 0.0;
  double precursor = 0.0;
  int i;
  for (i = 0; i < HEK_FFE_TAPS; i++) {
    double product = t->ffe[i] * twin_r(t, n - i / 2, 1 - (i & 1));
    z += product;
    if (i < main_tap) precursor += product;
  }
  value[DETECTOR_Q] = 16.0 * (t->err_ring[ring(n)] + 512.0 * d);
  value[DETECTOR_Q_BEFORE_B1] = value[DETECTOR_Q] + 16.0 * t->dfe[1] * twin_d(t, n - 1);
  value[DETECTOR_Z] = 16.0 * z;
  value[DETECTOR_PRECURSOR] = 16.0 * t->err_ring[ring(n)];
  value[DETECTOR_POST_MM] = value[DETECTOR_Q] - 16.0 * precursor;
  value[DETECTOR_POST_PRECURSOR] = value[DETECTOR_POST_MM] - 8192.0 * d;
  value[DETECTOR_GARDNER] = 0.0;
}

/* The loop closes, that is tracks, from the symbol after the close_count-th in
   a row whose mse is below close_mse, counted from m_c. The mse is the twin's
   own, in the form of the specification on the twin's slicer error, and a
   close_mse below 0 stands for GATE_THR, 0 for a loop closed from m_c. */
static void timing_judge(const struct hek_model *m, const struct hek_twin *t, long long n) {
  double limit = timing.close_mse;
  double e = t->err_ring[ring(n)];
  if (limit < 0.0) limit = (double)hek_field(m->data_gate, HEK_DATA_GATE_THR_MASK, HEK_DATA_GATE_THR_SHIFT);
  if (e > 1023.0) e = 1023.0;
  if (e < -1024.0) e = -1024.0;
  if (n == t->eq_first) timing.mse = 1048575.0;
  timing.mse += (e * e - timing.mse) / 64.0;
  if (timing.close_mse == 0.0) {
    timing.closed = 1;
  } else if (!timing.closed && m->role == 1) {
    timing.good_run = timing.mse < limit ? timing.good_run + 1 : 0;
    if (timing.good_run >= timing.close_count) {
      timing.closed = 1;
      timing.closed_at = n + 1;
    }
  }
}

/* Loop filter on u of a symbol age symbols after m_c: 1 when a step later
   falls due, -1 for one earlier, else 0. While the loop acquires (not closed),
   the proportional shift is kp_open, and the integrator runs only with
   integ_open. */
static int timing_loop(long long age, long long u, int kp, int ki, long long threshold) {
  if (timing.loop_on < 0) u = -u;
  if (timing.exact) {
    /* no truncation anywhere, and a KP_SHIFT above KI_SHIFT counts as equal to it */
    int kp_now = !timing.closed && timing.kp_open >= 0 ? timing.kp_open : kp;
    long long proportional = kp_now <= ki ? u * (1LL << (ki - kp_now)) : u;
    if ((timing.closed || timing.integ_open) && age >= timing.integ_hold) {
      timing.integ = saturate(timing.integ + u, timing.integ_bits);
    }
    if (timing.closed || timing.open_prop) {
      timing.pacc = saturate(timing.pacc + proportional + timing.integ, timing.pacc_bits);
    }
  } else if (!timing.closed) {
    if (timing.open_prop) {
      timing.pacc = saturate(timing.pacc + shift_down(u, timing.kp_open >= 0 ? timing.kp_open : kp),
                             timing.pacc_bits);
    }
  } else if (age < timing.integ_hold) {
    timing.pacc = saturate(timing.pacc + shift_down(u, kp), timing.pacc_bits);
  } else if (timing.integ_raw) {
    timing.integ = saturate(timing.integ + u, timing.integ_bits);
    timing.pacc = saturate(timing.pacc + shift_down(u, kp) + shift_down(timing.integ, ki), timing.pacc_bits);
  } else {
    timing.integ = saturate(timing.integ + shift_down(u, ki), timing.integ_bits);
    timing.pacc = saturate(timing.pacc + shift_down(u, kp) + timing.integ, timing.pacc_bits);
  }
  if (timing.pacc >= threshold) {
    timing.pacc -= threshold;
    return 1;
  }
  if (timing.pacc <= -threshold) {
    timing.pacc += threshold;
    return -1;
  }
  return 0;
}

/* Mueller-Muller detector and second-order loop, one symbol */
static void timing_pair_done(struct hek_model *m, void *user, long long n, int tag) {
  struct hek_twin *t = user;
  int kp = (int)hek_field(m->timing, HEK_TIMING_KP_SHIFT_MASK, HEK_TIMING_KP_SHIFT_SHIFT);
  int ki = (int)hek_field(m->timing, HEK_TIMING_KI_SHIFT_MASK, HEK_TIMING_KI_SHIFT_SHIFT);
  double now[DETECTOR_COUNT];
  long long threshold = 1LL << timing.step_bits;
  if (timing.exact) threshold = 1LL << (timing.step_bits + (int)hek_field(m->timing, HEK_TIMING_KI_SHIFT_MASK, HEK_TIMING_KI_SHIFT_SHIFT));
  long long u;
  int d_now;
  int step;
  int k;
  on_pair_done(m, user, n, tag);
  if (!hek_m_eq_phase(tag) || !t->eq_active || t->eq_last != n || n < t->eq_first) return;
  detector_inputs(t, m, n, now);
  d_now = t->d_ring[ring(n)];
  if (n == t->eq_first) {
    timing.d_before = 0;
    for (k = 0; k < DETECTOR_COUNT; k++) timing.before[k] = 0.0;
  }
  for (k = 0; k < DETECTOR_COUNT; k++) {
    if (k == DETECTOR_GARDNER) {
      /* Gardner on the equalizer input: the phase-1 sample against the
         phase-0 samples either side, in r units * 2^-4 */
      double previous = twin_r(t, n - 1, 0);
      double middle = twin_r(t, n - 1, 1);
      double next = twin_r(t, n, 0);
      if (timing.gardner_variant == 1) {
        previous = twin_r(t, n - 1, 1);
        middle = twin_r(t, n, 0);
        next = twin_r(t, n, 1);
      }
      if (timing.gardner_sign) {
        double difference = previous - next;
        timing.last_u[k] = 16.0 * (difference > 0.0 ? middle : (difference < 0.0 ? -middle : 0.0));
      } else if (timing.gardner_in_shift > 0) {
        double scale = ldexp(1.0, -timing.gardner_in_shift);
        timing.last_u[k] = floor(floor(middle) * scale) * floor((floor(previous) - floor(next)) * scale);
      } else {
        timing.last_u[k] = floor(middle * (previous - next) / 16.0);
      }
    } else if (k == DETECTOR_PRECURSOR || k == DETECTOR_POST_PRECURSOR) {
      timing.last_u[k] = -d_now * timing.before[k];
    } else {
      timing.last_u[k] = timing.d_before * now[k] - d_now * timing.before[k];
    }
    timing.stat_sum[k] += timing.last_u[k];
    timing.before[k] = now[k];
  }
  if (timing.target_shift > 0) {
    double target = ldexp(8192.0, -timing.target_shift);
    timing.last_u[DETECTOR_POST_PRECURSOR] += target * abs(d_now);
    timing.last_u[DETECTOR_POST_MM] += target * abs(timing.d_before);
  }
  timing.stat_count++;
  timing.d_before = d_now;

  if (timing_active(m) && n - t->eq_first >= timing.hold_symbols) {
    u = llround(timing.last_u[timing.detector]) + timing.offset;
    step = timing_loop(n - t->eq_first, u, kp, ki, threshold);
    if (step != 0) timing_due(n, step);
  }
  timing_judge(m, t, n);
}

static void timing_converge_start(struct hek_model *m, void *user) {
  on_converge_start(m, user);
  timing.closed = 0;
  timing.good_run = 0;
  timing.closed_at = -1;
  timing.integ = 0;
  timing.pacc = 0;
}

void hek_twin_timing_config(int loop_on, int symmetric_pairs, long long hold_symbols) {
  struct hek_twin *t = the_twin();
  timing.loop_on = loop_on;
  timing.symmetric_pairs = symmetric_pairs;
  timing.hold_symbols = hold_symbols;
  timing.integ = 0;
  timing.pacc = 0;
  memset(timing.due, 0, sizeof(timing.due));
  timing.later = 0;
  timing.earlier = 0;
  t->schedule.hooks.slot_start = timing_slot_start;
  t->schedule.hooks.pair_done = timing_pair_done;
  t->schedule.hooks.converge_start = timing_converge_start;
}

void hek_twin_timing_option(const char *key, double value) {
  if (strcmp(key, "detector") == 0) {
    timing.detector = (int)value;
  } else if (strcmp(key, "integ_bits") == 0) {
    timing.integ_bits = (int)value;
  } else if (strcmp(key, "pacc_bits") == 0) {
    timing.pacc_bits = (int)value;
  } else if (strcmp(key, "step_bits") == 0) {
    timing.step_bits = (int)value;
  } else if (strcmp(key, "pinned") == 0) {
    slave_ffe.fixed_mask = (long long)value;
  } else if (strcmp(key, "pre_value") == 0) {
    slave_ffe.precursor = value;
  } else if (strcmp(key, "integ_hold") == 0) {
    timing.integ_hold = (long long)value;
  } else if (strcmp(key, "integ_raw") == 0) {
    timing.integ_raw = (int)value;
  } else if (strcmp(key, "gardner_variant") == 0) {
    timing.gardner_variant = (int)value;
  } else if (strcmp(key, "gardner_sign") == 0) {
    timing.gardner_sign = (int)value;
  } else if (strcmp(key, "gardner_in_shift") == 0) {
    timing.gardner_in_shift = (int)value;
  } else if (strcmp(key, "offset") == 0) {
    timing.offset = (long long)value;
  } else if (strcmp(key, "exact") == 0) {
    timing.exact = (int)value;
  } else if (strcmp(key, "target_shift") == 0) {
    timing.target_shift = (int)value;
  } else if (strcmp(key, "close_mse") == 0) {
    timing.close_mse = value;
  } else if (strcmp(key, "close_count") == 0) {
    timing.close_count = (long long)value;
  } else if (strcmp(key, "open_prop") == 0) {
    timing.open_prop = (int)value;
  } else if (strcmp(key, "integ_open") == 0) {
    timing.integ_open = (int)value;
  } else if (strcmp(key, "kp_open") == 0) {
    timing.kp_open = (int)value;
  } else if (strcmp(key, "pinned_closed") == 0) {
    timing.pinned_closed = (unsigned)value;
  } else if (strcmp(key, "step_slots") == 0) {
    timing.step_slots = (int)value;
  } else if (strcmp(key, "ffe_extra_shift") == 0) {
    timing.ffe_extra_shift = (int)value;
  } else if (strcmp(key, "reload_at") == 0) {
    slave_reload.at = (long long)value;
  } else if (strcmp(key, "reload_count") == 0) {
    slave_reload.count = (int)value;
  } else if (strcmp(key, "reload_test") == 0) {
    slave_reload.test = (int)value;
  } else if (strcmp(key, "reload_gears") == 0) {
    slave_reload.gears = (int)value;
  } else if (strcmp(key, "reload_dfe") == 0) {
    slave_reload.dfe = (int)value;
  } else if (strcmp(key, "reload_limit") == 0) {
    slave_reload.limit = value;
  } else {
    fprintf(stderr, "hek_twin: unknown timing option %s\n", key);
    abort();
  }
  if (timing.step_slots < 1 || timing.step_slots >= HEK_STEP_RING) {
    fprintf(stderr, "hek_twin: step_slots %d out of range\n", timing.step_slots);
    abort();
  }
  if (timing.detector < 0 || timing.detector >= DETECTOR_COUNT) {
    fprintf(stderr, "hek_twin: detector %d out of range\n", timing.detector);
    abort();
  }
}

/* A due step goes out in slot cycle 2 of its slot, whatever the phase by then. */
void hek_twin_cycle_step(int adc_strobe, int adc_data, int pcs_symbol, int *pi_step, int *pi_dir) {
  struct hek_twin *t = the_twin();
  long long slot = t->schedule.slot;
  int step_cycle = t->schedule.slot_running && t->schedule.slot_cycle == 2;
  int i = (int)(slot & (HEK_STEP_RING - 1));
  hek_m_cycle(&t->schedule, adc_strobe, adc_data, pcs_symbol);
  *pi_step = 0;
  *pi_dir = 0;
  if (step_cycle && timing.due[i] != 0 && timing.due_slot[i] == slot) {
    *pi_step = 1;
    *pi_dir = timing.due[i] < 0;
    if (timing.due[i] > 0) {
      timing.later++;
    } else {
      timing.earlier++;
    }
    timing.due[i] = 0;
  }
}

void hek_twin_timing_state(double *integ, double *pacc, long long *later, long long *earlier) {
  if (integ != NULL) *integ = (double)timing.integ;
  if (pacc != NULL) *pacc = (double)timing.pacc;
  if (later != NULL) *later = timing.later;
  if (earlier != NULL) *earlier = timing.earlier;
}

long long hek_twin_detector_means(double mean[4], int restart) {
  return hek_twin_detector_means_all(mean, 4, restart);
}

long long hek_twin_timing_closed_at(void) { return timing.closed_at; }

long long hek_twin_reload_at(void) { return slave_reload.last; }

double hek_twin_reload_mse(void) { return slave_reload.checked_mse; }

long long hek_twin_detector_means_all(double *mean, int count, int restart) {
  long long symbols = timing.stat_count;
  int k;
  for (k = 0; k < count && k < DETECTOR_COUNT; k++) mean[k] = symbols > 0 ? timing.stat_sum[k] / (double)symbols : 0.0;
  if (restart) {
    for (k = 0; k < DETECTOR_COUNT; k++) timing.stat_sum[k] = 0.0;
    timing.stat_count = 0;
  }
  return symbols;
}
