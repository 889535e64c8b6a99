/* Reference model of Helike-EC: public calls, streams, slot timing and strobe checks. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hek_model_int.h"

#define HEK_INSTANCES 2

static struct hek_model models[HEK_INSTANCES];
static int model_ready[HEK_INSTANCES];
static int selected;

/* streams */
void hek_m_push(struct hek_model *m, int stream, long long index, long long a, long long b,
                long long c) {
  struct hek_queue *q;
  struct hek_item *item;
  if (stream < 0 || stream >= HEK_S_COUNT || !m->stream_on[stream]) return;
  q = &m->queue[stream];
  if (q->count == q->capacity) {
    size_t capacity = q->capacity ? 2 * q->capacity : 256;
    struct hek_item *items = malloc(capacity * sizeof(*items));
    size_t i;
    if (items == NULL) {
      fprintf(stderr, "hek_model: out of memory for stream %d\n", stream);
      abort();
    }
    for (i = 0; i < q->count; i++) items[i] = q->items[(q->head + i) % q->capacity];
    free(q->items);
    q->items = items;
    q->head = 0;
    q->capacity = capacity;
  }
  item = &q->items[(q->head + q->count) % q->capacity];
  item->index = index;
  item->a = a;
  item->b = b;
  item->c = c;
  q->count++;
}

static int queue_pop(struct hek_queue *q, struct hek_item *item) {
  if (q->count == 0) return 0;
  *item = q->items[q->head];
  q->head = (q->head + 1) % q->capacity;
  q->count--;
  return 1;
}

void hek_m_event(struct hek_model *m, int bit) {
  m->events |= 1u << bit;
  hek_m_push(m, HEK_S_EVENT, m->cycle, bit, 0, 0);
}

/* gear of a pair or symbol counted from the first CONVERGE slot */
int hek_m_gear_shift(uint32_t gears, long long age) {
  long long end0 = 1LL << ((gears >> 4) & 15);
  long long end1 = end0 + (1LL << ((gears >> 12) & 15));
  if (age < end0) return (int)(gears & 15);
  if (age < end1) return (int)((gears >> 8) & 15);
  return (int)((gears >> 16) & 15);
}

int hek_m_x(const struct hek_model *m, long long slot) {
  if (slot < 0) return 0;
  return m->x[slot & (HEK_X_RING - 1)];
}

int hek_m_filter_phase(int phase) {
  return phase == PH_LOAD || phase == PH_HOLD || phase == PH_CONVERGE || phase == PH_DATA;
}

int hek_m_eq_phase(int phase) { return phase == PH_CONVERGE || phase == PH_DATA; }

static int checked_phase(int phase) { return phase != PH_IDLE && phase != PH_FAIL; }

void hek_m_init(struct hek_model *m) {
  int on[HEK_S_COUNT];
  struct hek_queue queue[HEK_S_COUNT];
  struct hek_hooks hooks = m->hooks;
  int s;
  /* The block clears its EC and DFE bank words after reset. The FFE words,
     delay lines and TX history are not reset, and we clear them here, which is
     one legal start value. */
  for (s = 0; s < HEK_S_COUNT; s++) {
    on[s] = m->stream_on[s];
    queue[s] = m->queue[s];
    queue[s].head = 0;
    queue[s].count = 0;
  }
  memset(m, 0, sizeof(*m));
  for (s = 0; s < HEK_S_COUNT; s++) {
    m->stream_on[s] = on[s];
    m->queue[s] = queue[s];
  }
  m->hooks = hooks;
  hek_m_regs_reset(m);
  m->lms_ctrl = m->ctrl;
  m->lms_ec_gear = m->ec_gear;
  m->lms_resid = m->resid;
  m->phase = PH_IDLE;
  m->cause = CAUSE_NONE;
  m->lfsr = 0xACE1u;
  m->latency = 1;
  m->pn_attempt_seed = 0x7FFFu;
  m->attempt = -1;
  m->loaded_slot = -1;
  m->converge_slot = -1;
  m->gate_start = -1;
  m->lms_res_pair = -1;
  m->tdr_best_k = -1;
  m->eq_last = -1;
  m->mse = HEK_MSE_MAX;
  m->tdr_unsure_until = -1;
  m->coef_write_cycle = -1;
  hek_m_timing_reset(m);
  hek_m_snapshot(m);
}

/* strobes, samples and pairs */
static void strobe_checks(struct hek_model *m, int p) {
  int violation = 0;
  if (!checked_phase(m->phase)) return;
  if (m->gap_armed) {
    long long gap = m->cycle - m->last_strobe;
    if (gap < 4 || gap > 6) violation = 1;
  }
  m->gap_armed = 1;
  m->last_strobe = m->cycle;
  if (p == 1) {
    if (m->pair_armed) {
      long long gap = m->cycle - m->last_pair;
      if (gap < 9 || gap > 11) violation = 1;
    }
    m->pair_armed = 1;
    m->last_pair = m->cycle;
  }
  if (violation) {
    m->violation = 1;
    hek_m_event(m, IRQ_STROBE_ERR);
  }
}

static void strobe(struct hek_model *m, int data) {
  int p = m->strobe_phase;
  int y = (int)hek_sat(data, 12);
  int early = m->slot_running && m->slot_cycle < 8;
  strobe_checks(m, p);
  m->strobe_phase = 1 - p;
  if (m->hooks.sample) m->hooks.sample(m, m->hooks.user, p, y, m->phase);

  /* The phase-0 residual of a filter slot or the load-pass slot waits for the
     pass, which a cut slot never finishes, so the sample is held until slot
     cycle 8 or the cut. */
  if (p == 0 && (m->filter_slot || m->seed_slot) && early) {
    m->held = 1;
    m->held_y = y;
    m->est_used[0] = m->est[0];
    return;
  }
  if (p == 1 && early) hek_m_cut(m);
  if (m->held) {
    m->held = 0;
    hek_m_sample(m, 0, m->held_y);
  }
  hek_m_sample(m, p, y);
  if (p == 1) m->pair_closed = 1;
}

void hek_m_cycle(struct hek_model *m, int adc_strobe, int adc_data, int pcs_symbol) {
  m->events = 0;
  m->pair_closed = 0;

  /* fixed events of the slot */
  if (m->slot_running) hek_m_slot_events(m, pcs_symbol);
  hek_m_step_request(m);

  if (adc_strobe) strobe(m, adc_data);

  /* strobe loss */
  if (checked_phase(m->phase) && !adc_strobe) {
    m->quiet_run++;
  } else {
    m->quiet_run = 0;
  }
  if (!checked_phase(m->phase)) {
    m->gap_armed = 0;
    m->pair_armed = 0;
    m->violation = 0;
  }

  hek_m_coef_cycle(m);

  /* edge to the next cycle: phase machine first, then the writes of this cycle */
  if (m->pair_closed) {
    hek_m_slot_end_dsp(m);
    m->slot++;
    m->slot_cycle = 0;
    m->slot_start_cycle = m->cycle + 1;
    m->slot_running = 1;
    hek_m_slot_transition(m);
  } else {
    if (m->slot_running && m->slot_cycle < 15) m->slot_cycle++;
    hek_m_midslot(m);
  }

  /* settings of this cycle, for an EC update cycle in the next */
  m->lms_ctrl = m->ctrl;
  m->lms_ec_gear = m->ec_gear;
  m->lms_resid = m->resid;

  /* a HEK_BACKOFF write loads the LFSR a cycle after it completes */
  if (m->seed_load) {
    m->lfsr = m->seed_value;
    m->seed_load = 0;
  }
  hek_m_apply_writes(m);

  /* The FFE and DFE update of a new slot reads its freeze bits and gears in
     that slot, so it follows the writes of the strobe cycle before it. */
  if (m->pair_closed) hek_m_eq_update(m);
  m->cycle++;
  hek_m_snapshot(m);
}

/* public calls, each on the selected instance */
static struct hek_model *the_model(void) {
  struct hek_model *m = &models[selected];
  if (!model_ready[selected]) {
    int s;
    memset(m, 0, sizeof(*m));
    for (s = 0; s < HEK_S_COUNT; s++) m->stream_on[s] = 1;
    hek_m_init(m);
    model_ready[selected] = 1;
  }
  return m;
}

void hek_model_select(int instance) {
  if (instance < 0 || instance >= HEK_INSTANCES) {
    fprintf(stderr, "hek_model_select: no instance %d\n", instance);
    abort();
  }
  selected = instance;
}

void hek_model_reset(void) {
  struct hek_model *m = the_model();
  hek_m_init(m);
}

void hek_model_cycle(int adc_strobe, int adc_data, int pcs_symbol) {
  hek_m_cycle(the_model(), adc_strobe, adc_data, pcs_symbol);
}

void hek_m_write(struct hek_model *m, int addr, uint32_t data) {
  if (m->write_count < (int)(sizeof(m->writes) / sizeof(m->writes[0]))) {
    m->writes[m->write_count].addr = addr & 0xFC;
    m->writes[m->write_count].data = data;
    m->write_count++;
  }
}

void hek_model_apb_write(int addr, unsigned data) { hek_m_write(the_model(), addr, data); }

int hek_model_apb_read(int addr, unsigned *data, unsigned *mask) {
  uint32_t value = 0;
  uint32_t known = 0;
  int ok = hek_m_read(the_model(), addr & 0xFC, &value, &known);
  if (data != NULL) *data = value;
  if (mask != NULL) *mask = known;
  return ok;
}

int hek_model_pop(int stream, long long *index, long long *a, long long *b, long long *c) {
  struct hek_model *m = the_model();
  struct hek_item item;
  if (stream < 0 || stream >= HEK_S_COUNT) return 0;
  if (!queue_pop(&m->queue[stream], &item)) return 0;
  if (index != NULL) *index = item.index;
  if (a != NULL) *a = item.a;
  if (b != NULL) *b = item.b;
  if (c != NULL) *c = item.c;
  return 1;
}

void hek_model_stream_enable(int stream, int on) {
  struct hek_model *m = the_model();
  if (stream < 0 || stream >= HEK_S_COUNT) return;
  m->stream_on[stream] = on != 0;
  if (!on) m->queue[stream].count = 0;
}

long long hek_model_slot(void) { return the_model()->slot; }
int hek_model_phase(void) { return the_model()->phase; }
long long hek_model_loaded_slot(void) { return the_model()->loaded_slot; }
int hek_model_mse(void) { return the_model()->mse; }
long long hek_model_cycle_count(void) { return the_model()->cycle; }
int hek_model_dc(void) { return the_model()->dc; }
int hek_model_agc(void) { return the_model()->agc_code; }
int hek_model_cause(void) { return the_model()->cause; }
int hek_model_retries_left(void) { return the_model()->retries_left; }
int hek_model_irq_status(void) { return (int)the_model()->irq_status; }
int hek_model_tdr(void) { return (int)the_model()->tdr; }
int hek_model_ec_defined(void) { return !the_model()->words_undefined; }
int hek_model_gate_expired(void) { return the_model()->gate_expired; }
long long hek_model_gate_start(void) { return the_model()->gate_start; }
long long hek_model_timing_integ(void) { return the_model()->timing_integ; }
long long hek_model_timing_pacc(void) { return the_model()->timing_pacc; }
int hek_model_timing_tracking(void) { return the_model()->timing_tracking; }
int hek_model_tail_gain(int p) { return p == 0 || p == 1 ? the_model()->tail_k[p] : 0; }
int hek_model_tail_unit(void) { return the_model()->tail_u; }
int hek_model_tail_state(int p) { return p == 0 || p == 1 ? the_model()->tail_t[p] : 0; }

int hek_model_irq(void) {
  struct hek_model *m = the_model();
  return (m->irq_status & m->irq_enable & HEK_IRQ_ALL_MASK) != 0;
}

/* coefficient bits 27 to 8 of EC tap k */
int hek_model_tap(int k) {
  if (k < 0 || k >= HEK_TAPS) return 0;
  return (int)hek_asr(the_model()->word[k], 8);
}

int hek_model_ffe_tap(int i) {
  if (i < 0 || i >= HEK_FFE_TAPS) return 0;
  return the_model()->ffe[i];
}

/* i is the readback INDEX, so i = 0 returns b[1] */
int hek_model_dfe_tap(int i) {
  if (i < 0 || i >= HEK_DFE_TAPS) return 0;
  return the_model()->dfe[i + 1];
}

/* The model's ERLE is that of the echo canceller alone: the estimate est/256
   against the true echo. The DC loop is left out, because the truth carries
   no offset. */
void hek_model_truth(double echo) {
  struct hek_model *m = the_model();
  double error = echo - m->est_used[1 - m->strobe_phase] / 256.0;
  m->erle_echo += echo * echo;
  m->erle_error += error * error;
  m->erle_samples++;
}

void hek_model_erle_start(void) {
  struct hek_model *m = the_model();
  m->erle_echo = 0.0;
  m->erle_error = 0.0;
  m->erle_samples = 0;
}

double hek_model_erle_db(void) {
  struct hek_model *m = the_model();
  if (m->erle_samples == 0 || m->erle_error <= 0.0) return m->erle_samples ? 300.0 : 0.0;
  return 10.0 * log10(m->erle_echo / m->erle_error);
}
