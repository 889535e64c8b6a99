/* Reference model of Helike-EC: front end, energy blocks and the echo canceller. */
#include "hek_model_int.h"

void hek_m_energy_restart(struct hek_model *m) {
  m->energy_sum = 0;
  m->energy_pairs = 0;
  m->energy_block = 0;
  m->energy_epoch++;
  m->block.valid = 0;
}

static int32_t agc_r(const struct hek_model *m, int32_t res) {
  int mantissa = m->agc_code & 7;
  int shift = (m->agc_code >> 3) & 7;
  int64_t product = (int64_t)res * (8 + mantissa) * ((int64_t)1 << shift);
  return (int32_t)hek_sat(hek_asr(product, 11), 12);
}

static void agc_block_end(struct hek_model *m) {
  uint32_t blocks = hek_field(m->agc, HEK_AGC_BLOCKS_MASK, HEK_AGC_BLOCKS_SHIFT);
  int64_t target = hek_field(m->agc, HEK_AGC_TARGET_MASK, HEK_AGC_TARGET_SHIFT);
  if ((uint32_t)m->agc_block < blocks) {
    int64_t mean = hek_asr(m->agc_sum, 7);
    if (mean > target + hek_asr(target, 3)) {
      if (m->agc_code > 0) m->agc_code--;
    } else if (mean < target - hek_asr(target, 3)) {
      if (m->agc_code < 63) m->agc_code++;
    }
  }
  if (m->agc_block < 1000000) m->agc_block++;
  m->agc_sum = 0;
  m->agc_pairs = 0;
}

/* correlation of one raw sample over the lag span */
static void correlate(struct hek_model *m, int p, int y, int clip) {
  long long a = m->attempt;
  long long n = m->slot;
  int latency = m->latency;
  int first = a == latency + HEK_CORR_FIRST;
  int j;
  if (a < latency + HEK_CORR_FIRST || a > latency + HEK_LEAD_IN + HEK_PERIOD) return;
  for (j = 0; j < HEK_SPAN; j++) {
    int k = 2 * j + p;
    int64_t product = (int64_t)y * hek_m_x(m, n - 1 - latency - j);
    if (first) {
      m->word[k] = (int32_t)product;
    } else {
      m->word[k] = (int32_t)hek_sat((int64_t)m->word[k] + product, 28);
    }
  }
  if (first) {
    m->sum_y[p] = y;
    m->words_undefined = 0;
    if (p == 0) m->clip_count = 0;
  } else {
    m->sum_y[p] = hek_sat(m->sum_y[p] + y, 27);
  }
  if (clip && m->clip_count < 0xFFFF) m->clip_count++;
}

void hek_m_sample(struct hek_model *m, int p, int y) {
  int tag = m->phase;
  long long n = m->slot;
  int clip = y == -2048 || y == 2047;
  int32_t est = m->filter_slot && !m->cut ? m->est[p] : 0;
  int32_t res = (int32_t)hek_sat(256 * (int64_t)y - m->dc - est, 22);
  int64_t e;

  m->est_used[p] = est;
  m->res[p] = res;
  m->y_pair[p] = y;
  m->tag_pair[p] = tag;
  hek_m_push(m, HEK_S_RESID, n, p, res, est);

  /* DC loop */
  if (tag == PH_QUIET) {
    m->dc_acc = hek_sat(m->dc_acc + hek_asr((int64_t)res * 4096, 6), 32);
    m->dc = (int32_t)hek_asr(m->dc_acc, 12);
  } else if (hek_m_eq_phase(tag)) {
    int shift = (int)hek_field(m->dc_cfg, HEK_DC_CFG_DC_SHIFT_MASK, HEK_DC_CFG_DC_SHIFT_SHIFT);
    m->dc_acc = hek_sat(m->dc_acc + hek_asr((int64_t)res * 4096, shift + 8), 32);
    m->dc = (int32_t)hek_asr(m->dc_acc, 12);
  }

  /* energy */
  e = hek_sat(hek_asr(res, 8), 12);
  m->energy_sum += e * e;

  if (m->attempt_active) {
    correlate(m, p, y, clip);
    hek_m_tail_sample(m, p, y);
  }

  /* AGC and equalizer input */
  if (hek_m_eq_phase(tag)) {
    int32_t r = agc_r(m, res);
    m->r_ring[n & (HEK_EQ_RING - 1)][p] = r;
    m->agc_sum += r < 0 ? -(int64_t)r : r;
    hek_m_push(m, HEK_S_EQIN, n, p, r, 0);
  }

  if (p == 1) {
    m->energy_pairs++;
    if (m->energy_pairs == HEK_BLOCK_PAIRS) {
      m->block.valid = 1;
      m->block.pair = n;
      m->block.epoch = m->energy_epoch;
      m->block.number = m->energy_block++;
      m->block.value = hek_asr(m->energy_sum, 7);
      m->energy_sum = 0;
      m->energy_pairs = 0;
    }
    m->lms_res[0] = m->res[0];
    m->lms_res[1] = m->res[1];
    m->lms_res_pair = n;
    m->lms_tag = tag;
    if (hek_m_eq_phase(tag)) {
      hek_m_eq_symbol(m, n, tag);
      m->agc_pairs++;
      if (m->agc_pairs == HEK_BLOCK_PAIRS) agc_block_end(m);
    }
    if (m->hooks.pair_done) m->hooks.pair_done(m, m->hooks.user, n, tag);
  }
}

/* sum pass: per-phase sums of the correlation and the DC correction */
static void sum_pass(struct hek_model *m) {
  int p;
  int64_t q[2];
  for (p = 0; p < 2; p++) {
    int64_t t = 0;
    int64_t d;
    int j;
    for (j = 0; j < HEK_SPAN; j++) t += hek_asr(m->word[2 * j + p], 8);
    d = 32672 * m->sum_y[p] - 256 * t;
    q[p] = hek_asr(d * 32865 + ((int64_t)1 << 29), 30);
    m->corr_q[p] = q[p];
    m->corr_c[p] = m->sum_y[p] - q[p];
  }
  m->dc_seed = (int32_t)hek_sat(hek_asr(q[0] + q[1] + 128, 8), 20);
  m->sums_ready = 1;
}

static void tdr_lane(struct hek_model *m, int lane) {
  int start = (int)(m->tdr_start & 0xFFu);
  int u;
  if (lane == 0) m->tdr_best_k = -1;
  for (u = 0; u < HEK_DEPTH; u++) {
    int w = (m->head + u) & (HEK_DEPTH - 1);
    int k = HEK_DEPTH * lane + w;
    int32_t value = (int32_t)hek_asr(m->word[k], 8);
    int32_t mag = value < 0 ? -value : value;
    int32_t best = m->tdr_best < 0 ? -m->tdr_best : m->tdr_best;
    if (k < start) continue;
    if (m->tdr_best_k < 0 || mag > best || (mag == best && k < m->tdr_best_k)) {
      m->tdr_best_k = k;
      m->tdr_best = value;
    }
  }
  /* The result is published when the last lane's slot closes uncut. The
     read mask covers that slot from its start. */
  if (lane == HEK_LANES - 1) {
    m->tdr_pending = 1;
    m->tdr_unsure_until = m->cycle + 1 + 32;
  }
}

static void tdr_publish(struct hek_model *m) {
  if (m->tdr_best_k < 0) {
    m->tdr = 0xFFu;
  } else {
    m->tdr = (uint32_t)m->tdr_best_k | (((uint32_t)m->tdr_best & 0xFFFFFu) << 12);
  }
  m->tdr_pending = 0;
  hek_m_event(m, IRQ_TDR_DONE);
}

/* A slot cut short by an extra strobe: no estimate for its pair and no update
   cycles. A cut correlation, sum or load pass leaves the words undefined, a cut
   load pass leaves dc as it was, and a cut TDR slot ends the scan without a
   result. */
void hek_m_cut(struct hek_model *m) {
  long long a = m->attempt;
  int latency = m->latency;
  hek_m_tail_cut(m);
  m->cut = 1;
  m->tdr_pending = 0;
  if (m->attempt_active && a >= latency + HEK_CORR_FIRST + 1 && a <= latency + HEK_LOAD_PASS) {
    m->words_undefined = 1;
  }
  if (m->seed_slot) {
    m->dc = m->dc_kept;
    m->dc_acc = m->dc_acc_kept;
    m->seed_slot = 0;
  }
}

/* echo canceller work at the start of a slot */
void hek_m_slot_dsp(struct hek_model *m) {
  long long a = m->attempt;
  long long s = m->slot;
  int latency = m->latency;
  int settle = (int)hek_field(m->resid, HEK_RESID_SETTLE_EXP_MASK, HEK_RESID_SETTLE_EXP_SHIFT);

  m->seed_slot = 0;
  m->cut = 0;
  m->tdr_pending = 0;
  hek_m_tail_slot(m);
  m->filter_previous = m->filter_slot;
  m->filter_slot = m->attempt_active && a >= latency + HEK_FILTER_FIRST && hek_m_filter_phase(m->phase);
  if (m->filter_slot) {
    int p;
    for (p = 0; p < 2; p++) {
      int64_t sum = 0;
      int j;
      for (j = 0; j < HEK_SPAN; j++) {
        sum += hek_asr(m->word[2 * j + p], 8) * hek_m_x(m, s - 1 - latency - j);
      }
      m->est[p] = (int32_t)(sum + hek_asr(m->tail_t[p], 8));
    }
  } else {
    m->est[0] = 0;
    m->est[1] = 0;
  }

  if (m->phase != PH_LOAD || !m->attempt_active) return;
  if (a == latency + HEK_SUM_PASS) sum_pass(m);
  /* dc_seed applies from the residuals of the load-pass slot's own pair. The
     old value is kept until the pair closes, because a cut takes it back. */
  if (a == latency + HEK_LOAD_PASS && m->sums_ready) {
    m->seed_slot = 1;
    m->dc_kept = m->dc;
    m->dc_acc_kept = m->dc_acc;
    m->dc = m->dc_seed;
    m->dc_acc = (int64_t)m->dc_seed * 4096;
  }
  if (a >= latency + HEK_TDR_FIRST && a < latency + HEK_FILTER_FIRST) {
    tdr_lane(m, (int)(a - latency - HEK_TDR_FIRST));
  }
  if (!m->measuring && a >= latency + HEK_FILTER_FIRST + (1LL << settle)) {
    m->measuring = 1;
    m->measure_slot = s;
    hek_m_energy_restart(m);
  }
}

/* load pass, at the end of its slot */
void hek_m_slot_end_dsp(struct hek_model *m) {
  int k;
  hek_m_tail_slot_end(m);
  if (m->tdr_pending && !m->cut) tdr_publish(m);
  if (m->cut) return;
  if (m->phase != PH_LOAD || !m->attempt_active || !m->sums_ready) return;
  if (m->attempt != m->latency + HEK_LOAD_PASS) return;
  for (k = 0; k < HEK_TAPS; k++) {
    m->word[k] = (int32_t)hek_sat(2 * ((int64_t)m->word[k] + m->corr_c[k & 1]), 28);
  }
  m->loaded_slot = m->attempt;
  m->sums_ready = 0;
  if (m->hooks.load_pass) m->hooks.load_pass(m, m->hooks.user);
}

/* one EC update cycle, at slot cycle 8 or 9, with the settings of the cycle before */
void hek_m_lms_cycle(struct hek_model *m) {
  long long s = m->slot;
  int latency = m->latency;
  int w = m->head;
  int shift;
  int64_t g[2];
  int lane;
  if (!m->filter_slot || !m->filter_previous) return;
  /* A frozen update cycle still rotates the banks, with the words held. A HOLD
     pair has no step, so the first CONVERGE slot after HOLD holds them too. */
  if ((m->lms_ctrl & HEK_CTRL_EC_FREEZE_MASK) || m->phase == PH_HOLD ||
      (m->lms_res_pair == s - 1 && m->lms_tag == PH_HOLD)) {
    m->head = (w + 1) & (HEK_DEPTH - 1);
    return;
  }
  if (m->lms_res_pair != s - 1) return;
  if (m->lms_tag == PH_LOAD) {
    shift = (int)hek_field(m->lms_resid, HEK_RESID_CHECK_SHIFT_MASK, HEK_RESID_CHECK_SHIFT_SHIFT);
  } else {
    shift = hek_m_gear_shift(m->lms_ec_gear, (s - 1) - m->converge_slot) + 8;
  }
  g[0] = hek_sat(hek_asr((int64_t)m->lms_res[0] * 256, shift), 28);
  g[1] = hek_sat(hek_asr((int64_t)m->lms_res[1] * 256, shift), 28);
  for (lane = 0; lane < HEK_LANES; lane++) {
    int k = HEK_DEPTH * lane + w;
    int j = k >> 1;
    int x = hek_m_x(m, s - 2 - latency - j);
    m->word[k] = (int32_t)hek_sat((int64_t)m->word[k] + x * g[k & 1], 28);
  }
  if (m->hooks.lms_cycle) m->hooks.lms_cycle(m, m->hooks.user, w, shift);
  m->head = (w + 1) & (HEK_DEPTH - 1);
}
