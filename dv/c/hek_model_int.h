/* Internal state of the Helike-EC reference model, shared by its source files. */
#ifndef HEK_MODEL_INT_H
#define HEK_MODEL_INT_H

#include <stddef.h>
#include <stdint.h>

#include "../../sw/hek_regs.h"
#include "hek_model.h"

/* phases and causes */
enum {
  PH_IDLE = 0,
  PH_QUIET = 1,
  PH_PROBE = 2,
  PH_CORRELATE = 3,
  PH_LOAD = 4,
  PH_CONVERGE = 5,
  PH_DATA = 6,
  PH_BACKOFF = 7,
  PH_FAIL = 8,
  PH_HOLD = 9
};

/* slave QUIET states */
enum { SQ_SEEK_QUIET = 0, SQ_SEEK_LOUD = 1, SQ_RUN = 2, SQ_ARMED = 3 };

enum {
  CAUSE_NONE = 0,
  CAUSE_BUSY = 1,
  CAUSE_RESIDUAL = 2,
  CAUSE_CLIP = 3,
  CAUSE_TIMEOUT = 4,
  CAUSE_STROBE_LOSS = 5,
  CAUSE_SPACING = 6,
  CAUSE_LINK_LOSS = 7
};

enum {
  IRQ_LINK_UP = 0,
  IRQ_LINK_DOWN = 1,
  IRQ_ATTEMPT_FAILED = 2,
  IRQ_FAILED = 3,
  IRQ_TDR_DONE = 4,
  IRQ_TX_CODE = 5,
  IRQ_STROBE_ERR = 6,
  IRQ_COEF_READY = 7
};

/* sizes and schedule */
#define HEK_TAPS 192
#define HEK_SPAN 96
#define HEK_LANES 24
#define HEK_DEPTH 8
#define HEK_FFE_TAPS 16
#define HEK_DFE_TAPS 48
#define HEK_LEAD_IN 96
#define HEK_PERIOD 32767
#define HEK_CORR_FIRST 97
#define HEK_SUM_PASS 32865
#define HEK_LOAD_PASS 32866
#define HEK_TDR_FIRST 32867
#define HEK_FILTER_FIRST 32891
#define HEK_BLOCK_PAIRS 64
#define HEK_RESID_BLOCKS 16
#define HEK_ACT_WINDOW 256
#define HEK_LOSS_CYCLES 32
#define HEK_CMD_WAIT 12
#define HEK_X_RING 512
#define HEK_EQ_RING 128
#define HEK_NUM_REGS 30
#define HEK_HISTORY 64
#define HEK_COEF_LOG 4096
#define HEK_EQ_HOLD 1024
#define HEK_EQ_HOLD_MASTER 8192
/* the master's FFE and DFE gears count from m_c + 7168 */
#define HEK_GEAR_OFFSET_MASTER (HEK_EQ_HOLD_MASTER - HEK_EQ_HOLD)
#define HEK_STEP_RING 4
/* first symbol of the timing loop, counted from m_c */
#define HEK_TIMING_FIRST 256
/* symbols in a row with mse below GATE_THR before the loop tracks */
#define HEK_TIMING_ACQUIRE 1024
/* cycles from a pair's phase-1 strobe to the start of the slot of its step, at least */
#define HEK_TIMING_STEP_CYCLES 18
#define HEK_TIMING_WAIT 4
#define HEK_ARM_BLOCKS 512
#define HEK_MEASURE_PAIRS 256
/* a slave's reload: the symbol whose z takes the new taps, and the end of its new hold, from m_c */
#define HEK_RELOAD_AT 4096
#define HEK_RELOAD_HOLD (HEK_RELOAD_AT + HEK_EQ_HOLD)
/* the reload's mse is the one after symbol m_c + 4092 */
#define HEK_RELOAD_MSE (HEK_RELOAD_AT - 4)
/* f[FFE_MAIN - 2] of a slave at m_c, -3/32 in Q1.18 */
#define HEK_FFE_PRECURSOR (-3 * (1 << 13))

/* echo tail: first slot of the warm unit state, its warm-up symbols, first estimate state */
#define HEK_TAIL_WARM 96
#define HEK_TAIL_WARM_SYMBOLS 512
#define HEK_TAIL_GAIN_SLOT 32867
#define HEK_TAIL_STATE_FIRST 32870
/* k_p: width and fraction bits (Q7.18), and the largest LMS shift */
#define HEK_TAIL_K_BITS 26
#define HEK_TAIL_K_FRACTION 18
#define HEK_TAIL_SHIFT_MAX 18

/* largest MSE */
#define HEK_MSE_MAX ((1 << 20) - 1)

struct hek_item {
  long long index;
  long long a;
  long long b;
  long long c;
};

struct hek_queue {
  struct hek_item *items;
  size_t head;
  size_t count;
  size_t capacity;
};

struct hek_model;

/* Observer calls, used by the double-precision twin to follow the schedule. */
struct hek_hooks {
  void *user;
  void (*slot_start)(struct hek_model *m, void *user);
  void (*sample)(struct hek_model *m, void *user, int p, int y, int tag);
  void (*pair_done)(struct hek_model *m, void *user, long long n, int tag);
  void (*lms_cycle)(struct hek_model *m, void *user, int w, int shift);
  void (*load_pass)(struct hek_model *m, void *user);
  void (*converge_start)(struct hek_model *m, void *user);
  void (*quiet_entry)(struct hek_model *m, void *user);
  void (*tail_lms)(struct hek_model *m, void *user);
};

struct hek_write {
  int addr;
  uint32_t data;
};

struct hek_coef_update {
  long long cycle;
  int bank;
  int index;
  int32_t before;
};

struct hek_block {
  int valid;
  long long pair;
  long long epoch;
  int number;
  long long value;
};

struct hek_eq_pending {
  int valid;
  long long symbol;
  int sign;
  int data_pair;
};

/* a symbol as the timing loop takes it at its phase-1 strobe */
struct hek_timing_symbol {
  long long symbol;
  long long strobe;
  int32_t q;
  int d;
  uint32_t timing;
  int slave;
  int frozen;
};

/* a loop step that waits for its slot */
struct hek_timing_step {
  long long strobe;
  int dir;
};

struct hek_model {
  /* configuration registers, as written */
  uint32_t ctrl;
  uint32_t train;
  uint32_t irq_enable;
  uint32_t tdr_start;
  uint32_t quiet;
  uint32_t resid;
  uint32_t clip;
  uint32_t converge;
  uint32_t mse_thr;
  uint32_t backoff;
  uint32_t ec_gear;
  uint32_t ffe_gear;
  uint32_t dfe_gear;
  uint32_t timing;
  uint32_t agc;
  uint32_t pn_seed;
  uint32_t coef_sel;
  uint32_t dc_cfg;
  uint32_t peer;
  uint32_t data_gate;
  uint32_t tail;

  /* status registers */
  uint32_t irq_status;
  uint32_t tdr;
  uint32_t events;

  /* EC_FREEZE, the EC gears and CHECK_SHIFT as they were in the cycle before,
     which is when the EC takes them for an update cycle */
  uint32_t lms_ctrl;
  uint32_t lms_ec_gear;
  uint32_t lms_resid;

  /* writes completed in this cycle, applied at its end */
  struct hek_write writes[8];
  int write_count;

  /* time and slots */
  long long cycle;
  long long slot;
  int slot_running;
  int slot_cycle;
  long long slot_start_cycle;
  int pair_closed;
  int strobe_phase;

  /* strobe checks */
  int gap_armed;
  long long last_strobe;
  int pair_armed;
  long long last_pair;
  int quiet_run;
  int violation;

  /* phase machine */
  int phase;
  int cause;
  int retries_left;
  int retries_known;
  int command;
  long long command_cycle;
  long long phase_slots;
  uint32_t lfsr;
  int seed_load;
  uint32_t seed_value;
  long long backoff_draw;
  long long backoff_units;
  long long backoff_unit_slots;
  int quiet_fresh;
  int latency;
  int role;
  uint32_t pn_attempt_seed;
  int attempt_active;
  long long probe_slot;
  long long attempt;
  uint32_t pn;
  int quiet_count;
  int slave_state;
  int run_count;
  int peer_count;
  int measuring;
  long long measure_slot;
  long long energy_epoch;
  long long converge_slot;
  int converged_once;
  int data_due;
  int data_due_expired;
  int loss_due;

  /* manual step: the write, the request waiting for a slot start, the step armed in a slot */
  int step_command;
  int step_command_dir;
  int step_request;
  int step_request_dir;
  int step_armed;
  int step_armed_dir;

  /* timing loop */
  int64_t timing_integ;
  int64_t timing_pacc;
  int timing_tracking;
  long long timing_below;
  struct hek_timing_symbol timing_ring[HEK_EQ_RING];
  struct hek_timing_step timing_wait[HEK_TIMING_WAIT];
  int timing_waiting;
  long long timing_armed_slot;
  int timing_armed_dir;

  /* transmit */
  int x[HEK_X_RING];

  /* front end */
  int32_t dc;
  int64_t dc_acc; /* Q11.20, dc is its upper 20 bits */
  int agc_code;
  long long agc_sum;
  int agc_pairs;
  int agc_block;
  long long energy_sum;
  int energy_pairs;
  int energy_block;
  struct hek_block block;
  int32_t res[2];
  int32_t est_used[2];
  int held;
  int held_y;
  int cut;
  int y_pair[2];
  int tag_pair[2];

  /* echo canceller */
  int32_t word[HEK_TAPS];
  int head;
  int filter_slot;
  int filter_previous;
  int32_t est[2];
  int64_t sum_y[2];
  int clip_count;
  int64_t corr_q[2];
  int64_t corr_c[2];
  int32_t dc_seed;
  int seed_slot;
  int32_t dc_kept;
  int64_t dc_acc_kept;
  int sums_ready;
  long long loaded_slot;
  int tdr_best_k;
  int32_t tdr_best;
  int tdr_pending;
  int words_undefined;
  long long lms_res_pair;
  int32_t lms_res[2];
  int lms_tag;

  /* echo tail */
  int tail_pole;
  int tail_on;
  int32_t tail_u;
  int32_t tail_u_previous;
  int64_t tail_sum[2];
  int32_t tail_k[2];
  int32_t tail_k_next[2];
  int32_t tail_t[2];
  int32_t tail_w[2];
  int32_t tail_w_next[2];
  int tail_state_valid;
  int tail_update_due;
  int tail_undefined;

  /* equalizer */
  int eq_active;
  int32_t ffe[HEK_FFE_TAPS];
  int32_t dfe[HEK_DFE_TAPS + 1];
  int32_t r_ring[HEK_EQ_RING][2];
  int d_ring[HEK_EQ_RING];
  int32_t err_ring[HEK_EQ_RING];
  int data_ring[HEK_EQ_RING];
  int32_t mse_ring[HEK_EQ_RING];
  int window_ring[HEK_EQ_RING]; /* nonzero decisions of the window that ends there, else -1 */
  long long eq_first;
  long long eq_last;
  long long dfe_done;
  int32_t mse;
  int mse_known;
  int activity;
  int window_done;
  int window_active;
  long long hold;
  int gate_waiting;
  long long gate_start;
  long long gate_ends;
  int gate_expired;
  unsigned char gate_ring[HEK_EQ_RING];
  int main_tap;
  int64_t phase_sum[2];
  /* FFE and DFE updates: the hold and the origin of the gear ages, from m_c */
  long long update_hold;
  long long gear_start;
  /* slave reload: the mse test passed, and the FFE reloaded */
  int reload_mse;
  int reloaded;

  /* coefficient readback */
  int coef_pending;
  long long coef_write_cycle;
  int coef_bank;
  int coef_index;
  int coef_slots;
  int coef_late;
  int coef_undefined;
  int coef_valid;
  int32_t coef_data;
  uint32_t coef_unsure;
  int coef_ready_unsure;
  struct hek_coef_update coef_log[HEK_COEF_LOG];
  long long coef_log_count;

  /* register read history and masks */
  uint32_t history[HEK_HISTORY][HEK_NUM_REGS];
  long long history_cycle;
  long long tdr_unsure_until;

  /* ERLE against the true echo */
  double erle_echo;
  double erle_error;
  long long erle_samples;

  /* streams */
  int stream_on[HEK_S_COUNT];
  struct hek_queue queue[HEK_S_COUNT];

  struct hek_hooks hooks;
};

/* saturation and shifts */
static inline int64_t hek_sat(int64_t value, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

static inline int64_t hek_asr(int64_t value, int shift) {
  /* floor division by 2^shift, independent of the compiler's >> on negatives */
  if (shift <= 0) return value;
  if (shift >= 63) return value < 0 ? -1 : 0;
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static inline int hek_sgn(int64_t value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

static inline uint32_t hek_field(uint32_t word, uint32_t mask, int shift) {
  return (word & mask) >> shift;
}

/* model parts */
void hek_m_init(struct hek_model *m);
void hek_m_cycle(struct hek_model *m, int adc_strobe, int adc_data, int pcs_symbol);
void hek_m_write(struct hek_model *m, int addr, uint32_t data);
void hek_m_push(struct hek_model *m, int stream, long long index, long long a, long long b,
                long long c);
void hek_m_event(struct hek_model *m, int bit);
int hek_m_gear_shift(uint32_t gears, long long age);
int hek_m_x(const struct hek_model *m, long long slot);
int hek_m_filter_phase(int phase);
int hek_m_eq_phase(int phase);

/* phase machine and transmit (hek_model_phase.c) */
void hek_m_slot_transition(struct hek_model *m);
void hek_m_midslot(struct hek_model *m);
void hek_m_slot_events(struct hek_model *m, int pcs_symbol);
void hek_m_step_request(struct hek_model *m);
void hek_m_enter(struct hek_model *m, int phase, int at_slot_start);
void hek_m_converge_symbol(struct hek_model *m, long long n, int good, int window_end, int32_t mse);
void hek_m_eq_judge(struct hek_model *m, long long n);
void hek_m_eq_update(struct hek_model *m);

/* front end and echo canceller (hek_model_front.c) */
void hek_m_sample(struct hek_model *m, int p, int y);
void hek_m_slot_dsp(struct hek_model *m);
void hek_m_slot_end_dsp(struct hek_model *m);
void hek_m_lms_cycle(struct hek_model *m);
void hek_m_energy_restart(struct hek_model *m);
void hek_m_cut(struct hek_model *m);

/* equalizer (hek_model_eq.c) */
void hek_m_eq_start(struct hek_model *m);
void hek_m_eq_symbol(struct hek_model *m, long long n, int tag);
void hek_m_eq_slot(struct hek_model *m);
void hek_m_eq_leave(struct hek_model *m);
int32_t hek_m_eq_r(const struct hek_model *m, long long n, int p);

/* timing loop (hek_model_timing.c) */
void hek_m_timing_reset(struct hek_model *m);
void hek_m_timing_start(struct hek_model *m);
void hek_m_timing_pair(struct hek_model *m, long long n, int32_t q, int d);
void hek_m_timing_judge(struct hek_model *m, long long n, int32_t mse, uint32_t gate_thr);
void hek_m_timing_symbol(struct hek_model *m, long long n);
void hek_m_timing_slot(struct hek_model *m, long long slot, long long start_cycle);
int hek_m_timing_take(struct hek_model *m, long long slot, int *dir);

/* echo tail (hek_model_tail.c) */
struct hek_tail_pole {
  int a;
  int b;
  int norm;
};
extern const struct hek_tail_pole hek_tail_poles[16];
int64_t hek_m_tail_decay(int64_t z, int pole);
int32_t hek_m_tail_unit_next(int32_t u, int x, int pole);
int32_t hek_m_tail_unit_warm(uint32_t pn_seed, int pole);
int32_t hek_m_tail_v(int32_t u);
int64_t hek_m_tail_product_sum(int64_t sum, int y, int32_t u, int first);
int32_t hek_m_tail_gain(int64_t sum, int64_t c, int pole);
int32_t hek_m_tail_state_first(int32_t k, int32_t u);
int32_t hek_m_tail_state_next(int32_t w, int x, int32_t k, int pole);
int hek_m_tail_shift(int step);
uint32_t hek_m_tail_gain_read(int32_t k0, int32_t k1);
void hek_m_tail_lms_step(int32_t k, int32_t t, int32_t u_previous, int32_t u, int32_t res, int step,
                         int32_t *k_next, int32_t *w);
void hek_m_tail_period_end(uint32_t pn_seed, int symbols[HEK_TAIL_WARM_SYMBOLS]);
void hek_m_tail_quiet_entry(struct hek_model *m);
void hek_m_tail_slot(struct hek_model *m);
void hek_m_tail_sample(struct hek_model *m, int p, int y);
void hek_m_tail_slot_end(struct hek_model *m);
void hek_m_tail_lms(struct hek_model *m);
void hek_m_tail_cut(struct hek_model *m);

/* registers (hek_model_regs.c) */
void hek_m_regs_reset(struct hek_model *m);
void hek_m_apply_writes(struct hek_model *m);
int hek_m_read(struct hek_model *m, int addr, uint32_t *data, uint32_t *mask);
void hek_m_snapshot(struct hek_model *m);
void hek_m_coef_log(struct hek_model *m, int bank, int index, int32_t before);
void hek_m_coef_cycle(struct hek_model *m);
void hek_m_coef_converge(struct hek_model *m);

#endif
