/* Stand-alone checks of the reference model against properties of the specification. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../../sw/hek_regs.h"
#include "../hek_model.h"
#include "../hek_model_int.h"
#include "../hek_twin.h"

#define MAX_SLOTS (1 << 18)
#define TAPS 192
#define PEER_ADDR 0x68u
#define GATE_ADDR 0x6Cu

static int failures;
static int checks;

#define CHECK(cond, ...)                 \
  do {                                   \
    checks++;                            \
    if (!(cond)) {                       \
      failures++;                        \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);               \
      printf("\n");                      \
    }                                    \
  } while (0)

/* stimulus */
static long long cycle;
static long long next_strobe;
static long long strobes;
static int strobes_on;
static int next_pair_delta;
static int latency;
static double echo[TAPS];
static double offset;
static double noise;
static int far_on;
#define FAR_WINDOWS 4
static long long far_window[FAR_WINDOWS][2];
static int far_windows;
static double far_amplitude;
static int far_symbol;
static int far_previous;
static int far_next;
static int far_sent[MAX_SLOTS];
static long long far_count;
static int got[MAX_SLOTS];
static long long got_count;
static unsigned long long rng_state;
static int pcs_symbol;
static long long extra_strobe;
static int last_data;

/* observed */
static int dac[MAX_SLOTS];
static int slot_phase[MAX_SLOTS];
static long long last_slot;
/* first cycle of each slot */
static long long slot_begin[MAX_SLOTS];
static long long phase_start[16];
static long long tx_requests;
static long long steps;
static long long step_slot;
static long long events[8];
static long long strobe_err_slot;
static long long decisions;

/* queued FFE, EQIN and slicer items for the equalizer check */
#define KEEP 64
static long long eqin_index[KEEP];
static long long eqin_phase[KEEP];
static long long eqin_value[KEEP];
static long long resid_value[KEEP];
static int eqin_count;
static long long ffe_index[KEEP];
static long long ffe_value[KEEP];
static long long slicer_q[KEEP];
static long long slicer_d[KEEP];
static long long slicer_err[KEEP];
static int ffe_count;
static int slicer_count;
static int keep_eq;

/* every equalizer input and phase step, for the timing loop check */
#define STEP_KEEP 16384
static int eq_r[MAX_SLOTS][2];
static int eq_seen[MAX_SLOTS];
static int z_of[MAX_SLOTS];
static int q_of[MAX_SLOTS];
static int d_of[MAX_SLOTS];
static int err_of[MAX_SLOTS];
static int y_of[MAX_SLOTS][2];
static int res_of[MAX_SLOTS][2];
static int est_of[MAX_SLOTS][2];
/* samples in the model's own pairing, which an extra strobe shifts */
static int fed_y[MAX_SLOTS][2];
static long long fed;
static long long step_at[STEP_KEEP];
static int step_dir[STEP_KEEP];
static long long step_count;
static double far_precursor;
/* pair with a pulse of twice the amplitude on phase 0, and the next one with a pulse on phase 1 */
static long long far_pulse_pair;

static double uniform(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (double)(rng_state >> 11) / 9007199254740992.0;
}

static int x_of(long long slot) {
  if (slot < 0 || slot >= MAX_SLOTS) return 0;
  return dac[slot];
}

static double true_echo;
/* a one-pole echo beyond the span: gain per phase at lag 96, pole per symbol */
static double tail_echo[2];
static double tail_echo_pole;

/* the far end sends in pairs [first, last) of its windows, or always without one */
static void far_window_add(long long first, long long last) {
  if (far_windows < FAR_WINDOWS) {
    far_window[far_windows][0] = first;
    far_window[far_windows][1] = last;
    far_windows++;
  }
}

/* a slave's line carries the precursor that its fixed tap cancels */
static int far_line(int role) { return role == 1 ? 3 : 2; }

static int far_mode(long long n) {
  int w;
  if (far_windows == 0) return far_on;
  for (w = 0; w < far_windows; w++) {
    if (n >= far_window[w][0] && n < far_window[w][1]) return far_on;
  }
  return 0;
}

static int sample_value(long long n, int p) {
  double value = offset;
  int far = far_mode(n);
  int j;
  true_echo = 0.0;
  for (j = 0; j < TAPS / 2; j++) true_echo += echo[2 * j + p] * x_of(n - 1 - latency - j);
  if (tail_echo[p] != 0.0) {
    double weight = tail_echo[p];
    long long m;
    for (m = n - 97 - latency; m >= 0 && fabs(weight) > 1e-6; m--) {
      true_echo += weight * x_of(m);
      weight *= tail_echo_pole;
    }
  }
  value += true_echo;
  if (noise > 0.0) value += noise * (2.0 * uniform() - 1.0);
  if (far == 1) value += far_amplitude * (double)((int)(uniform() * 3.0) - 1);
  /* Like mode 2 with a first precursor at phase 1, so the far end runs one symbol
     ahead. A slave's fixed tap of -3/32 cancels a precursor of 3/32, and any other
     value biases the Mueller-Mueller detector. */
  if (far == 3) {
    if (p == 0) {
      far_previous = far_symbol;
      far_symbol = far_next;
      far_next = (int)(uniform() * 3.0) - 1;
      if (far_count < MAX_SLOTS) far_sent[far_count++] = far_symbol;
      value += far_amplitude * 0.5 * (far_symbol + far_previous);
    } else {
      value += far_amplitude * (far_symbol + far_precursor * far_next);
    }
  }
  /* the same symbol on both phases */
  if (far == 4) {
    if (p == 0) {
      far_symbol = (int)(uniform() * 3.0) - 1;
      if (far_count < MAX_SLOTS) far_sent[far_count++] = far_symbol;
    }
    value += far_amplitude * far_symbol;
    if (n == far_pulse_pair && p == 0) value += 2.0 * far_amplitude;
    if (n == far_pulse_pair + 1 && p == 1) value += far_amplitude;
  }
  if (far == 2) {
    if (p == 0) {
      far_previous = far_symbol;
      far_symbol = (int)(uniform() * 3.0) - 1;
      if (far_count < MAX_SLOTS) far_sent[far_count++] = far_symbol;
      value += far_amplitude * 0.5 * (far_symbol + far_previous);
    } else {
      value += far_amplitude * far_symbol;
    }
  }
  value = floor(value + 0.5);
  if (value > 2047) value = 2047;
  if (value < -2048) value = -2048;
  return (int)value;
}

static void drain(void) {
  long long index;
  long long a;
  long long b;
  long long c;
  while (hek_model_pop(HEK_S_DAC, &index, &a, &b, &c)) {
    if (index >= 0 && index < MAX_SLOTS) dac[index] = (int)a;
  }
  while (hek_model_pop(HEK_S_PHASE, &index, &a, &b, &c)) {
    if (index >= 0 && index < MAX_SLOTS) {
      slot_phase[index] = (int)a;
      slot_begin[index] = cycle + 1;
      if (index == 0 || slot_phase[index - 1] != a || last_slot != index - 1) {
        phase_start[a] = index;
      }
      last_slot = index;
    }
  }
  while (hek_model_pop(HEK_S_TXREQ, &index, &a, &b, &c)) tx_requests++;
  while (hek_model_pop(HEK_S_STEP, &index, &a, &b, &c)) {
    steps++;
    step_slot = index;
    if (step_count < STEP_KEEP) {
      step_at[step_count] = index;
      step_dir[step_count] = (int)a;
    }
    step_count++;
  }
  while (hek_model_pop(HEK_S_EVENT, &index, &a, &b, &c)) {
    if (a >= 0 && a < 8) events[a]++;
    /* the violating strobe closes its slot, so this is the next slot */
    if (a == 6) strobe_err_slot = last_slot;
  }
  while (hek_model_pop(HEK_S_DECISION, &index, &a, &b, &c)) {
    if (got_count < MAX_SLOTS) got[got_count++] = (int)b;
    decisions++;
  }
  while (hek_model_pop(HEK_S_RESID, &index, &a, &b, &c)) {
    if (index >= 0 && index < MAX_SLOTS && (a == 0 || a == 1)) {
      res_of[index][a] = (int)b;
      est_of[index][a] = (int)c;
    }
    if (keep_eq && eqin_count < KEEP) resid_value[eqin_count] = b;
  }
  while (hek_model_pop(HEK_S_EQIN, &index, &a, &b, &c)) {
    if (index >= 0 && index < MAX_SLOTS && (a == 0 || a == 1)) {
      eq_r[index][a] = (int)b;
      eq_seen[index] |= 1 << a;
    }
    if (keep_eq && eqin_count < KEEP) {
      eqin_index[eqin_count] = index;
      eqin_phase[eqin_count] = a;
      eqin_value[eqin_count] = b;
      eqin_count++;
    }
  }
  while (hek_model_pop(HEK_S_FFE, &index, &a, &b, &c)) {
    if (index >= 0 && index < MAX_SLOTS) z_of[index] = (int)b;
    if (keep_eq && ffe_count < KEEP) {
      ffe_index[ffe_count] = index;
      ffe_value[ffe_count] = b;
      ffe_count++;
    }
  }
  while (hek_model_pop(HEK_S_SLICER, &index, &a, &b, &c)) {
    if (index >= 0 && index < MAX_SLOTS) {
      q_of[index] = (int)a;
      d_of[index] = (int)b;
      err_of[index] = (int)c;
    }
    if (keep_eq && slicer_count < KEEP) {
      slicer_q[slicer_count] = a;
      slicer_d[slicer_count] = b;
      slicer_err[slicer_count] = c;
      slicer_count++;
    }
  }
}

static void run_cycle(void) {
  int strobe = strobes_on && cycle == next_strobe;
  int extra = strobes_on && !strobe && cycle == extra_strobe;
  int data = 0;
  if (extra) data = last_data;
  if (strobe) {
    int p = (int)(strobes & 1);
    long long n = strobes >> 1;
    data = sample_value(n, p);
    if (n < MAX_SLOTS) y_of[n][p] = data;
    strobes++;
    if (p == 0) {
      next_strobe = cycle + 5 + next_pair_delta;
      next_pair_delta = 0;
    } else {
      next_strobe = cycle + 5;
    }
    last_data = data;
  }
  if (strobe || extra) {
    if ((fed >> 1) < MAX_SLOTS) fed_y[fed >> 1][fed & 1] = data;
    fed++;
  }
  hek_model_cycle(strobe || extra, data, pcs_symbol);
  hek_twin_cycle(strobe || extra, data, pcs_symbol);
  if (strobe) {
    hek_model_truth(true_echo);
    hek_twin_truth(true_echo);
  }
  drain();
  cycle++;
}

static void run(long long n) {
  while (n-- > 0) run_cycle();
}

static void write_reg(unsigned addr, unsigned data) {
  hek_model_apb_write((int)addr, data);
  hek_twin_apb_write((int)addr, data);
  run_cycle();
}

static unsigned read_reg(unsigned addr, unsigned *mask, int *ok) {
  unsigned value = 0;
  unsigned known = 0;
  int good = hek_model_apb_read((int)addr, &value, &known);
  if (mask != NULL) *mask = known;
  if (ok != NULL) *ok = good;
  return value;
}

static void start_over(void) {
  hek_model_reset();
  hek_twin_reset();
  cycle = 0;
  strobes = 0;
  next_strobe = 3;
  extra_strobe = -1;
  last_data = 0;
  fed = 0;
  strobes_on = 1;
  next_pair_delta = 0;
  latency = 1;
  offset = 0.0;
  noise = 0.0;
  far_on = 0;
  far_windows = 0;
  far_amplitude = 300.0;
  pcs_symbol = 1;
  last_slot = -1;
  tx_requests = 0;
  steps = 0;
  decisions = 0;
  far_count = 0;
  got_count = 0;
  far_symbol = 0;
  far_previous = 0;
  far_next = 0;
  memset(dac, 0, sizeof(dac));
  memset(slot_phase, 0, sizeof(slot_phase));
  memset(phase_start, -1, sizeof(phase_start));
  memset(slot_begin, -1, sizeof(slot_begin));
  memset(events, 0, sizeof(events));
  memset(echo, 0, sizeof(echo));
  tail_echo[0] = 0.0;
  tail_echo[1] = 0.0;
  tail_echo_pole = 0.0;
  memset(eq_r, 0, sizeof(eq_r));
  memset(eq_seen, 0, sizeof(eq_seen));
  memset(z_of, 0, sizeof(z_of));
  memset(d_of, 0, sizeof(d_of));
  memset(err_of, 0, sizeof(err_of));
  memset(q_of, 0, sizeof(q_of));
  memset(y_of, 0, sizeof(y_of));
  memset(res_of, 0, sizeof(res_of));
  memset(est_of, 0, sizeof(est_of));
  step_count = 0;
  far_precursor = 3.0 / 32.0;
  far_pulse_pair = -10;
  rng_state = 0x9E3779B97F4A7C15ull;
  keep_eq = 0;
  eqin_count = 0;
  ffe_count = 0;
  slicer_count = 0;
}

static void run_until_phase(int phase, long long limit) {
  while (hek_model_phase() != phase && limit-- > 0) run_cycle();
}

static void run_to_slot(long long slot) {
  while (last_slot < slot && cycle < 40000000) run_cycle();
}

/* run to slot cycle k of the next slot, so that a write_reg() completes there */
static void to_slot_cycle(int k) {
  long long slot = last_slot;
  while (last_slot == slot) run_cycle();
  run(k);
}

/* A slave probes only after a master's probe and silence, so the far end
   stands in for one: a quiet block, 512 loud blocks, then nothing. */
static void stand_in_probe(void) {
  long long q0;
  run_until_phase(1, 1000);
  q0 = phase_start[1];
  far_on = 1;
  far_windows = 0;
  far_window_add(q0 + 128, q0 + 128 + 512 * 64);
  run_until_phase(2, 40000 * 12);
  CHECK(hek_model_phase() == 2, "slave: no PROBE after the stand-in probe");
  far_on = 0;
  far_windows = 0;
}

/* These tests pass the residual check with the far end on and RESID_THR at its
   top, which HOLD also uses for its loud blocks, so a master gets the reset
   value back once in HOLD. */
static void hold_threshold(void) {
  run_until_phase(9, 400000);
  write_reg(HEK_RESID, 0x00700040u);
}

/* register map after reset */
static void test_reset_values(void) {
  static const struct {
    unsigned addr;
    unsigned value;
  } table[] = {
      {0x00, 0x48454B01u}, {0x04, 0x00003100u}, {0x08, 0x00000030u}, {0x10, 0},
      {0x14, 0},           {0x18, 0x000000FFu}, {0x1C, 8},           {0x20, 0x40080010u},
      {0x24, 0x007A0040u}, {0x28, 16},          {0x2C, 0x00400A30u}, {0x30, 0x40001000u},
      {0x34, 0x4004ACE1u}, {0x38, 0x000DCCABu}, {0x3C, 0x0006C4A2u}, {0x40, 0x0006C4A2u},
      {0x44, 0x00000D03u}, {0x48, 0},           {0x4C, 0x01F44010u}, {0x50, 0},
      {0x58, 0x0089u},
      {0x5C, 0},           {0x64, 14},          {PEER_ADDR, 0x00204224u}, {GATE_ADDR, 0x008001B7u},
      {0x70, 0x00012105u}, {0x74, 0},
  };
  size_t i;
  unsigned mask;
  int ok;
  unsigned value;
  start_over();
  run(3);
  for (i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    value = read_reg(table[i].addr, &mask, &ok);
    CHECK(ok && mask == 0xFFFFFFFFu && value == table[i].value,
          "reset value of 0x%02x: 0x%08x mask 0x%08x, spec 0x%08x", table[i].addr, value, mask,
          table[i].value);
  }
  value = read_reg(0x0C, &mask, &ok);
  CHECK(ok && (value & mask) == 0 && (mask | 0x30u) == 0xFFFFFFFFu,
        "STATUS after reset 0x%08x mask 0x%08x", value, mask);
  value = read_reg(0x60, &mask, &ok);
  CHECK(ok && (mask & 0x80000000u) && !(value & 0x80000000u), "COEF_DATA VALID after reset");
  /* an FFE word before the first CONVERGE slot has no defined value */
  write_reg(HEK_COEF_SEL, 0x103u);
  run(25);
  value = read_reg(0x60, &mask, &ok);
  CHECK(ok && (value & 0x80000000u) && mask == 0xFFF00000u,
        "FFE readback before CONVERGE: 0x%08x mask 0x%08x", value, mask);
  value = read_reg(0xFC, &mask, &ok);
  CHECK(!ok, "read of 0xFC must fail");

  /* unused bits ignore writes, write-only fields read 0 */
  write_reg(HEK_CTRL, 0xFFFFFFFFu);
  value = read_reg(HEK_CTRL, &mask, &ok);
  CHECK(value == 0x0000F71Fu, "CTRL after all ones 0x%08x", value);
  write_reg(HEK_STEP, 3);
  value = read_reg(HEK_STEP, &mask, &ok);
  CHECK(ok && value == 0, "STEP reads 0x%08x", value);
  write_reg(PEER_ADDR, 0xFFFFFFFFu);
  value = read_reg(PEER_ADDR, &mask, &ok);
  CHECK(ok && value == 0x00FFF3FFu, "PEER after all ones 0x%08x", value);
  write_reg(GATE_ADDR, 0xFFFFFFFFu);
  value = read_reg(GATE_ADDR, &mask, &ok);
  CHECK(ok && value == 0x00FFFFFFu, "DATA_GATE after all ones 0x%08x", value);
  write_reg(0x70, 0xFFFFFFFFu);
  value = read_reg(0x70, &mask, &ok);
  CHECK(ok && value == 0x0001F10Fu, "TAIL after all ones 0x%08x", value);
  {
    /* TAIL_STEP 16 (bit 16 alone), 18, 19 and 31 read back as written */
    static const unsigned steps[4] = {16, 18, 19, 31};
    for (i = 0; i < 4; i++) {
      unsigned written = (steps[i] << 12) | 0x105u;
      write_reg(0x70, written);
      value = read_reg(0x70, &mask, &ok);
      CHECK(ok && mask == 0xFFFFFFFFu && value == written, "TAIL_STEP %u: HEK_TAIL reads 0x%08x after 0x%08x",
            steps[i], value, written);
    }
  }
  value = read_reg(0x78, &mask, &ok);
  CHECK(!ok, "read of 0x78 must fail");
}

/* an independent PN15 generator, Fibonacci form of x^15 + x^14 + 1 */
static int pn_reference(unsigned *state) {
  unsigned s = *state;
  unsigned bit = ((s >> 14) ^ (s >> 13)) & 1u;
  if (s == 0) bit = 1;
  *state = ((s << 1) | bit) & 0x7FFFu;
  return bit ? 1 : -1;
}

/* startup with a noise-free echo on the tap grid */
static void test_startup(int conv_latency) {
  long long w;
  long long q0;
  long long p0;
  long long sum = 0;
  long long m;
  unsigned state = HEK_PN_SEED_RESET;
  int k;
  int bad = 0;
  double worst = 0.0;
  int lag = -1;
  int best = 0;
  unsigned tdr;
  unsigned mask;
  int ok;

  start_over();
  latency = conv_latency;
  offset = 2.3;
  for (k = 0; k < TAPS; k++) echo[k] = 0.0;
  echo[0] = 310.25;
  echo[1] = -150.5;
  echo[2] = 80.0;
  echo[3] = 41.75;
  for (k = 4; k < 40; k++) echo[k] = 30.0 * exp(-0.15 * k) * (k % 2 ? -1.0 : 1.0);
  echo[150] = -23.5;
  echo[188] = 12.0;

  run(50);
  if (conv_latency != 1) write_reg(HEK_CTRL, 0x2000u | ((unsigned)conv_latency << 8));
  w = cycle;
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (3u << 4));
  run_until_phase(1, 100);
  /* QUIET at the first slot start at least two cycles after the write */
  q0 = last_slot;
  CHECK(hek_model_phase() == 1, "no QUIET after START");
  CHECK(cycle >= w + 2 && cycle <= w + 12, "QUIET %lld cycles after the write", cycle - w);

  run_until_phase(2, 20000);
  p0 = phase_start[2];
  CHECK(p0 - q0 == 513, "QUIET lasted %lld slots, 8 blocks of 64 pairs give 513", p0 - q0);

  run_until_phase(3, 2000);
  CHECK(phase_start[3] - p0 == 96, "PROBE lasted %lld slots", phase_start[3] - p0);
  run_until_phase(4, 400000);
  CHECK(phase_start[4] - p0 == 96 + 32767, "LOAD began at attempt slot %lld",
        phase_start[4] - p0);

  /* PN15: the lead-in repeats at the end of the period, which sums to +1 */
  for (m = 0; m < 96 + 32767; m++) {
    int expected = pn_reference(&state);
    if (x_of(p0 + m) != expected) bad++;
    if (m >= 96) sum += x_of(p0 + m);
  }
  CHECK(bad == 0, "%d PN symbols differ from the reference generator", bad);
  CHECK(sum == 1, "a PN15 period sums to %lld", sum);
  bad = 0;
  for (m = 0; m < 96; m++) {
    if (x_of(p0 + m) != x_of(p0 + m + 32767)) bad++;
  }
  CHECK(bad == 0, "%d lead-in symbols differ from the period's end", bad);

  /* load */
  while (hek_model_loaded_slot() < 0 && cycle < 3000000) run_cycle();
  CHECK(hek_model_loaded_slot() == conv_latency + 32866, "loaded at attempt slot %lld",
        hek_model_loaded_slot());
  bad = 0;
  for (k = 0; k < TAPS; k++) {
    double tap = hek_model_tap(k) / 256.0;
    double error = fabs(tap - echo[k]);
    if (error > worst) worst = error;
    if (error > 1.0) bad++;
  }
  CHECK(bad == 0, "latency %d: %d taps off by more than 1 LSB", conv_latency, bad);
  printf("latency %d: worst loaded tap error %.4f LSB, dc %.4f LSB (offset %.2f)\n",
         conv_latency, worst, hek_model_dc() / 256.0, offset);
  CHECK(fabs(hek_model_dc() / 256.0 - offset) < 0.02, "dc seed %.4f LSB",
        hek_model_dc() / 256.0);
  /* TDR: largest magnitude from tap 8 on, lowest index on a tie, on the loaded taps */
  for (k = 8; k < TAPS; k++) {
    int value = hek_model_tap(k);
    if (lag < 0 || abs(value) > abs(best)) {
      lag = k;
      best = value;
    }
  }
  bad = 0;
  for (k = 0; k < TAPS; k++) {
    if (fabs(hek_twin_tap(k) - echo[k]) > 0.02) bad++;
  }
  CHECK(bad == 0, "%d twin taps off by more than 0.02 LSB", bad);
  CHECK(hek_twin_phase() == hek_model_phase() && hek_twin_slot() == hek_model_slot(),
        "twin schedule differs from the model");

  /* ERLE over the first 256 filter pairs */
  while (last_slot < phase_start[2] + conv_latency + 32891) run_cycle();
  hek_model_erle_start();
  hek_twin_measure_start();
  while (last_slot < phase_start[2] + conv_latency + 32891 + 256) run_cycle();
  printf("latency %d: initial ERLE %.2f dB, twin %.2f dB\n", conv_latency, hek_model_erle_db(),
         hek_twin_erle_db());
  CHECK(hek_model_erle_db() >= 45.0, "initial ERLE %.2f dB", hek_model_erle_db());
  CHECK(hek_twin_erle_db() >= hek_model_erle_db(), "twin ERLE below the model's");

  tdr = read_reg(HEK_TDR, &mask, &ok);
  CHECK(mask == 0xFFFFFFFFu && (int)(tdr & 0xFF) == lag && ((int)tdr >> 12) == best,
        "TDR 0x%08x, expected lag %d amplitude %d", tdr, lag, best);
  CHECK(events[4] == 1, "TDR_DONE events %lld", events[4]);

  /* residual check passes on a clean line and the master waits in HOLD */
  run_until_phase(9, 3000 * 12);
  CHECK(hek_model_phase() == 9, "no HOLD, phase %d", hek_model_phase());
  CHECK(phase_start[9] - p0 == conv_latency + 32891 + 1024 + 1025,
        "HOLD at attempt slot %lld", phase_start[9] - p0);
}

/* update cycles per slot length, and the head index */
static void test_lms_slots(void) {
  long long first;
  int head = 0;
  int lengths[12] = {10, 10, 9, 10, 11, 9, 9, 10, 11, 10, 9, 10};
  int i;
  int k;
  start_over();
  offset = 1.0;
  echo[0] = 200.0;
  echo[5] = -90.0;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(4, 4000000);
  first = phase_start[2] + 1 + 32891;
  while (last_slot < first + 5) run_cycle();
  noise = 40.0;
  while (last_slot < first + 6) run_cycle();
  /* the LMS slots so far were all 10 cycles long */
  head = (int)(((last_slot - (first + 1)) * 2) % 8);
  for (i = 0; i < 12; i++) {
    int before[TAPS];
    int changed = 0;
    int wrong = 0;
    long long slot = last_slot;
    int updates = lengths[i] == 9 ? 1 : 2;
    for (k = 0; k < TAPS; k++) before[k] = hek_model_tap(k);
    next_pair_delta = lengths[i] - 10;
    while (last_slot == slot) run_cycle();
    for (k = 0; k < TAPS; k++) {
      int w = k % 8;
      int expected = (w == head) || (updates == 2 && w == (head + 1) % 8);
      int moved = hek_model_tap(k) != before[k];
      if (moved) changed++;
      if (moved != expected) wrong++;
    }
    CHECK(changed == 24 * updates && wrong == 0,
          "%d-cycle slot changed %d coefficients (%d off the head words)", lengths[i], changed,
          wrong);
    head = (head + updates) % 8;
  }
  CHECK(events[6] == 0, "slot lengths 9 to 11 raised STROBE_ERR");

  /* EC_FREEZE for an update cycle is taken in the cycle before it: written in
     slot cycle 7 it holds update cycle 9 only, in cycle 8 the next slot's */
  {
    static const struct {
      int cycle;
      unsigned ctrl;
      int first; /* update cycles 8 and 9 that change their words */
      int second;
    } writes[] = {{7, 0x3102u, 1, 0}, {8, 0x3100u, 0, 0}, {6, 0x3102u, 0, 0}, {8, 0x3100u, 0, 0},
                  {0, 0x3100u, 1, 1}};
    for (i = 0; i < (int)(sizeof(writes) / sizeof(writes[0])); i++) {
      int before[TAPS];
      int wrong = 0;
      long long slot = last_slot;
      for (k = 0; k < TAPS; k++) before[k] = hek_model_tap(k);
      if (writes[i].cycle > 0) run(writes[i].cycle);
      write_reg(HEK_CTRL, writes[i].ctrl);
      while (last_slot == slot) run_cycle();
      for (k = 0; k < TAPS; k++) {
        int w = k % 8;
        int expected = (w == head && writes[i].first) || (w == (head + 1) % 8 && writes[i].second);
        if ((hek_model_tap(k) != before[k]) != expected) wrong++;
      }
      CHECK(wrong == 0, "EC_FREEZE 0x%x written in slot cycle %d: %d words against the rule",
            writes[i].ctrl, writes[i].cycle, wrong);
      head = (head + 2) % 8;
    }
  }
}

/* strobe loss, START and STOP without slots */
static void test_strobe_loss(void) {
  long long stop;
  long long w;
  start_over();
  run(40);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(1, 100);
  run(200);
  strobes_on = 0;
  stop = next_strobe;
  while (hek_model_phase() == 1 && cycle < stop + 100) run_cycle();
  /* the first strobe-less cycle is stop, FAIL shows 32 cycles later */
  CHECK(cycle == stop - 5 + 33, "FAIL %lld cycles after the last strobe", cycle - (stop - 5));
  CHECK(hek_model_phase() == 8 && hek_model_cause() == 5, "phase %d cause %d",
        hek_model_phase(), hek_model_cause());
  CHECK(events[3] == 1, "FAILED events %lld", events[3]);

  /* START without strobes acts 12 cycles after the write */
  w = cycle;
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  while (hek_model_phase() == 8 && cycle < w + 50) run_cycle();
  CHECK(cycle == w + 12, "START took %lld cycles", cycle - w);
  CHECK(hek_model_cause() == 0, "START did not clear the cause");
  while (hek_model_phase() == 1 && cycle < w + 100) run_cycle();
  CHECK(cycle == w + 12 + 32, "second strobe loss after %lld cycles", cycle - w - 12);

  /* STOP wins over START in one write */
  w = cycle;
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | HEK_TRAIN_STOP_MASK);
  run(20);
  CHECK(hek_model_phase() == 0, "START and STOP together gave phase %d", hek_model_phase());
}

/* A QUIET timeout of 0 fails at the first slot start after the QUIET timer
   begins, which after an entry between slots is the second slot start. */
static void test_quiet_timeout_zero(void) {
  long long entry_slot;
  start_over();
  run(40);
  write_reg(HEK_QUIET, 0x00080010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(7, 200);
  CHECK(phase_start[7] == phase_start[1] + 1 && hek_model_cause() == 1,
        "QUIET at slot %lld, BACKOFF at %lld, cause %d", phase_start[1], phase_start[7],
        hek_model_cause());

  write_reg(HEK_TRAIN, HEK_TRAIN_STOP_MASK);
  run_until_phase(0, 200);
  strobes_on = 0;
  run(20);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(1, 20);
  entry_slot = last_slot;
  strobes_on = 1;
  next_strobe = cycle + 3;
  run_until_phase(7, 200);
  CHECK(phase_start[1] == entry_slot + 1 && phase_start[7] == entry_slot + 2 && hek_model_cause() == 1,
        "QUIET entered in slot %lld: QUIET slot %lld, BACKOFF at %lld, cause %d", entry_slot,
        phase_start[1], phase_start[7], hek_model_cause());
}

/* spacing checks: an extra strobe fails the attempt at the next slot start */
static void test_spacing(void) {
  long long slot;
  start_over();
  run(40);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(1, 100);
  run(300);
  next_pair_delta = 3;
  slot = last_slot;
  while (last_slot == slot) run_cycle();
  while (last_slot == slot + 1) run_cycle();
  CHECK(events[6] >= 1, "no STROBE_ERR for an 8-cycle gap");
  CHECK(hek_model_phase() == 7 && hek_model_cause() == 6,
        "spacing violation in QUIET gave phase %d cause %d", hek_model_phase(),
        hek_model_cause());
  CHECK(hek_model_retries_left() == 0, "retries left %d", hek_model_retries_left());
}

/* BACKOFF length from the LFSR, and the retry count */
static unsigned lfsr_reference(unsigned b) {
  unsigned bit = ((b >> 15) ^ (b >> 14) ^ (b >> 12) ^ (b >> 3)) & 1u;
  if (b == 0) bit = 1;
  return ((b << 1) | bit) & 0xFFFFu;
}

static void test_backoff(void) {
  long long q0;
  long long fail_slot;
  long long s;
  unsigned b = 0xACE1u;
  long long length;
  start_over();
  far_on = 1;
  run(40);
  write_reg(HEK_QUIET, 0x01080010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (2u << 4));
  run_until_phase(1, 100);
  q0 = last_slot;
  run_until_phase(7, 20000 * 10);
  fail_slot = last_slot;
  CHECK(fail_slot - q0 == 1024, "BUSY after %lld slots of QUIET", fail_slot - q0);
  CHECK(hek_model_cause() == 1 && hek_model_retries_left() == 1, "cause %d retries %d",
        hek_model_cause(), hek_model_retries_left());
  /* one advance at every slot start before the failing one */
  for (s = 1; s < fail_slot; s++) b = lfsr_reference(b);
  length = (long long)(b & 15u) * 64 + 1;
  run_until_phase(1, 2000 * 12);
  CHECK(last_slot - fail_slot == length, "BACKOFF lasted %lld slots, LFSR gives %lld",
        last_slot - fail_slot, length);
  /* UNIT is read in every slot: a write in the first BACKOFF slot sets the length */
  run_until_phase(7, 20000 * 10);
  fail_slot = last_slot;
  b = 0xACE1u;
  for (s = 1; s < fail_slot; s++) b = lfsr_reference(b);
  write_reg(HEK_BACKOFF, 0x0104ACE1u);
  run_until_phase(1, 2000 * 12);
  CHECK(last_slot - fail_slot == (long long)(b & 15u) + 1,
        "BACKOFF with UNIT 1 written in it lasted %lld slots, LFSR gives %lld",
        last_slot - fail_slot, (long long)(b & 15u) + 1);
  run_until_phase(8, 20000 * 10);
  CHECK(hek_model_phase() == 8 && events[2] == 3 && events[3] == 1,
        "phase %d after the retries, %lld failed attempts", hek_model_phase(), events[2]);
}

/* BUSY at slot q0 + 1024 on a loud line with QUIET_TIMEOUT 1, from START at a slot start */
static long long busy_setup(void) {
  start_over();
  far_on = 1;
  run(40);
  write_reg(HEK_QUIET, 0x01080010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (2u << 4));
  run_until_phase(1, 100);
  return phase_start[1] + 1024;
}

/* The transitions of a slot start use the settings of the strobe cycle before
   it: QUIET_TIMEOUT raised in that cycle still fails the attempt there, and a
   START completing there waits for the next slot start behind a pending STOP. */
static void test_slot_start_writes(void) {
  long long slot;
  int k;
  for (k = 8; k <= 9; k++) {
    long long fail_slot = busy_setup();
    run_to_slot(fail_slot - 2);
    to_slot_cycle(k);
    write_reg(HEK_QUIET, 0x02080010u);
    run_to_slot(fail_slot);
    CHECK((hek_model_phase() == 7) == (k == 9), "QUIET_TIMEOUT 2 written in slot cycle %d before slot "
          "start q0 + 1024: phase %d there", k, hek_model_phase());
  }

  busy_setup();
  run(500);
  to_slot_cycle(6);
  slot = last_slot + 1;
  write_reg(HEK_TRAIN, HEK_TRAIN_STOP_MASK);
  run(2);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_to_slot(slot + 1);
  CHECK(slot_phase[slot] == 0 && slot_phase[slot + 1] == 1,
        "STOP at S - 4 and START at S - 1: phase %d at S, %d at the next slot start", slot_phase[slot],
        slot_phase[slot + 1]);
}

/* The seed shows from the second cycle after its write, and its first advance
   is at the first slot start at least three cycles after the write. */
static void test_backoff_seed(void) {
  static const struct {
    int cycle; /* slot cycle of the write, three slots before the failure */
    unsigned b;
  } cases[] = {{7, 0x48D3u}, {8, 0x2469u}, {9, 0x2469u}};
  size_t i;
  CHECK(lfsr_reference(0x1234u) == 0x2469u && lfsr_reference(0x2469u) == 0x48D3u, "LFSR reference");
  for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    long long fail_slot = busy_setup();
    long long length = (long long)(cases[i].b & 15u) + 1;
    run_to_slot(fail_slot - 4);
    to_slot_cycle(cases[i].cycle);
    write_reg(HEK_BACKOFF, 0x01041234u);
    run_until_phase(7, 100);
    CHECK(last_slot == fail_slot, "BUSY at slot %lld, expected %lld", last_slot, fail_slot);
    run_until_phase(1, 100 * 12);
    CHECK(last_slot - fail_slot == length,
          "seed written in slot cycle %d: BACKOFF lasted %lld slots, b 0x%04x gives %lld", cases[i].cycle,
          last_slot - fail_slot, cases[i].b, length);
  }
}

/* A unit ends at the first slot whose count reaches the UNIT in force. With
   WIDTH 2 and a draw of 3, UNIT 4 becomes 2 or 0 in the second slot of the
   second unit. */
static void test_backoff_unit(void) {
  static const struct {
    unsigned unit;
    long long quiet; /* first QUIET slot after the failure */
  } cases[] = {{2, 9}, {0, 7}, {4, 13}};
  unsigned seed = 1;
  size_t i;
  for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    long long fail_slot = busy_setup();
    long long s;
    unsigned b;
    /* written in slot cycle 0 of slot w, the seed first advances at w + 1 */
    for (;; seed++) {
      b = seed;
      for (s = 0; s < fail_slot - 1 - (fail_slot - 100); s++) b = lfsr_reference(b);
      if ((b & 3u) == 3u) break;
    }
    run_to_slot(fail_slot - 101);
    to_slot_cycle(0);
    write_reg(HEK_BACKOFF, 0x04020000u | seed);
    run_until_phase(7, 2000);
    CHECK(last_slot == fail_slot, "BUSY at slot %lld, expected %lld", last_slot, fail_slot);
    run_to_slot(fail_slot + 4);
    to_slot_cycle(0);
    write_reg(HEK_BACKOFF, (cases[i].unit << 24) | 0x00020000u | seed);
    run_until_phase(1, 100 * 12);
    CHECK(last_slot - fail_slot == cases[i].quiet,
          "UNIT 4, then %u from the sixth BACKOFF slot: QUIET after %lld slots, expected %lld",
          cases[i].unit, last_slot - fail_slot, cases[i].quiet);
  }
}

/* a spacing violation in BACKOFF sets STROBE_ERR only, and BACKOFF still ends
   on time: with WIDTH 0 it lasts one slot, cut or not */
static void test_backoff_violation(void) {
  long long backoff_slot;
  long long strobe_errors;
  start_over();
  run(40);
  write_reg(HEK_BACKOFF, 0x4000ACE1u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(1, 100);
  run(300);
  next_pair_delta = -2;
  run_until_phase(7, 100);
  backoff_slot = phase_start[7];
  strobe_errors = events[6];
  next_pair_delta = -2;
  run_until_phase(1, 100);
  run(20);
  CHECK(events[6] == strobe_errors + 1, "%lld STROBE_ERR events in BACKOFF, expected 1",
        events[6] - strobe_errors);
  CHECK(events[2] == 1 && hek_model_phase() == 1 && phase_start[1] == backoff_slot + 1,
        "cut BACKOFF slot: %lld failed attempts, phase %d, QUIET %lld slots after BACKOFF",
        events[2], hek_model_phase(), phase_start[1] - backoff_slot);
}

/* The line and settings of the equalizer checks, up to START: an offset of one LSB and
   one echo tap, with the far end off until the check turns it on. A far-end amplitude,
   timing or gear value of 0 leaves the value that start_over() or reset gives. */
struct eq_setup {
  int role;
  int main_tap;
  double noise;
  double far_amplitude;
  int open_check; /* RESID_THR at its top, for a residual check with the far end on */
  unsigned agc;
  unsigned timing;
  unsigned ffe_gears;
  unsigned dfe_gears;
};

static void equalizer_setup(const struct eq_setup *setup) {
  start_over();
  offset = 1.0;
  echo[0] = 100.0;
  noise = setup->noise;
  if (setup->far_amplitude != 0.0) far_amplitude = setup->far_amplitude;
  run(40);
  write_reg(HEK_QUIET, 0x40010010u);
  if (setup->open_check) write_reg(HEK_RESID, 0x0070FFFFu);
  if (setup->timing != 0) write_reg(HEK_TIMING, setup->timing);
  write_reg(HEK_CTRL, ((unsigned)setup->main_tap << 12) | 0x100u | (unsigned)setup->role);
  write_reg(HEK_AGC, setup->agc);
  if (setup->ffe_gears != 0) write_reg(HEK_FFE_GEAR, setup->ffe_gears);
  if (setup->dfe_gears != 0) write_reg(HEK_DFE_GEAR, setup->dfe_gears);
  write_reg(PEER_ADDR, 0x00204001u);
}

/* equalizer input and the first symbols, before any update lands */
static void test_equalizer_start(void) {
  /* main tap 2: this far end peaks on phase 1 */
  const struct eq_setup setup = {.main_tap = 2, .open_check = 1, .agc = 0x012C4010u};
  int i;
  int bad = 0;
  equalizer_setup(&setup);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(4, 4000000);
  far_on = 1;
  far_amplitude = 100.0;
  keep_eq = 1;
  hold_threshold();
  run_until_phase(5, 400000);
  run(10 * 10);
  CHECK(eqin_count >= 20 && ffe_count >= 6 && slicer_count >= 6, "eq streams %d %d %d",
        eqin_count, ffe_count, slicer_count);
  /* AGC_INIT 16 is shift 2, mantissa 0: r = res >>> 6 */
  for (i = 0; i < eqin_count && i < 20; i++) {
    long long expected = (long long)floor(resid_value[i] / 64.0);
    if (expected > 2047) expected = 2047;
    if (expected < -2048) expected = -2048;
    if (eqin_value[i] != expected) bad++;
  }
  CHECK(bad == 0, "%d equalizer inputs differ from res >>> 6", bad);
  /* unit main tap 2 gives z[m] = r[m - 1][1] until the first update lands */
  for (i = 0; i < 3; i++) {
    long long expected = 0;
    int e;
    for (e = 0; e < eqin_count; e++) {
      if (eqin_index[e] == ffe_index[i] - 1 && eqin_phase[e] == 1) expected = eqin_value[e];
    }
    CHECK(ffe_value[i] == expected, "z of symbol %d is %lld, r[m-1][1] is %lld", i,
          ffe_value[i], expected);
    CHECK(slicer_q[i] == 16 * ffe_value[i], "q of symbol %d", i);
    CHECK(slicer_d[i] == (slicer_q[i] > 4096 ? 1 : (slicer_q[i] < -4096 ? -1 : 0)),
          "d of symbol %d", i);
    CHECK(slicer_err[i] == slicer_q[i] - 8192 * slicer_d[i], "err of symbol %d", i);
  }
  CHECK(tx_requests > 0, "no TX request in CONVERGE");
}

/* A DFE request from twelve cycles before the first CONVERGE slot through the
   first two CONVERGE slots is captured by the end of slot m_c + 3. The run to
   CONVERGE repeats exactly, so the first one gives the entry cycle. */
static long long readback_entry_run(long long write_cycle, long long write_slot) {
  const struct eq_setup setup = {.main_tap = 2, .open_check = 1, .agc = 0x012C4010u};
  equalizer_setup(&setup);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(4, 4000000);
  far_on = 1;
  far_amplitude = 100.0;
  hold_threshold();
  if (write_cycle >= 0) {
    while (cycle < write_cycle) run_cycle();
    write_reg(HEK_COEF_SEL, 0x200u);
  }
  run_until_phase(5, 400000);
  if (write_slot >= 0) {
    run_to_slot(write_slot);
    run(3);
    write_reg(HEK_COEF_SEL, 0x200u);
  }
  return cycle;
}

static void test_readback_entry(void) {
  long long entry = readback_entry_run(-1, -1);
  long long mc = last_slot;
  int i;
  for (i = 0; i < 4; i++) {
    unsigned mask;
    unsigned value;
    if (i < 2) readback_entry_run(entry - 12 + 11 * i, -1);
    else readback_entry_run(-1, mc + i - 2);
    CHECK(phase_start[5] == mc, "the repeated run entered CONVERGE at slot %lld, not %lld", phase_start[5], mc);
    run_to_slot(mc + 3);
    run(8);
    value = read_reg(0x60, &mask, NULL);
    CHECK(!(mask & 0x80000000u), "DFE request %d: VALID 0x%08x mask 0x%08x in slot m_c + 3", i, value, mask);
    run_to_slot(mc + 4);
    run(3);
    value = read_reg(0x60, &mask, NULL);
    CHECK((mask & 0x80000000u) && (value & 0x80000000u), "DFE request %d: VALID 0x%08x mask 0x%08x in slot m_c + 4",
          i, value, mask);
  }
}

/* two instances keep separate state, queues and registers */
static void test_instances(void) {
  long long index;
  long long a;
  long long b;
  long long c;
  unsigned mask;
  int ok;
  unsigned value;
  start_over();
  run(40);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(1, 100);

  hek_model_select(1);
  hek_model_reset();
  CHECK(hek_model_phase() == 0 && hek_model_slot() == 0 && hek_model_cycle_count() == 0,
        "instance 1 after reset: phase %d slot %lld", hek_model_phase(), hek_model_slot());
  CHECK(!hek_model_pop(HEK_S_PHASE, &index, &a, &b, &c), "instance 1 queue not empty");
  hek_model_apb_write(HEK_TDR_START, 0x21);
  hek_model_cycle(0, 0, 0);
  value = read_reg(HEK_TDR_START, &mask, &ok);
  CHECK(ok && value == 0x21, "instance 1 TDR_START 0x%08x", value);

  hek_model_select(0);
  CHECK(hek_model_phase() == 1, "instance 0 left QUIET, phase %d", hek_model_phase());
  value = read_reg(HEK_TDR_START, &mask, &ok);
  CHECK(ok && value == 8, "instance 0 TDR_START 0x%08x after a write to instance 1", value);
  run(100);
  CHECK(hek_model_slot() > 10, "instance 0 stopped at slot %lld", hek_model_slot());

  hek_model_select(1);
  CHECK(hek_model_phase() == 0 && hek_model_cycle_count() == 1,
        "instance 1 moved with instance 0: phase %d cycle %lld", hek_model_phase(),
        hek_model_cycle_count());
  hek_model_select(0);
}

/* Manual steps in 10-cycle slots: a request is issued in the first slot that
   starts at least two cycles after its write. A later request replaces it,
   unless it completes in slot cycle 1 or 2 of the slot that issues it. */
static void test_step(void) {
  long long slot;
  start_over();
  run(100);
  slot = last_slot;
  write_reg(HEK_STEP, 3);
  run(30);
  CHECK(steps == 1 && step_slot == slot + 1, "%lld steps, in slot %lld after %lld", steps,
        step_slot, slot);

  /* written two cycles and one cycle before a slot start */
  to_slot_cycle(8);
  slot = last_slot;
  write_reg(HEK_STEP, 1);
  run(20);
  CHECK(step_count == 2 && step_at[1] == slot + 1, "step written in slot cycle 8 went out in slot %lld of %lld",
        step_at[1], slot);
  to_slot_cycle(9);
  slot = last_slot;
  write_reg(HEK_STEP, 1);
  run(30);
  CHECK(step_count == 3 && step_at[2] == slot + 2, "step written in slot cycle 9 went out in slot %lld of %lld",
        step_at[2], slot);

  /* a second request in slot cycle 0 of the issuing slot replaces the first */
  to_slot_cycle(5);
  slot = last_slot;
  write_reg(HEK_STEP, 1);
  to_slot_cycle(0);
  write_reg(HEK_STEP, 3);
  run(30);
  CHECK(step_count == 4 && step_at[3] == slot + 2 && step_dir[3] == 1,
        "request replaced in slot cycle 0: %lld steps, last in slot %lld of %lld, direction %d",
        step_count, step_at[3], slot, step_dir[3]);

  /* in slot cycle 1 the armed step still goes out, the new one in the next slot */
  for (int k = 1; k <= 2; k++) {
    long long before = step_count;
    to_slot_cycle(5);
    slot = last_slot;
    write_reg(HEK_STEP, 1);
    to_slot_cycle(k);
    write_reg(HEK_STEP, 3);
    run(30);
    CHECK(step_count == before + 2 && step_at[before] == slot + 1 && step_dir[before] == 0 &&
              step_at[before + 1] == slot + 2 && step_dir[before + 1] == 1,
          "second request in slot cycle %d: %lld steps, slots %lld %lld of %lld", k, step_count - before,
          step_at[before], step_at[before + 1], slot);
  }

  /* a write with REQUEST clear leaves the pending request as it is */
  to_slot_cycle(5);
  slot = last_slot;
  write_reg(HEK_STEP, 1);
  write_reg(HEK_STEP, 2);
  run(30);
  CHECK(step_count == 9 && step_at[8] == slot + 1 && step_dir[8] == 0,
        "write without REQUEST: %lld steps, last in slot %lld of %lld, direction %d", step_count,
        step_at[8], slot, step_dir[8]);
}

/* W1C against an event in the same cycle */
static void test_irq(void) {
  unsigned mask;
  unsigned value;
  start_over();
  run(40);
  write_reg(HEK_IRQ_ENABLE, 0xFF);
  pcs_symbol = -2;
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run(100);
  value = read_reg(HEK_IRQ_STATUS, &mask, NULL);
  CHECK(value == 0 && hek_model_irq() == 0, "status 0x%08x before any event", value);
  write_reg(HEK_IRQ_STATUS, 0xFF);
  value = read_reg(HEK_IRQ_STATUS, &mask, NULL);
  CHECK(value == 0, "W1C of clear bits left 0x%08x", value);
}

/* Our own count of DATA entry on the slicer stream of m_c on. Each setting holds
   from symbol `from` on. The model judges symbol m with the settings of the last
   cycle of slot m + 2, so a write in slot cycle 0 of slot x holds from symbol
   x - 2 on, where the specification leaves x - 2 open. Symbol m is good when mse after m is below DATA_THR,
   the latest completed activity window was active and m - m_c is at least hold.
   The count reaching 2^HOLD_EXP at m0 starts the MSE gate's wait, which ends in
   DATA at slot m + 3 when mse is below GATE_THR or when the GATE_WINDOWS-th
   window end after m0 comes (at m0 for GATE_WINDOWS 0), and without DATA on a
   bad symbol. The CONVERGE timeout at slot s is taken when no wait ran before s
   and the symbol decided at s neither starts a wait nor enters DATA. */
struct entry_setting {
  long long from;
  unsigned mse_thr;
  unsigned converge;
  unsigned data_gate;
};

struct entry_outcome {
  long long data_slot;
  int expired;
  long long timeout_slot;
  long long gate_start;
};

static const struct entry_setting reset_entry[] = {
    {0, HEK_MSE_THR_RESET, HEK_CONVERGE_RESET, HEK_DATA_GATE_RESET}};
static const struct entry_setting open_gate[] = {
    {0, HEK_MSE_THR_RESET, HEK_CONVERGE_RESET, 0x0080FFFFu}};

static struct entry_outcome expected_entry(long long mc, long long hold, long long last,
                                           const struct entry_setting *plan, int plans) {
  struct entry_outcome out = {-1, 0, -1, -1};
  long long mse = (1 << 20) - 1;
  long long activity = 0;
  long long count = 0;
  long long ends = 0;
  int active = 0;
  int waiting = 0;
  long long s;
  for (s = mc + 1; s <= last + 3; s++) {
    long long m = s - 3;
    const struct entry_setting *set = &plan[0];
    int waiting_before = waiting;
    int holds = 0;
    long long timeout;
    int p;
    for (p = 1; p < plans; p++) {
      if (m >= mc + plan[p].from) set = &plan[p];
    }
    if (m >= mc) {
      long long data_thr = set->mse_thr & 0xFFFFu;
      long long hold_exp = (set->converge >> 8) & 15u;
      long long gate_thr = set->data_gate & 0xFFFFu;
      long long windows = (set->data_gate >> 16) & 0xFFu;
      long long act_min = (set->converge >> 16) & 0xFFu;
      long long e = err_of[m] >= 0 ? err_of[m] / 16 : -((-err_of[m] + 15) / 16);
      int window_end = (m - mc) % 256 == 255;
      int good;
      if (e > 1023) e = 1023;
      if (e < -1024) e = -1024;
      mse += (long long)floor((double)(e * e - mse) / 64.0);
      if (mse < 0) mse = 0;
      if (mse > (1 << 20) - 1) mse = (1 << 20) - 1;
      if (d_of[m] != 0) activity++;
      if (window_end) {
        active = activity >= act_min;
        activity = 0;
      }
      good = mse < data_thr && active && m - mc >= hold;
      count = good ? count + 1 : 0;
      if (!good) {
        waiting = 0;
      } else {
        int started = 0;
        if (!waiting && count >= 1LL << hold_exp) {
          waiting = 1;
          ends = 0;
          started = 1;
          out.gate_start = m;
        } else if (waiting && window_end) {
          ends++;
        }
        if (waiting) {
          int bound = started ? windows == 0 : window_end && ends >= windows;
          holds = started;
          if (mse < gate_thr || bound) {
            out.data_slot = s;
            out.expired = mse >= gate_thr;
            return out;
          }
        }
      }
    }
    timeout = set->converge & 0xFFu;
    if (s - mc >= timeout * 1024 && !waiting_before && !holds) {
      out.timeout_slot = s;
      return out;
    }
  }
  return out;
}

/* the first DATA slot with the reset HEK_CONVERGE, HEK_MSE_THR and HEK_DATA_GATE, -1 without */
static long long expected_data(long long mc, long long hold, long long last) {
  return expected_entry(mc, hold, last, reset_entry, 1).data_slot;
}

/* a far end that starts at CONVERGE: DATA entry and decisions against the sent symbols */
static void test_link(void) {
  long long converge;
  long long data;
  long long delay;
  long long best_delay = -1;
  long long errors = 0;
  long long i;
  start_over();
  offset = -1.5;
  echo[0] = 150.0;
  echo[1] = -60.0;
  echo[9] = 20.0;
  noise = 2.0;
  run(40);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_CTRL, 0x00002100u); /* main tap 2: this far end peaks on phase 1 */
  write_reg(HEK_AGC, 0x012C4010u);
  write_reg(PEER_ADDR, 0x00204002u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(9, 4000000);
  far_on = 2;
  far_amplitude = 128.0;
  run_until_phase(5, 4000);
  converge = last_slot;
  hek_twin_measure_start();
  run_until_phase(6, 60000 * 10);
  data = last_slot;
  CHECK(hek_model_phase() == 6, "no DATA, phase %d cause %d", hek_model_phase(),
        hek_model_cause());
  printf("DATA %lld slots after CONVERGE, mse %d\n", data - converge, hek_model_mse());
  /* a master's earliest DATA slot is m_c + 8192 + 2^HOLD_EXP + 2 */
  CHECK(data - converge >= 8192 + 1024 + 2, "DATA after only %lld slots", data - converge);
  CHECK(data == expected_data(converge, 8192, data),
        "DATA at m_c + %lld, our count gives m_c + %lld", data - converge,
        expected_data(converge, 8192, data) - converge);
  run(20000 * 10);
  CHECK(got_count > 19000, "%lld decisions delivered", got_count);
  for (delay = 0; delay < 20000 && best_delay < 0; delay++) {
    int match = 1;
    for (i = 0; i < 64 && match; i++) {
      if (delay + i >= far_count || far_sent[delay + i] != got[i]) match = 0;
    }
    if (match) best_delay = delay;
  }
  CHECK(best_delay >= 0, "decisions match no stretch of far-end symbols");
  for (i = 0; best_delay >= 0 && i < got_count && best_delay + i < far_count; i++) {
    if (far_sent[best_delay + i] != got[i]) errors++;
  }
  CHECK(errors == 0, "%lld symbol errors in %lld decisions", errors, got_count);
  printf("link: %lld decisions, %lld errors, twin slicer SNR %.2f dB, mse %d\n", got_count,
         errors, hek_twin_snr_db(), hek_model_mse());
}

/* timing loop and equalizer hold, against our own loop on the model's slicer stream */
struct loop_setting {
  long long first; /* written from slot cycle 0 of slot m_c + first */
  unsigned timing;
  int freeze;
  double precursor;
  unsigned gate;  /* HEK_DATA_GATE */
  int other_role; /* CTRL.ROLE written as the other role, which waits for the next QUIET entry */
};

#define MAX_PLANS 8
#define ACQUIRE_SYMBOLS 1024
#define STEP_CYCLES 18
/* GATE_THR 0, which no mse is below, and 65,535, which the mse falls below within a few hundred symbols */
#define GATE_NEVER 0x00800000u
#define GATE_ALWAYS 0x0080FFFFu

/* our loop's step by slot and by symbol: 0 none, 1 a step later, 2 a step earlier */
static int loop_due_at[MAX_SLOTS];
static int due_of[MAX_SLOTS];
static long long integ_of[MAX_SLOTS];
static long long pacc_of[MAX_SLOTS];

static long long clamp_signed(long long value, int bits, long long *hits) {
  long long top = (1LL << (bits - 1)) - 1;
  long long bottom = -top - 1;
  if (value > top || value < bottom) (*hits)++;
  return value > top ? top : (value < bottom ? bottom : value);
}

static long long floor_shift(long long value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

/* f[M - 2] of a slave at m_c, -3/32 in Q1.18 */
#define SLAVE_PRECURSOR (-24576)

static int ffe_start_value(int main_tap, int role, int i) {
  if (i == main_tap) return 262144;
  return role == 1 && i == main_tap - 2 ? SLAVE_PRECURSOR : 0;
}

static int taps_at_start(int main_tap, int role) {
  int i;
  for (i = 0; i < 16; i++) {
    if (hek_model_ffe_tap(i) != ffe_start_value(main_tap, role, i)) return 0;
  }
  for (i = 0; i < 48; i++) {
    if (hek_model_dfe_tap(i) != 0) return 0;
  }
  return 1;
}

/* our loop, run a symbol at a time as the slicer stream comes in */
static struct {
  int role;
  long long mc;
  const struct loop_setting *plan;
  int plans;
  long long next;
  long long mse;
  long long below;
  long long track_from;
  long long integ;
  long long pacc;
  long long integ_hits;
  long long pacc_hits;
  long long missing;
  double u_sum[MAX_PLANS];
  long long u_count[MAX_PLANS];
  long long earlier[MAX_PLANS];
  long long later[MAX_PLANS];
} ours;

static void ours_start(int role, long long mc, const struct loop_setting *plan, int plans) {
  CHECK(plans <= MAX_PLANS, "timing loop: %d settings, at most %d", plans, MAX_PLANS);
  memset(&ours, 0, sizeof(ours));
  ours.role = role;
  ours.mc = mc;
  ours.plan = plan;
  ours.plans = plans < MAX_PLANS ? plans : MAX_PLANS;
  ours.next = mc;
  ours.mse = (1 << 20) - 1;
  ours.track_from = -1;
}

/* the setting in force at the phase-1 strobe of pair m */
static int plan_index(long long m) {
  int current = 0;
  int p;
  for (p = 0; p < ours.plans; p++) {
    if (m - ours.mc >= ours.plan[p].first) current = p;
  }
  return current;
}

static void ours_to(long long last) {
  while (ours.next <= last) {
    long long m = ours.next++;
    int current = plan_index(m);
    const struct loop_setting *set = &ours.plan[current];
    int kp = (int)(set->timing & 15u);
    int ki = (int)((set->timing >> 8) & 15u);
    int tracking = ours.track_from >= 0 && m >= ours.track_from;
    int gain = !tracking ? ki : (kp > ki ? 0 : ki - kp);
    long long threshold = 1LL << (14 + ki);
    long long e = floor_shift(err_of[m], 4);
    /* symbol m is judged in slot m + 2, so against the GATE_THR written by then */
    long long gate_thr = ours.plan[plan_index(m + 2)].gate & 0xFFFFu;
    long long u;

    if (eq_seen[m] != 3) ours.missing++;
    due_of[m] = 0;

    /* the loop runs with the gain that symbol m - 1 left */
    if (m - ours.mc >= 256 && ours.role == 1 && !set->freeze) {
      u = (long long)d_of[m - 1] * q_of[m] - (long long)d_of[m] * q_of[m - 1];
      ours.u_sum[current] += (double)u;
      ours.u_count[current]++;
      ours.integ = clamp_signed(ours.integ + u, 22, &ours.integ_hits);
      ours.pacc = clamp_signed(ours.pacc + u * (1LL << gain) + ours.integ, 32, &ours.pacc_hits);
      if (ours.pacc >= threshold) {
        ours.pacc -= threshold;
        due_of[m] = 1;
      } else if (ours.pacc <= -threshold) {
        ours.pacc += threshold;
        due_of[m] = 2;
      }
    }
    integ_of[m] = ours.integ;
    pacc_of[m] = ours.pacc;

    /* mse after m, and the count of symbols below GATE_THR from m_c */
    if (e > 1023) e = 1023;
    if (e < -1024) e = -1024;
    ours.mse += floor_shift(e * e - ours.mse, 6);
    if (ours.mse < 0) ours.mse = 0;
    if (ours.mse > (1 << 20) - 1) ours.mse = (1 << 20) - 1;
    if (ours.role == 1 && ours.track_from < 0) {
      ours.below = ours.mse < gate_thr ? ours.below + 1 : 0;
      if (ours.below == ACQUIRE_SYMBOLS) ours.track_from = m + 1;
    }
  }
}

/* The slot of a step due from symbol m: the first that starts at least 18
   cycles after the phase-1 strobe of pair m, the last cycle of slot m. -1
   while that slot has not begun. */
static long long rule_slot(long long m) {
  long long strobe = slot_begin[m + 1] - 1;
  long long s = m + 1;
  if (slot_begin[m + 1] < 0) return -1;
  while (s < MAX_SLOTS && slot_begin[s] >= 0 && slot_begin[s] < strobe + STEP_CYCLES) s++;
  return s < MAX_SLOTS && slot_begin[s] >= 0 ? s : -1;
}

/* model state after its loop ran on symbol s - 2, at the start of slot s, against ours */
static int state_matches(long long s) {
  long long n = s - 2;
  int tracking = ours.track_from >= 0 && n >= ours.track_from;
  if (n < ours.mc) return 1;
  return hek_model_timing_integ() == integ_of[n] && hek_model_timing_pacc() == pacc_of[n] &&
         hek_model_timing_tracking() == tracking;
}

/* Runs slot by slot from the current slot. Each setting is written from the first cycle of
   its slot, so it holds for that slot's symbol on and judges symbols from two
   before. Every seventh slot from m_c + 300 on lasts 9 or 11 cycles. From slot
   m_c + manual on, the first slot followed by a slot with a loop step due gets a
   manual request, which takes that next slot (the master has no loop, so it gets
   the request at once). From slot m_c + stop on, a START goes in the first slot
   after which a loop step is due within two slots, so the step falls due in
   QUIET. Without a stop (stop < 0) the run ends after slot m_c + last + 3.
   Returns the last CONVERGE or DATA pair. */
static long long drive_plan(long long manual, long long stop, long long last, long long *manual_slot,
                            long long *state_wrong) {
  long long mc = ours.mc;
  long long s;
  int p = 1;
  *manual_slot = -1;
  *state_wrong = -1;
  for (s = last_slot > mc ? last_slot : mc + 1;; s++) {
    run_to_slot(s);
    CHECK(last_slot == s, "plan: slot %lld reached at slot %lld", s, last_slot);
    ours_to(s - 1);
    if (*state_wrong < 0 && !state_matches(s)) *state_wrong = s;
    if (stop < 0 && s == mc + last + 4) return mc + last;
    if (s - mc >= 300 && (s - mc) % 7 == 3) next_pair_delta = s % 2 ? -1 : 1;
    if (p < ours.plans && s == mc + ours.plan[p].first) {
      write_reg(HEK_TIMING, ours.plan[p].timing);
      write_reg(HEK_CTRL, 0x00002100u | (unsigned)(ours.role ^ ours.plan[p].other_role) |
                              (ours.plan[p].freeze ? HEK_CTRL_TIMING_FREEZE_MASK : 0u));
      write_reg(GATE_ADDR, ours.plan[p].gate);
      far_precursor = ours.plan[p].precursor;
      p++;
    }
    if (manual >= 0 && *manual_slot < 0 && s >= mc + manual && (ours.role != 1 || due_of[s - 2] != 0)) {
      write_reg(HEK_STEP, HEK_STEP_REQUEST_MASK);
      *manual_slot = s + 1;
    }
    if (stop >= 0 && s >= mc + stop && (due_of[s - 2] != 0 || due_of[s - 1] != 0)) {
      long long k;
      write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
      run_to_slot(s + 1);
      ours_to(s);
      /* pair s is the last the loop runs on, at the start of slot s + 2 */
      for (k = s + 1; k <= s + 2; k++) {
        run_to_slot(k);
        if (*state_wrong < 0 && !state_matches(k)) *state_wrong = k;
      }
      run_to_slot(s + 4);
      CHECK(slot_phase[s] == 5 || slot_phase[s] == 6, "plan: slot %lld before the START in phase %d", s,
            slot_phase[s]);
      CHECK(slot_phase[s + 1] == 1 && slot_phase[s + 3] == 1, "plan: slots after the START in phases %d, %d",
            slot_phase[s + 1], slot_phase[s + 3]);
      return s;
    }
    if (s > mc + 100000) {
      CHECK(0, "plan: no slot for the START");
      return s;
    }
  }
}

/* The step stream in slots m_c + 1 to last + 3 against ours, each step in the
   slot the rule gives, the earlier symbol's when two fall in one slot, and the
   manual step taking its slot. A step counts towards the setting of the symbol
   it is due from. Returns the number of loop steps not in slot m + 3. */
static long long compare_steps(long long manual_slot, long long last) {
  long long mc = ours.mc;
  long long seen = 0;
  long long expected = 0;
  long long wrong = -1;
  long long off_slot = 0;
  long long i = 0;
  long long m;
  long long s;
  memset(loop_due_at + mc, 0, (size_t)(last + 4 - mc) * sizeof(loop_due_at[0]));
  for (m = mc; m <= last; m++) {
    int current = plan_index(m);
    if (due_of[m] == 0) continue;
    s = rule_slot(m);
    CHECK(s > m && s <= last + 3, "role %d: no slot for the step due from symbol m_c + %lld", ours.role, m - mc);
    if (s <= m || s > last + 3) continue;
    if (s != m + 3) off_slot++;
    if (loop_due_at[s] != 0) continue;
    loop_due_at[s] = due_of[m];
    if (due_of[m] == 2) {
      ours.earlier[current]++;
    } else {
      ours.later[current]++;
    }
  }
  while (i < step_count && i < STEP_KEEP && step_at[i] <= mc) i++;
  for (s = mc + 1; s <= last + 3; s++) {
    int dir;
    if (s == manual_slot) {
      dir = 0;
    } else if (loop_due_at[s] != 0) {
      dir = loop_due_at[s] - 1;
    } else {
      continue;
    }
    if (wrong < 0 && (i + expected >= step_count || i + expected >= STEP_KEEP ||
                      step_at[i + expected] != s || step_dir[i + expected] != dir)) {
      wrong = s - mc;
    }
    expected++;
  }
  while (i + seen < step_count && i + seen < STEP_KEEP && step_at[i + seen] <= last + 3) seen++;
  CHECK(ours.missing == 0, "role %d: %lld symbols without both equalizer inputs", ours.role, ours.missing);
  CHECK(step_count <= STEP_KEEP, "role %d: more than %d steps", ours.role, STEP_KEEP);
  CHECK(seen == expected && wrong < 0,
        "role %d: %lld steps, expected %lld, first difference in slot m_c + %lld", ours.role, seen,
        expected, wrong);
  return off_slot;
}

static double mean_u(int p) { return ours.u_count[p] > 0 ? ours.u_sum[p] / (double)ours.u_count[p] : 0.0; }

/* slots of 9 and 11 cycles from m_c to last */
static void slot_lengths(long long mc, long long last, long long *nine, long long *eleven) {
  long long s;
  *nine = 0;
  *eleven = 0;
  for (s = mc; s <= last; s++) {
    long long length = slot_begin[s + 1] - slot_begin[s];
    if (length == 9) (*nine)++;
    if (length == 11) (*eleven)++;
  }
}

static void test_timing_loop(int role) {
  /* A precursor of 3/32 at phase 1 is cancelled by the slave's fixed tap. Above
     it the mean of u is negative and the loop steps earlier, below it later.
     GATE_THR is written at m_c + 4400, so symbols m_c + 4398 to m_c + 5421 are
     the 1,024 below it, through the freeze, and the loop tracks from m_c + 5422. */
  static const struct loop_setting plan[] = {
      {0, 0x0205u, 0, 0.09375, GATE_NEVER, 0},    /* KP above KI, no precursor left at the slicer */
      {1100, 0x0D03u, 0, 0.3, GATE_NEVER, 0},     /* reset gains, precursor above 3/32 */
      {2600, 0x0205u, 0, 0.3, GATE_NEVER, 0},     /* KP above KI again, integ and pacc saturate */
      {4400, 0x0205u, 0, 0.3, GATE_ALWAYS, 0},    /* the count begins */
      {4900, 0x0205u, 1, 0.3, GATE_ALWAYS, 0},    /* loop frozen, the count goes on */
      {5100, 0x0602u, 0, -0.1, GATE_ALWAYS, 0},   /* KI above KP, precursor below 3/32 */
      {6000, 0x0205u, 0, -0.1, GATE_NEVER, 1}, /* tracking at gain 0, whatever the mse and CTRL.ROLE */
      {6400, 0x0D03u, 0, 0.09375, GATE_NEVER, 0}, /* reset gains while tracking */
  };
  static const struct loop_setting retrain[] = {{0, 0x0602u, 0, 0.0, GATE_ALWAYS, 0}};
  const int plans = (int)(sizeof(plan) / sizeof(plan[0]));
  const struct eq_setup setup = {
      .role = role, .main_tap = 2, .open_check = 1, .agc = 0x012C4010u, .timing = plan[0].timing};
  long long mc;
  long long last;
  long long manual_slot;
  long long state_wrong;
  long long off_slot;
  long long due_in_quiet = 0;
  long long earlier = 0;
  long long later = 0;
  long long nine;
  long long eleven;
  long long s;
  int held_ok;
  int p;

  equalizer_setup(&setup);
  /* LOSS_THR at its top, so DATA lasts */
  write_reg(HEK_MSE_THR, 0xFFFF1000u);
  write_reg(GATE_ADDR, plan[0].gate);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  if (role == 1) stand_in_probe();
  run_until_phase(4, 4000000);
  far_on = 3;
  far_amplitude = 100.0;
  far_precursor = plan[0].precursor;
  if (role == 0) hold_threshold();
  run_until_phase(5, 400000);
  CHECK(hek_model_phase() == 5, "role %d: no CONVERGE", role);
  mc = phase_start[5];
  ours_start(role, mc, plan, plans);

  /* The slave skips the updates driven by err[k] for k - m_c < 1024 and the
     master those for k - m_c < 8192. The update driven by err[k] lands at
     slot k + 3. The master's reload is checked in test_main_tap. */
  run_to_slot(mc + 1026);
  held_ok = taps_at_start(2, role);
  run_to_slot(mc + 1027);
  CHECK(held_ok, "role %d: equalizer moved before err[m_c + 1024]", role);
  if (role == 1) {
    CHECK(!taps_at_start(2, role), "slave: equalizer did not move on err[m_c + 1024]");
  } else {
    CHECK(taps_at_start(2, role), "master: equalizer moved on err[m_c + 1024]");
  }

  last = drive_plan(2700, role == 1 ? 6500 : -1, 6500, &manual_slot, &state_wrong);
  off_slot = compare_steps(manual_slot, last);
  slot_lengths(mc, last, &nine, &eleven);
  for (p = 0; p < plans; p++) {
    earlier += ours.earlier[p];
    later += ours.later[p];
  }
  printf("timing loop, role %d: %lld steps (%lld earlier, %lld later), saturated integ %lld pacc %lld, tracking "
         "from m_c + %lld, %lld 9-cycle and %lld 11-cycle slots\n",
         role, step_count, earlier, later, ours.integ_hits, ours.pacc_hits,
         ours.track_from >= 0 ? ours.track_from - mc : -1, nine, eleven);
  CHECK(state_wrong < 0, "role %d: integ, pacc or the acquisition state differ from ours at slot m_c + %lld", role,
        state_wrong - mc);
  CHECK(nine > 100 && eleven > 100, "role %d: %lld 9-cycle and %lld 11-cycle slots", role, nine, eleven);
  CHECK(off_slot == 0, "role %d: %lld loop steps due outside slot m + 3 with slots of 9 to 11 cycles", role,
        off_slot);
  if (role != 1) {
    CHECK(manual_slot == mc + 2701 && step_count == 1 && ours.track_from < 0 && !hek_model_timing_tracking(),
          "master: %lld steps, manual request in slot m_c + %lld, tracking %d", step_count, manual_slot - mc,
          hek_model_timing_tracking());
    return;
  }
  for (p = 0; p < plans; p++) {
    printf("timing loop, setting %d from m_c + %lld: mean u %.1f over %lld symbols, %lld earlier, %lld later\n",
           p, plan[p].first, mean_u(p), ours.u_count[p], ours.earlier[p], ours.later[p]);
  }
  CHECK(ours.track_from == mc + 5422, "slave: the loop tracks from m_c + %lld, not m_c + 5422",
        ours.track_from - mc);
  CHECK(earlier > 0 && later > 0, "slave: loop steps %lld earlier, %lld later", earlier, later);
  CHECK(ours.integ_hits > 0 && ours.pacc_hits > 0, "slave: saturation not reached (integ %lld, pacc %lld)",
        ours.integ_hits, ours.pacc_hits);
  CHECK(manual_slot > mc + 2700 && loop_due_at[manual_slot] != 0,
        "slave: no loop step due in the manual step's slot m_c + %lld", manual_slot - mc);
  CHECK(ours.u_count[4] == 0, "slave: the frozen loop ran on %lld symbols", ours.u_count[4]);

  /* the precursor biases the detector, and the first setting leaves none */
  CHECK(mean_u(1) < -200.0 && mean_u(2) < -200.0 && mean_u(5) > 200.0,
        "slave: mean u %.1f, %.1f and %.1f with precursors 0.3, 0.3 and -0.1", mean_u(1), mean_u(2), mean_u(5));
  CHECK(fabs(mean_u(0)) < 0.25 * fabs(mean_u(1)), "slave: mean u %.1f with the precursor cancelled",
        mean_u(0));
  CHECK(ours.earlier[2] > 10 * ours.later[2], "slave: %lld earlier and %lld later steps with precursor 0.3",
        ours.earlier[2], ours.later[2]);

  /* steps due from the last CONVERGE or DATA pairs go out in QUIET */
  for (s = last + 1; s <= last + 3; s++) {
    if (loop_due_at[s] != 0) due_in_quiet++;
  }
  CHECK(due_in_quiet > 0, "slave: no loop step due after the START");

  /* a retrain clears integ, pacc and the acquisition at the next first CONVERGE slot */
  far_on = 0;
  stand_in_probe();
  run_until_phase(4, 4000000);
  far_on = 3;
  far_precursor = retrain[0].precursor;
  write_reg(HEK_TIMING, retrain[0].timing);
  write_reg(GATE_ADDR, retrain[0].gate);
  run_until_phase(5, 400000);
  CHECK(hek_model_phase() == 5 && phase_start[5] > last, "slave: no CONVERGE after retrain");
  mc = phase_start[5];
  ours_start(role, mc, retrain, 1);
  last = drive_plan(-1, -1, 1400, &manual_slot, &state_wrong);
  compare_steps(-1, last);
  printf("timing loop after retrain: mean u %.1f over %lld symbols, %lld earlier, %lld later, tracking from "
         "m_c + %lld\n",
         mean_u(0), ours.u_count[0], ours.earlier[0], ours.later[0], ours.track_from - mc);
  CHECK(state_wrong < 0, "slave after retrain: integ, pacc or the acquisition state differ at slot m_c + %lld",
        state_wrong - mc);
  CHECK(ours.track_from > mc + 1023, "slave after retrain: tracking from m_c + %lld", ours.track_from - mc);
  CHECK(ours.later[0] > 0 && ours.later[0] > 10 * ours.earlier[0],
        "slave: %lld earlier and %lld later steps after retrain with precursor 0", ours.earlier[0], ours.later[0]);
}

/* One symbol through the model's timing code by hand: pair n closes at cycle
   10 * n, symbol n - 1 is judged against a GATE_THR of 439 with the mse given
   for it, and the loop runs on symbol n, as at the start of slot n + 2. */
static void hand_symbol(struct hek_model *tm, long long n, int q, int d, int mse_before) {
  tm->cycle = 10 * n;
  hek_m_timing_pair(tm, n, q, d);
  hek_m_timing_judge(tm, n - 1, mse_before, 439);
  hek_m_timing_symbol(tm, n);
}

/* the detector and loop on symbols given by hand, while the loop acquires */
static void test_timing_detector(void) {
  static struct hek_model tm;
  static const struct {
    int q;
    int d;
    long long integ;
    long long pacc;
    int step; /* 0 none, 1 later, 2 earlier, in slot m + 3 */
  } run[] = {
      /* m - m_c = 254 and 255 run nothing, though u(255) = 9000 - 7000 */
      {9000, 1, 0, 0, 0},
      {-7000, -1, 0, 0, 0},
      /* u = -5000 + 7000, pacc = 2000 * 2^4 + 2000 */
      {5000, 1, 2000, 34000, 0},
      /* u = 3000 - 0 */
      {3000, 0, 5000, 87000, 0},
      /* both decisions 0, so u = 0 and pacc grows by integ alone */
      {-200, 0, 5000, 92000, 0},
      /* u = 0 - (-1) * (-200) = -200 */
      {-9000, -1, 4800, 93600, 0},
      /* u = 60000 - 9000 = 51000, pacc 965400 passes 2^18 three times, one step */
      {-60000, -1, 55800, 703256, 1},
      /* u = -500000 - 60000 = -440000, one step however far pacc goes */
      {500000, 1, -384200, -6458800, 2},
      /* four symbols of u = -495903 and -520190: integ stops at -2^21 */
      {4097, 1, -880103, -15011207, 2},
      {-524287, -1, -1400293, -24472396, 2},
      {-4097, -1, -1920483, -34453775, 2},
      {524287, 1, -2097152, -44611823, 2},
      /* u = 0, integ stays at its bottom */
      {0, 0, -2097152, -46446831, 2},
  };
  const long long mc = 1000;
  long long m;
  int bad = 0;
  int dir;
  int i;

  memset(&tm, 0, sizeof(tm));
  hek_m_init(&tm);
  tm.role = 1;
  tm.eq_first = mc;
  /* KI_SHIFT 4, KP_SHIFT 2: u counts 2^4 times in pacc while the loop acquires, a step per 2^18 */
  tm.timing = 0x0402u;
  hek_m_timing_start(&tm);
  for (m = mc; m < mc + 254; m++) hand_symbol(&tm, m, 0, 0, 500);
  for (i = 0; i < (int)(sizeof(run) / sizeof(run[0])); i++) {
    int early;
    int due;
    m = mc + 254 + i;
    hand_symbol(&tm, m, run[i].q, run[i].d, 500);
    hek_m_timing_slot(&tm, m + 2, 10 * (m + 1) + 1);
    early = hek_m_timing_take(&tm, m + 2, &dir);
    hek_m_timing_slot(&tm, m + 3, 10 * (m + 2) + 1);
    due = hek_m_timing_take(&tm, m + 3, &dir) ? 1 + dir : 0;
    if (tm.timing_integ != run[i].integ || tm.timing_pacc != run[i].pacc || due != run[i].step || early) {
      printf("FAIL detail: m_c + %lld: integ %lld pacc %lld step %d (early %d), expected %lld %lld %d\n", m - mc,
             (long long)tm.timing_integ, (long long)tm.timing_pacc, due, early, run[i].integ, run[i].pacc,
             run[i].step);
      bad++;
    }
  }
  CHECK(bad == 0, "timing loop: %d of %d symbols given by hand differ", bad, (int)(sizeof(run) / sizeof(run[0])));
  CHECK(!hek_m_timing_take(&tm, m + 3, &dir), "timing loop: a step taken twice");

  /* all decisions 0: u = 0 whatever q is, so no step */
  hek_m_timing_start(&tm);
  tm.eq_first = 3000;
  bad = 0;
  for (m = 3000; m < 3600; m++) {
    hand_symbol(&tm, m, (int)((m * 37) % 8193) - 4096, 0, 500);
    hek_m_timing_slot(&tm, m + 2, 10 * (m + 1) + 1);
    if (hek_m_timing_take(&tm, m + 2, &dir)) bad++;
  }
  CHECK(bad == 0 && tm.timing_integ == 0 && tm.timing_pacc == 0,
        "timing loop, decisions 0: %d steps, integ %lld pacc %lld", bad, (long long)tm.timing_integ,
        (long long)tm.timing_pacc);

  /* TIMING_FREEZE holds integ and pacc, and the frozen symbol is still the next one's q[m - 1] */
  hek_m_timing_start(&tm);
  tm.eq_first = 4000;
  tm.timing = 0x0205u;
  for (m = 4000; m < 4257; m++) hand_symbol(&tm, m, m == 4256 ? 9000 : 0, m == 4256, 500);
  /* u = 20000 - 9000 at KI_SHIFT 2 */
  hand_symbol(&tm, 4257, 20000, 1, 500);
  CHECK(tm.timing_integ == 11000 && tm.timing_pacc == 55000, "timing loop, before the freeze: integ %lld pacc %lld",
        (long long)tm.timing_integ, (long long)tm.timing_pacc);
  tm.ctrl = HEK_CTRL_TIMING_FREEZE_MASK;
  hand_symbol(&tm, 4258, -30000, -1, 500);
  CHECK(tm.timing_integ == 11000 && tm.timing_pacc == 55000, "timing loop, frozen: integ %lld pacc %lld",
        (long long)tm.timing_integ, (long long)tm.timing_pacc);
  tm.ctrl = 0;
  /* u = (-1) * 10000 - 1 * (-30000) = 20000, pacc 55000 + 80000 + 31000 passes 2^16 twice, one step */
  hand_symbol(&tm, 4259, 10000, 1, 500);
  hek_m_timing_slot(&tm, 4262, 10 * 4261 + 1);
  CHECK(tm.timing_integ == 31000 && tm.timing_pacc == 166000 - 65536 && hek_m_timing_take(&tm, 4262, &dir) &&
            dir == 0,
        "timing loop, after the freeze: integ %lld pacc %lld", (long long)tm.timing_integ,
        (long long)tm.timing_pacc);

  /* a master runs no loop */
  tm.role = 0;
  hand_symbol(&tm, 4260, 300000, 1, 500);
  hek_m_timing_slot(&tm, 4263, 10 * 4262 + 1);
  CHECK(tm.timing_integ == 31000 && tm.timing_pacc == 100464 && !hek_m_timing_take(&tm, 4263, &dir),
        "timing loop, master: integ %lld pacc %lld", (long long)tm.timing_integ, (long long)tm.timing_pacc);
}

/* The acquisition by hand. KI_SHIFT 4 and KP_SHIFT 2, so pacc takes u * 16
   while the loop acquires and u * 4 once it tracks. Each probe p has d = 1 at
   p - 1 and p + 1 and q = 100 at p, so u is 100 at p and -100 at p + 1, and
   integ is 100 after p and 0 again after p + 1. */
static void test_timing_acquisition(void) {
  static struct hek_model tm;
  static const struct {
    long long p; /* from m_c */
    unsigned timing;
    long long pacc_p;
    long long pacc_next;
    int tracking; /* after p + 1 */
  } probe[] = {
      /* acquiring from m_c: 100 * 16 + 100, then -100 * 16 */
      {280, 0x0402u, 1700, 100, 0},
      /* 1,023 symbols below GATE_THR (300 to 1322), still acquiring; 1323 is at GATE_THR */
      {1323, 0x0402u, 1800, 200, 0},
      /* frozen from 1500 to 1599: nothing moves, and the count goes on */
      {1550, 0x0402u, 200, 200, 0},
      /* 2347 is the 1,024th symbol below GATE_THR from 1324, so p + 1 already tracks: -100 * 4 */
      {2347, 0x0402u, 1900, 1500, 1},
      /* tracking: 100 * 4 + 100 */
      {2350, 0x0402u, 2000, 1600, 1},
      /* KP_SHIFT 5 above KI_SHIFT 4 counts as 4: u * 1 */
      {2410, 0x0405u, 1800, 1700, 1},
      /* an mse above GATE_THR from 2420 leaves the loop tracking */
      {2450, 0x0402u, 2200, 1800, 1},
  };
  const int probes = (int)(sizeof(probe) / sizeof(probe[0]));
  const long long mc = 1000;
  long long k;
  int next = 0;
  int bad = 0;
  int mse_before = 0;

  memset(&tm, 0, sizeof(tm));
  hek_m_init(&tm);
  tm.role = 1;
  tm.eq_first = mc;
  tm.timing = 0x0402u;
  hek_m_timing_start(&tm);
  for (k = 0; k < 2500; k++) {
    long long p = next < probes ? probe[next].p : -10;
    int q = k == p ? 100 : 0;
    int d = k == p - 1 || k == p + 1;
    int mse = k < 300 ? 500 : (k == 1323 ? 439 : (k >= 2420 ? 5000 : 438));
    tm.timing = next < probes ? probe[next].timing : 0x0402u;
    tm.ctrl = k >= 1500 && k < 1600 ? HEK_CTRL_TIMING_FREEZE_MASK : 0u;
    hand_symbol(&tm, mc + k, q, d, mse_before);
    mse_before = mse;
    if (k == p && tm.timing_pacc != probe[next].pacc_p) bad++;
    if (k == p && tm.timing_integ != (tm.ctrl ? 0 : 100)) bad++;
    if (k == p + 1) {
      if (tm.timing_pacc != probe[next].pacc_next || tm.timing_integ != 0 ||
          tm.timing_tracking != probe[next].tracking) {
        bad++;
      }
      if (bad) {
        printf("FAIL detail: probe at m_c + %lld: pacc %lld integ %lld tracking %d, expected pacc %lld then %lld\n",
               p, (long long)tm.timing_pacc, (long long)tm.timing_integ, tm.timing_tracking, probe[next].pacc_p,
               probe[next].pacc_next);
        break;
      }
      next++;
    }
    if (k == 2346 && tm.timing_tracking) bad++;
  }
  CHECK(bad == 0 && next == probes, "acquisition: %d probes of %d by hand, %d wrong", next, probes, bad);

  /* the next attempt acquires again */
  tm.eq_first = 10000;
  hek_m_timing_start(&tm);
  tm.timing = 0x0402u;
  tm.ctrl = 0;
  for (k = 0; k <= 282; k++) hand_symbol(&tm, 10000 + k, k == 280 ? 100 : 0, k == 279 || k == 281, 100);
  CHECK(!tm.timing_tracking && tm.timing_pacc == 100 && tm.timing_integ == 0,
        "acquisition after a new m_c: tracking %d pacc %lld integ %lld", tm.timing_tracking,
        (long long)tm.timing_pacc, (long long)tm.timing_integ);
}

/* A step due from symbol n at a chosen phase-1 strobe cycle, on a model of our
   own with KI_SHIFT 0: u = 20000 later or -20000 earlier, so pacc passes 2^14. */
static void hand_step(struct hek_model *tm, long long n, long long strobe, int earlier) {
  tm->cycle = strobe - 10;
  hek_m_timing_pair(tm, n - 1, 0, 1);
  tm->cycle = strobe;
  hek_m_timing_pair(tm, n, earlier ? -20000 : 20000, 0);
  hek_m_timing_start(tm);
  hek_m_timing_symbol(tm, n);
}

/* the step rule by hand, pair n's phase-1 strobe at cycle 5000 and slot starts placed after it */
static void test_timing_step_rule(void) {
  static struct hek_model tm;
  static const struct {
    const char *name;
    long long start[4]; /* slots n + 1 to n + 4, from the strobe */
    int slot;           /* of the step, from n */
  } cases[] = {
      {"slots of 10 cycles", {1, 11, 21, 31}, 3},
      {"slots of 9 cycles", {1, 10, 19, 28}, 3},
      {"slots of 11 cycles", {1, 12, 23, 34}, 3},
      {"slot n + 2 at 17 cycles", {1, 17, 27, 37}, 3},
      {"slot n + 2 at 18 cycles", {1, 18, 28, 38}, 2},
      {"slot n + 3 at 16 cycles after a slot of 5", {1, 6, 16, 26}, 4},
      {"strobes stopped in slot n + 1", {1, 400, 410, 420}, 2},
  };
  const long long n = 1000;
  const long long strobe = 5000;
  size_t c;
  int dir;
  int first;
  int second;

  memset(&tm, 0, sizeof(tm));
  hek_m_init(&tm);
  tm.role = 1;
  tm.eq_first = 0;
  tm.timing = 0x0000u;
  for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    int got = -1;
    int k;
    hand_step(&tm, n, strobe, 0);
    for (k = 0; k < 4; k++) {
      hek_m_timing_slot(&tm, n + 1 + k, strobe + cases[c].start[k]);
      if (hek_m_timing_take(&tm, n + 1 + k, &dir)) got = got < 0 ? 1 + k : 99;
    }
    CHECK(got == cases[c].slot && dir == 0, "step rule, %s: step in slot n + %d, expected n + %d", cases[c].name,
          got, cases[c].slot);
  }

  /* Symbols n and n + 1 around a slot of 5 cycles: n's step goes out in slot
     n + 4, with the loop on n + 1 run at the start of slot n + 3. */
  hand_step(&tm, n, strobe, 0);
  tm.cycle = strobe + 5;
  /* d[n] = 0, d[n + 1] = 1: u = -20000, integ 0 and pacc 23616 - 20000 */
  hek_m_timing_pair(&tm, n + 1, 0, 1);
  hek_m_timing_slot(&tm, n + 2, strobe + 6);
  hek_m_timing_symbol(&tm, n + 1);
  hek_m_timing_slot(&tm, n + 3, strobe + 16);
  first = hek_m_timing_take(&tm, n + 3, &dir);
  hek_m_timing_slot(&tm, n + 4, strobe + 26);
  second = hek_m_timing_take(&tm, n + 4, &dir);
  CHECK(!first && second && dir == 0 && tm.timing_pacc == 3616 && tm.timing_waiting == 0,
        "step rule, slot of 5 cycles: step in n + 3 %d, in n + 4 %d, pacc %lld, %d waiting", first, second,
        (long long)tm.timing_pacc, tm.timing_waiting);

  /* Both symbols step, so both come due in slot n + 4: the earlier symbol's
     step goes out there and the other is lost. */

  hek_m_timing_start(&tm);
  tm.cycle = strobe - 10;
  hek_m_timing_pair(&tm, n - 1, 0, 1);
  tm.cycle = strobe;
  hek_m_timing_pair(&tm, n, 20000, 1);
  tm.cycle = strobe + 5;
  /* u(n) = 20000 later; u(n + 1) = 1 * (-60000) - (-1) * 20000 = -40000, pacc -36384, earlier */
  hek_m_timing_pair(&tm, n + 1, -60000, -1);
  hek_m_timing_symbol(&tm, n);
  hek_m_timing_slot(&tm, n + 2, strobe + 6);
  hek_m_timing_symbol(&tm, n + 1);
  hek_m_timing_slot(&tm, n + 3, strobe + 16);
  first = hek_m_timing_take(&tm, n + 3, &dir);
  hek_m_timing_slot(&tm, n + 4, strobe + 26);
  second = hek_m_timing_take(&tm, n + 4, &dir);
  CHECK(!first && second && dir == 0 && tm.timing_pacc == -20000 && tm.timing_waiting == 0,
        "step rule, two steps due in slot n + 4: n + 3 %d, n + 4 %d in direction %d, pacc %lld, %d waiting", first,
        second, dir, (long long)tm.timing_pacc, tm.timing_waiting);
  hek_m_timing_slot(&tm, n + 5, strobe + 36);
  CHECK(!hek_m_timing_take(&tm, n + 5, &dir), "step rule: the lost step went out in slot n + 5");
}

/* A slave in CONVERGE whose loop steps earlier from every symbol: KI_SHIFT and
   KP_SHIFT 0 and a precursor of 0.3, which the fixed tap leaves, drive integ to
   its bottom within a few hundred symbols. DATA_THR 0 keeps CONVERGE going.
   Returns m_c. */
static long long slave_stepping(void) {
  const struct eq_setup setup = {.role = 1, .main_tap = 2, .open_check = 1, .agc = 0x012C4010u};
  equalizer_setup(&setup);
  write_reg(HEK_TIMING, 0x0000u);
  write_reg(HEK_MSE_THR, 0x40000000u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  stand_in_probe();
  run_until_phase(4, 4000000);
  far_on = 3;
  far_amplitude = 100.0;
  far_precursor = 0.3;
  run_until_phase(5, 400000);
  CHECK(hek_model_phase() == 5, "stepping slave: no CONVERGE");
  return phase_start[5];
}

/* direction of the step in a slot, -1 for none */
static int step_in(long long slot) {
  long long i;
  int dir = -1;
  for (i = 0; i < step_count && i < STEP_KEEP; i++) {
    if (step_at[i] == slot) dir = dir < 0 ? step_dir[i] : 9;
  }
  return dir;
}

/* Loop steps around slot m of a slave that steps from every symbol, by hand
   from the rule. Slot m starts at cycle S, after the phase-1 strobe of pair
   m - 1 at S - 1, and the strobes come at slot cycles 4 and 9. */
#define NO_STEP 9
static void test_timing_slots(int variant) {
  static const struct {
    const char *name;
    long long length[2]; /* of slots m and m + 1, 0 for any */
    int phase[2];        /* of slots m + 1 and m + 2 */
    int from[6];         /* symbol of the step in slots m - 1 to m + 4, from m */
  } cases[] = {
      /* The extra strobe and the next close pair m at S + 4. The pair of m - 2
         (S - 11) waits for the slot at S + 15, m - 1 (S - 1) and m (S + 4) for
         the one at S + 25, where m - 1 goes out and m is lost. */
      {"extra strobe at slot cycle 2", {5, 10}, {8, 8}, {-4, -3, NO_STEP, -2, -1, NO_STEP}},
      /* The extra strobe closes pair m at S + 6. Slot m + 1 starts at S + 7,
         exactly 18 cycles after the strobe of m - 2, and m - 1 and m wait for
         the slot at S + 25. */
      {"extra strobe at slot cycle 6", {7, 8}, {8, 8}, {-4, -3, -2, NO_STEP, -1, NO_STEP}},
      /* QUIET from m + 1, and the steps due from m - 2 to m go out in it */
      {"START in slot cycle 0 of slot m", {10, 10}, {1, 1}, {-4, -3, -2, -1, 0, NO_STEP}},
      /* Pair m - 1 is the last. Slot m issues the step of m - 3 while the
         strobes are off, and those of m - 2 and m - 1 both wait for slot m + 1,
         the first after the strobes resume, where m - 2 goes out. */
      {"strobes stop at the start of slot m", {0, 10}, {8, 8}, {-4, -3, -2, NO_STEP, NO_STEP, NO_STEP}},
  };
  long long mc = slave_stepping();
  long long m;
  long long s;
  int bad = 0;
  int stepped = 0;
  int dir;
  int k;

  run_to_slot(mc + 1500);
  m = last_slot + 1;
  dir = step_in(m - 2);
  for (s = m - 10; s < m - 1; s++) {
    if (step_in(s) == dir && dir >= 0) stepped++;
  }
  CHECK(stepped == 9, "%s: %d of the 9 slots before m - 1 with a loop step, the case is not met", cases[variant].name,
        stepped);

  run_to_slot(m);
  switch (variant) {
    case 0:
      extra_strobe = cycle + 2;
      break;
    case 1:
      extra_strobe = cycle + 6;
      break;
    case 2:
      write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
      break;
    default:
      strobes_on = 0;
      run(40);
      CHECK(hek_model_phase() == 8, "%s: phase %d without strobes", cases[variant].name, hek_model_phase());
      strobes_on = 1;
      next_strobe = cycle + 3;
      break;
  }
  run_to_slot(m + 6);

  for (k = 0; k < 2; k++) {
    long long length = slot_begin[m + k + 1] - slot_begin[m + k];
    CHECK(cases[variant].length[k] == 0 || length == cases[variant].length[k],
          "%s: slot m + %d lasted %lld cycles, not %lld", cases[variant].name, k, length, cases[variant].length[k]);
    CHECK(slot_phase[m + k + 1] == cases[variant].phase[k], "%s: slot m + %d in phase %d, not %d",
          cases[variant].name, k + 1, slot_phase[m + k + 1], cases[variant].phase[k]);
  }
  for (k = 0; k < 6; k++) {
    int want = cases[variant].from[k] == NO_STEP ? -1 : dir;
    if (step_in(m - 1 + k) != want) {
      printf("FAIL detail: %s: slot m %+d has step %d, expected %d\n", cases[variant].name, k - 1,
             step_in(m - 1 + k), want);
      bad++;
    }
  }
  printf("loop steps, %s: slots m - 1 to m + 4 hold the steps of symbols", cases[variant].name);
  for (k = 0; k < 6; k++) {
    if (cases[variant].from[k] == NO_STEP) {
      printf(" -");
    } else {
      printf(" m%+d", cases[variant].from[k]);
    }
  }
  printf(", direction %d\n", dir);
  CHECK(bad == 0, "%s: %d slots of m - 1 to m + 4 against the rule", cases[variant].name, bad);
}

/* a master on a clean line, up to its first HOLD slot, which is returned */
static long long master_to_hold(unsigned peer, unsigned retries, long long *first_filter) {
  long long p0;
  long long h0;
  start_over();
  offset = 1.0;
  echo[0] = 200.0;
  echo[5] = -90.0;
  far_amplitude = 128.0;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(PEER_ADDR, peer);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (retries << 4));
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  /* filter from L + 32891, 2^10 settling slots, 16 residual blocks, then n + 2 */
  *first_filter = p0 + 1 + 32891;
  h0 = *first_filter + 1024 + 16 * 64 + 1;
  return h0;
}

static int taps_equal(const int *before) {
  int k;
  for (k = 0; k < TAPS; k++) {
    if (hek_model_tap(k) != before[k]) return 0;
  }
  return 1;
}

/* HOLD: silent TX, frozen EC, held DC, loud blocks counted from the first HOLD slot */
static void test_hold(void) {
  long long h0;
  long long first;
  long long mc;
  long long s;
  int before[TAPS];
  int dc;
  long long requests;
  int bad = 0;
  int k;
  int slot;

  /* The far end from the first HOLD slot, one loud block is enough. The noise
     makes the last LOAD residual, which the first HOLD slot would step on,
     nonzero. */
  h0 = master_to_hold(0x00201001u, 1, &first);
  noise = 4.0;
  far_on = 2;
  far_window_add(h0, MAX_SLOTS);
  run_until_phase(9, 4000000);
  CHECK(phase_start[9] == h0, "HOLD at slot %lld, expected %lld", phase_start[9], h0);
  for (k = 0; k < TAPS; k++) before[k] = hek_model_tap(k);
  dc = hek_model_dc();
  requests = tx_requests;
  run_until_phase(5, 100 * 12);
  mc = phase_start[5];
  CHECK(mc == h0 + 65, "CONVERGE %lld slots after HOLD, one block gives 65", mc - h0);
  for (s = h0; s < mc; s++) {
    if (dac[s] != 0 || slot_phase[s] != 9) bad++;
  }
  CHECK(bad == 0, "%d HOLD slots with a symbol or another phase", bad);
  CHECK(tx_requests == requests, "%lld TX requests in HOLD", tx_requests - requests);
  CHECK(hek_model_dc() == dc, "DC moved in HOLD: %d to %d", dc, hek_model_dc());
  CHECK(taps_equal(before), "EC taps changed in HOLD");

  /* The first CONVERGE slot updates with a HOLD residual, and PN symbols are
     still in the lag span, so a real step there would show. The EC's first gear
     gets shift 0 here, so that one step moves a tap by whole LSB and the check
     below does not hang on where the words' fraction bits happen to stand. */
  write_reg(HEK_EC_GEAR, (HEK_EC_GEAR_RESET & ~HEK_GEAR_SHIFT_MASK));
  run_to_slot(mc + 1);
  CHECK(taps_equal(before), "EC taps changed in the first CONVERGE slot");

  /* Slot mc + 1 steps on words (h, h + 1) with h = 2 * (mc - first) mod 8, and
     only lags j >= 64 still see a nonzero symbol (PN from before HOLD). */
  slot = (int)((2 * (mc - first)) % 8);
  run_to_slot(mc + 2);
  bad = 0;
  for (k = 0; k < TAPS; k++) {
    int w = k % 8;
    int allowed = (w == slot || w == (slot + 1) % 8) && k / 2 >= 64;
    if (hek_model_tap(k) != before[k] && !allowed) bad++;
  }
  CHECK(bad == 0, "%d EC taps changed off the head words of slot m_c + 1", bad);
  CHECK(!taps_equal(before), "no EC tap changed in slot m_c + 1");

  /* the timeout does not fire once a loud block has come (block 14, decided at h0 + 961) */
  h0 = master_to_hold(0x00201002u, 1, &first);
  far_on = 2;
  far_window_add(h0 + 14 * 64, MAX_SLOTS);
  run_until_phase(5, 4000000);
  CHECK(phase_start[5] == h0 + 1025, "CONVERGE %lld slots after HOLD, expected 1025",
        phase_start[5] - h0);
  CHECK(slot_phase[h0 + 1024] == 9, "phase %d at h0 + 1024", slot_phase[h0 + 1024]);

  /* no loud block before PEER_TIMEOUT * 1024 slots, the timeout written in HOLD */
  h0 = master_to_hold(0x00204002u, 1, &first);
  far_on = 2;
  far_window_add(h0 + 15 * 64, MAX_SLOTS);
  run_until_phase(9, 4000000);
  run(100);
  write_reg(PEER_ADDR, 0x00201002u);
  run_until_phase(7, 20000 * 12);
  CHECK(phase_start[7] == h0 + 1024, "BACKOFF %lld slots after HOLD, expected 1024",
        phase_start[7] - h0);
  CHECK(hek_model_cause() == 4 && events[2] == 1 && hek_model_retries_left() == 1,
        "HOLD timeout: cause %d, %lld failed attempts, %d retries left", hek_model_cause(),
        events[2], hek_model_retries_left());

  /* HOLD's loud blocks are above RESID_THR, not QUIET_THR, and its timeout
     backs off even with no retry left */
  h0 = master_to_hold(0x00201002u, 0, &first);
  far_on = 2;
  far_window_add(h0, MAX_SLOTS);
  run_until_phase(9, 4000000);
  write_reg(HEK_RESID, 0x007AFFFFu);
  run_until_phase(7, 20000 * 12);
  CHECK(phase_start[7] == h0 + 1024 && hek_model_cause() == 4 && hek_model_retries_left() == 0,
        "HOLD under RESID_THR: BACKOFF %lld slots after HOLD, cause %d, %d retries left",
        phase_start[7] - h0, hek_model_cause(), hek_model_retries_left());

  /* a quiet block after the count started: blocks 2 and 3 loud, block 4 quiet */
  h0 = master_to_hold(0x00204005u, 1, &first);
  far_on = 2;
  far_window_add(h0 + 128, h0 + 256);
  run_until_phase(7, 4000000);
  CHECK(phase_start[7] == h0 + 321, "BACKOFF %lld slots after HOLD, expected 321",
        phase_start[7] - h0);
  CHECK(hek_model_cause() == 4 && hek_model_retries_left() == 0,
        "quiet block in HOLD: cause %d, %d retries left", hek_model_cause(),
        hek_model_retries_left());

  /* a spacing violation in HOLD fails the attempt at the next slot start */
  h0 = master_to_hold(0x00204005u, 1, &first);
  run_until_phase(9, 4000000);
  run(200);
  next_pair_delta = 3;
  s = last_slot;
  run_to_slot(s + 2);
  CHECK(events[6] == 1 && phase_start[7] == strobe_err_slot && phase_start[7] > s &&
            hek_model_cause() == 6 && events[2] == 1,
        "spacing in HOLD: BACKOFF at slot %lld, STROBE_ERR before slot %lld, cause %d",
        phase_start[7], strobe_err_slot, hek_model_cause());
}

/* a slave in QUIET; returns its first QUIET slot with the far end off */
static long long slave_to_quiet(unsigned peer, unsigned timeout) {
  start_over();
  offset = 1.0;
  far_amplitude = 300.0;
  run(50);
  write_reg(HEK_CTRL, 0x00003101u);
  /* a threshold well above the DC loop's settling after a loud run */
  write_reg(HEK_QUIET, (timeout << 24) | 0x00011000u);
  write_reg(PEER_ADDR, peer);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(1, 100);
  far_on = 1;
  return phase_start[1];
}

static void expect_probe(const char *name, long long q0, long long blocks) {
  run_until_phase(2, 80000 * 12);
  CHECK(hek_model_phase() == 2 && phase_start[2] == q0 + 64 * blocks + 1 && events[2] == 0,
        "slave %s: PROBE %lld slots after QUIET, expected %lld, %lld failed attempts", name,
        phase_start[2] - q0, 64 * blocks + 1, events[2]);
}

/* the slave's four QUIET states, with blocks counted from the first QUIET slot */
static void test_slave_quiet(void) {
  long long q0;

  /* one quiet block, 512 loud (2 to 513), two quiet */
  q0 = slave_to_quiet(0x00024224u, 255);
  far_window_add(q0 + 128, q0 + 64 * 514);
  expect_probe("plain", q0, 516);

  /* SLAVE_QUIET 0 acts as 1 */
  q0 = slave_to_quiet(0x00004224u, 255);
  far_window_add(q0 + 128, q0 + 64 * 514);
  expect_probe("SLAVE_QUIET 0", q0, 515);

  /* 511 loud blocks do not arm, a later run of 512 does */
  q0 = slave_to_quiet(0x00024224u, 255);
  far_window_add(q0 + 128, q0 + 64 * 513);
  far_window_add(q0 + 64 * 520, q0 + 64 * 1032);
  expect_probe("511 then 512", q0, 1034);

  /* loud at entry: 600 loud blocks count for nothing until a quiet one */
  q0 = slave_to_quiet(0x00024224u, 255);
  far_window_add(q0, q0 + 64 * 600);
  far_window_add(q0 + 64 * 610, q0 + 64 * 1122);
  expect_probe("loud at entry", q0, 1124);

  /* armed, one quiet block, then loud: a new run of 512 is needed */
  q0 = slave_to_quiet(0x00024224u, 255);
  far_window_add(q0 + 128, q0 + 64 * 514);
  far_window_add(q0 + 64 * 515, q0 + 64 * 1027);
  expect_probe("armed then loud", q0, 1029);

  /* armed, loud blocks before any quiet one keep it armed */
  q0 = slave_to_quiet(0x00024224u, 255);
  far_window_add(q0 + 128, q0 + 64 * 517);
  expect_probe("armed and still loud", q0, 519);

  /* no timeout in SEEK_LOUD: 700 blocks of silence, then a run of 512 */
  q0 = slave_to_quiet(0x00024224u, 40);
  far_window_add(q0 + 64 * 700, q0 + 64 * 1212);
  expect_probe("long wait", q0, 1214);

  /* the timer restarts on entering RUN (block 2, decided at q0 + 193), and a
     slave backs off for one slot */
  q0 = slave_to_quiet(0x00024224u, 1);
  far_window_add(q0 + 128, MAX_SLOTS);
  run_until_phase(7, 3000 * 12);
  CHECK(phase_start[7] == q0 + 193 + 1024 && hek_model_cause() == 1,
        "slave timeout in RUN: BACKOFF %lld slots after QUIET, cause %d", phase_start[7] - q0,
        hek_model_cause());
  run_until_phase(1, 100);
  CHECK(phase_start[1] == q0 + 193 + 1025, "slave BACKOFF lasted %lld slots",
        phase_start[1] - phase_start[7]);

  /* the timeout runs in SEEK_QUIET */
  q0 = slave_to_quiet(0x00024224u, 1);
  far_window_add(q0, MAX_SLOTS);
  run_until_phase(7, 3000 * 12);
  CHECK(phase_start[7] == q0 + 1024 && hek_model_cause() == 1,
        "slave timeout in SEEK_QUIET: BACKOFF %lld slots after QUIET, cause %d",
        phase_start[7] - q0, hek_model_cause());

  /* the master's QUIET_BLOCKS of 0 acts as 1: a loud first block does not pass */
  start_over();
  run(50);
  write_reg(HEK_QUIET, 0x40001000u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(1, 100);
  q0 = phase_start[1];
  far_on = 1;
  far_window_add(q0, q0 + 64);
  expect_probe("(master, QUIET_BLOCKS 0)", q0, 2);
}

/* r[m - i div 2][1 - i mod 2], the input of FFE tap i, zero before m_c */
static int tap_input(long long mc, long long m, int i) {
  long long n = m - i / 2;
  return n < mc ? 0 : eq_r[n][1 - (i & 1)];
}

/* z[m] on the taps of m_c: f[M][19:6] = 4096 and, in slave mode, f[M - 2][19:6] = -384 */
static int start_z(long long mc, long long m, int main_tap, int role) {
  long long sum = 4096LL * tap_input(mc, m, main_tap);
  long long z;
  if (role == 1 && main_tap >= 2) sum -= 384LL * tap_input(mc, m, main_tap - 2);
  z = sum >= 0 ? sum / 4096 : -((-sum + 4095) / 4096);
  return (int)(z > 8191 ? 8191 : (z < -8192 ? -8192 : z));
}

/* master mode: the unit main tap moves to the phase that was stronger over the
   last 256 pairs of the equalizer's hold, 8192 symbols in master mode and 1024
   in slave mode */
static void test_main_tap(int main_tap, int role) {
  long long mc;
  long long a[2] = {0, 0};
  long long n;
  long long m;
  int moved = main_tap;
  int own = 1 - (main_tap & 1);
  int missing = 0;
  int bad = 0;
  const long long hold = role == 0 ? 8192 : 1024;
  const struct eq_setup setup = {.role = role,
                                 .main_tap = main_tap,
                                 .far_amplitude = 100.0,
                                 .open_check = 1,
                                 .agc = 0x012C4010u};

  equalizer_setup(&setup);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  if (role == 1) stand_in_probe();
  run_until_phase(role == 1 ? 4 : 9, 4000000);
  if (role == 0) write_reg(HEK_RESID, 0x00700040u);
  /* phase 0 carries half of two symbols, phase 1 a whole one */
  far_on = far_line(role);
  run_until_phase(5, 4000000);
  mc = phase_start[5];
  run_to_slot(mc + hold + 2);

  for (n = mc + hold - 256; n < mc + hold; n++) {
    if (eq_seen[n] != 3) missing++;
    a[0] += abs(eq_r[n][0]);
    a[1] += abs(eq_r[n][1]);
  }
  CHECK(missing == 0, "%d of pairs m_c + %lld..%lld without both inputs", missing, hold - 256,
        hold - 1);
  if (role == 0 && a[1 - own] > a[own]) moved = main_tap == 15 ? 14 : main_tap + 1;
  printf("main tap %d, role %d: A_0 %lld, A_1 %lld, tap %d from m_c + %lld\n", main_tap, role,
         a[0], a[1], moved, hold);
  CHECK(a[1] > a[0], "main tap %d: the far end is not stronger on phase 1", main_tap);

  for (m = mc; m < mc + hold; m++) {
    if (z_of[m] != start_z(mc, m, main_tap, role)) bad++;
  }
  CHECK(bad == 0, "main tap %d, role %d: %d of z[m_c..m_c + %lld] not on tap %d", main_tap, role,
        bad, hold - 1, main_tap);
  bad = 0;
  for (m = mc + hold; m <= mc + hold + 1; m++) {
    if (z_of[m] != start_z(mc, m, moved, role)) bad++;
  }
  CHECK(bad == 0, "main tap %d, role %d: z[m_c + %lld..%lld] not on tap %d", main_tap, role, hold,
        hold + 1, moved);

  /* the updates driven by err[k] for k - m_c < hold are skipped */
  CHECK(taps_at_start(moved, role), "main tap %d, role %d: taps at m_c + %lld are not those of m_c",
        main_tap, role, hold + 2);
  run_to_slot(mc + hold + 3);
  CHECK(!taps_at_start(moved, role), "main tap %d, role %d: no update from err[m_c + %lld]", main_tap,
        role, hold);
}

/* FFE taps ahead of FFE_MAIN: a slave's keep their m_c values, a master's adapt */
static void test_ffe_precursor(int role, int main_tap) {
  const long long hold = role == 0 ? 8192 : 1024;
  const long long last = hold + 3 + 3000;
  const struct eq_setup setup = {.role = role,
                                 .main_tap = main_tap,
                                 .noise = 2.0,
                                 .far_amplitude = 100.0,
                                 .open_check = 1,
                                 .agc = 0x012C4010u};
  int start[16];
  int moved[16] = {0};
  long long fixed_bad = 0;
  long long mc;
  long long s;
  int started;
  int others = 0;
  int ahead = 0;
  int i;

  equalizer_setup(&setup);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  if (role == 1) stand_in_probe();
  run_until_phase(4, 4000000);
  far_on = far_line(role);
  if (role == 0) hold_threshold();
  run_until_phase(5, 400000);
  CHECK(hek_model_phase() == 5, "FFE rule, role %d, main tap %d: no CONVERGE", role, main_tap);
  mc = phase_start[5];
  run_to_slot(mc + 1);
  started = taps_at_start(main_tap, role);
  for (i = 0; i < 16; i++) start[i] = hek_model_ffe_tap(i);

  for (s = mc + 2; s <= mc + last; s++) {
    run_to_slot(s);
    for (i = 0; i < 16; i++) {
      int f = hek_model_ffe_tap(i);
      if (f != start[i]) moved[i] = 1;
      if (role == 1 && i < main_tap && f != start[i]) fixed_bad++;
    }
  }
  CHECK(hek_model_phase() == 5 || hek_model_phase() == 6, "FFE rule, role %d, main tap %d: phase %d", role,
        main_tap, hek_model_phase());
  CHECK(started, "FFE rule, role %d, main tap %d: taps at m_c are not those of the specification", role, main_tap);
  for (i = 0; i < 16; i++) {
    if (i < main_tap && moved[i]) ahead++;
    if (i >= main_tap && moved[i]) others++;
  }
  printf("FFE rule, role %d, main tap %d: f[0..2] %d %d %d at m_c + %lld, %d taps ahead of the main tap and %d"
         " others moved\n",
         role, main_tap, hek_model_ffe_tap(0), hek_model_ffe_tap(1), hek_model_ffe_tap(2), last, ahead, others);
  CHECK(others >= 4, "FFE rule, role %d, main tap %d: only %d taps from the main tap on adapted", role, main_tap,
        others);
  if (role == 1) {
    CHECK(fixed_bad == 0, "FFE rule, slave, main tap %d: precursor taps moved in %lld tap-slots", main_tap,
          fixed_bad);
  } else {
    /* the reload at m_c + 8192 puts every tap but the main one at 0, and they adapt from there */
    int reloaded = hek_model_ffe_tap(main_tap) != 0 ? main_tap : main_tap + 1;
    int nonzero = 0;
    for (i = 0; i < reloaded; i++) nonzero += hek_model_ffe_tap(i) != 0;
    CHECK(nonzero > 0, "FFE rule, master, main tap %d: no tap ahead of the main tap adapted", main_tap);
  }
}

/* equalizer words at a slot start */
struct eq_words {
  long long slot;
  int ffe[16];
  int dfe[48];
};

static void take_words(struct eq_words *w) {
  int i;
  w->slot = last_slot;
  for (i = 0; i < 16; i++) w->ffe[i] = hek_model_ffe_tap(i);
  for (i = 0; i < 48; i++) w->dfe[i] = hek_model_dfe_tap(i);
}

static int sign_of(long long value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

#define DEFAULT_GEARS 0x0006C4A2u
/* the master's FFE and DFE gear ages count from m_c + 7168 */
#define MASTER_GEAR_START 7168

/* gear 0, 1 or 2 for an age, from the three {DUR, SHIFT} bytes */
static int gear_index(unsigned gears, long long age) {
  long long end0 = 1LL << ((gears >> 4) & 15u);
  long long end1 = end0 + (1LL << ((gears >> 12) & 15u));
  if (age < end0) return 0;
  if (age < end1) return 1;
  return 2;
}

static int gear_of(unsigned gears, long long age) {
  return (int)((gears >> (8 * gear_index(gears, age))) & 15u);
}

/* the FFE update driven by err[k] in the gear of age gear_age, on taps first to 15 */
static void ffe_step(int *f, long long mc, long long k, unsigned gears, long long gear_age, int first) {
  int shift = gear_of(gears, gear_age);
  int i;
  for (i = first; i < 16; i++) {
    long long u = tap_input(mc, k, i);
    long long step = (u < 0 ? -u : u) >> shift;
    f[i] = (int)clamp_signed(f[i] - sign_of(err_of[k]) * sign_of(u) * step, 20, &(long long){0});
  }
}

/* the DFE update driven by err[k] in the gear of age gear_age; dfe[i] is b[i + 1] */
static void dfe_step(int *b, long long mc, long long k, unsigned gears, long long gear_age) {
  int shift = gear_of(gears, gear_age);
  int i;
  for (i = 1; i <= 48; i++) {
    int d = k - i >= mc ? d_of[k - i] : 0;
    b[i - 1] = (int)clamp_signed(b[i - 1] + sign_of(err_of[k]) * d * (256 >> shift), 16,
                                 &(long long){0});
  }
}

static int words_match(const int *a, const int *b, int count) {
  return memcmp(a, b, sizeof(int) * (size_t)count) == 0;
}

/* a master in CONVERGE with the far end on, returning m_c */
static long long master_converging(void) {
  const struct eq_setup setup = {
      .main_tap = 2, .noise = 2.0, .far_amplitude = 100.0, .agc = 0x012C4010u};
  equalizer_setup(&setup);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(9, 4000000);
  far_on = 2;
  run_until_phase(5, 4000);
  return phase_start[5];
}

/* Leaving CONVERGE drops the owed updates: with N the last CONVERGE pair, the
   FFE stops after err[N - 2] and the DFE after err[N - 1]. */
static void test_eq_exit(void) {
  struct eq_words at[6];
  int f[16];
  int b[48];
  long long mc;
  long long n;
  int j;

  /* STOP at a slot boundary */
  mc = master_converging();
  run_to_slot(mc + 9000);
  take_words(&at[0]);
  write_reg(HEK_TRAIN, HEK_TRAIN_STOP_MASK);
  for (j = 1; j < 6; j++) {
    run_to_slot(at[0].slot + j);
    take_words(&at[j]);
  }
  CHECK(phase_start[0] > at[0].slot && phase_start[0] <= at[0].slot + 2,
        "IDLE at slot %lld after slot %lld", phase_start[0], at[0].slot);
  n = phase_start[0] - 1;
  j = (int)(n + 1 - at[0].slot);
  CHECK(err_of[n - 2] != 0 && err_of[n - 1] != 0, "zero errors at the end of CONVERGE");
  memcpy(f, at[j - 1].ffe, sizeof(f));
  memcpy(b, at[j - 1].dfe, sizeof(b));
  ffe_step(f, mc, n - 2, DEFAULT_GEARS, n - 2 - mc - MASTER_GEAR_START, 0);
  dfe_step(b, mc, n - 2, DEFAULT_GEARS, n - 2 - mc - MASTER_GEAR_START);
  CHECK(words_match(f, at[j].ffe, 16) && words_match(b, at[j].dfe, 48),
        "STOP: words at slot N + 1 differ from the update by err[N - 2]");
  dfe_step(b, mc, n - 1, DEFAULT_GEARS, n - 1 - mc - MASTER_GEAR_START);
  CHECK(words_match(f, at[j + 1].ffe, 16) && words_match(b, at[j + 1].dfe, 48),
        "STOP: words at slot N + 2 differ from the DFE update by err[N - 1] alone");
  CHECK(words_match(f, at[j + 2].ffe, 16) && words_match(b, at[j + 2].dfe, 48),
        "STOP: words changed after slot N + 2");

  /* the strobes stop: the DFE update by err[N - 1] lands before FAIL */
  mc = master_converging();
  run_to_slot(mc + 9000);
  take_words(&at[0]);
  n = at[0].slot - 1;
  strobes_on = 0;
  run_until_phase(8, 100);
  CHECK(hek_model_phase() == 8, "no FAIL after the strobes stopped");
  run(100);
  take_words(&at[1]);
  memcpy(f, at[0].ffe, sizeof(f));
  memcpy(b, at[0].dfe, sizeof(b));
  dfe_step(b, mc, n - 1, DEFAULT_GEARS, n - 1 - mc - MASTER_GEAR_START);
  CHECK(words_match(f, at[1].ffe, 16) && words_match(b, at[1].dfe, 48),
        "strobe loss: words differ from the DFE update by err[N - 1] alone");
}

/* Every FFE and DFE update from the end of the equalizer hold through both gear changes,
   against our own update on the observed streams. The master's gear ages count from
   m_c + 7168 and the slave's from m_c. */
static void test_gears(int role) {
  /* FFE: 2048 symbols at shift 3, 1024 at shift 5, then shift 7 */
  const unsigned ffe_gears = 0x0007A5B3u;
  /* DFE: 4096 symbols at shift 1, 512 at shift 3, then shift 5 */
  const unsigned dfe_gears = 0x000593C1u;
  const long long hold = role == 0 ? 8192 : 1024;
  const long long gear_start = role == 0 ? MASTER_GEAR_START : 0;
  const long long last = gear_start + 4096 + 512 + 16;
  const struct eq_setup setup = {.role = role,
                                 .main_tap = 2,
                                 .noise = 2.0,
                                 .far_amplitude = 100.0,
                                 .open_check = 1,
                                 .agc = 0x012C4010u,
                                 .ffe_gears = ffe_gears,
                                 .dfe_gears = dfe_gears};
  struct eq_words before;
  struct eq_words after;
  int f[16];
  int b[48];
  long long moved[2][3] = {{0, 0, 0}, {0, 0, 0}};
  long long wrong_ffe = -1;
  long long wrong_dfe = -1;
  long long mc;
  long long s;

  equalizer_setup(&setup);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  if (role == 1) stand_in_probe();
  run_until_phase(4, 4000000);
  far_on = far_line(role);
  if (role == 0) hold_threshold();
  run_until_phase(5, 400000);
  CHECK(hek_model_phase() == 5, "gears, role %d: no CONVERGE", role);
  mc = phase_start[5];

  /* the update driven by err[k] lands at slot k + 3, the first one at m_c + hold + 3 */
  run_to_slot(mc + hold + 2);
  take_words(&before);
  CHECK(taps_at_start(2, role), "gears, role %d: taps moved inside the hold", role);
  for (s = mc + hold + 3; s <= mc + last + 3; s++) {
    long long k = s - 3;
    int i;
    run_to_slot(s);
    take_words(&after);
    CHECK(after.slot == s, "gears, role %d: words taken at slot %lld, not %lld", role, after.slot,
          s);
    memcpy(f, before.ffe, sizeof(f));
    memcpy(b, before.dfe, sizeof(b));
    /* the slave's precursor taps f[0] and f[1] take no update */
    ffe_step(f, mc, k, ffe_gears, k - mc - gear_start, role == 1 ? 2 : 0);
    dfe_step(b, mc, k, dfe_gears, k - mc - gear_start);
    if (wrong_ffe < 0 && !words_match(f, after.ffe, 16)) wrong_ffe = k - mc;
    if (wrong_dfe < 0 && !words_match(b, after.dfe, 48)) wrong_dfe = k - mc;
    for (i = 0; i < 16; i++) {
      if (f[i] != before.ffe[i]) {
        moved[0][gear_index(ffe_gears, k - mc - gear_start)]++;
        break;
      }
    }
    for (i = 0; i < 48; i++) {
      if (b[i] != before.dfe[i]) {
        moved[1][gear_index(dfe_gears, k - mc - gear_start)]++;
        break;
      }
    }
    before = after;
  }
  CHECK(wrong_ffe < 0, "gears, role %d: FFE words differ after the update by err[m_c + %lld]", role,
        wrong_ffe);
  CHECK(wrong_dfe < 0, "gears, role %d: DFE words differ after the update by err[m_c + %lld]", role,
        wrong_dfe);
  CHECK(moved[0][0] > 0 && moved[0][1] > 0 && moved[0][2] > 0 && moved[1][0] > 0 &&
            moved[1][1] > 0 && moved[1][2] > 0,
        "gears, role %d: not every gear made an update (FFE %lld %lld %lld, DFE %lld %lld %lld)",
        role, moved[0][0], moved[0][1], moved[0][2], moved[1][0], moved[1][1], moved[1][2]);

  printf("gears, role %d: FFE and DFE words checked after err[m_c + %lld] to err[m_c + %lld]\n",
         role, hold, last);

  /* FFE_FREEZE and DFE_FREEZE written in the last cycle of slot k + 2 hold the
     update by err[k], and cleared there they let the next one through */
  if (role == 1) {
    int held;
    int moved_again;
    run(9);
    take_words(&before);
    write_reg(HEK_CTRL, 0x210Du);
    take_words(&after);
    held = words_match(before.ffe, after.ffe, 16) && words_match(before.dfe, after.dfe, 48);
    run(9);
    take_words(&before);
    write_reg(HEK_CTRL, 0x2101u);
    take_words(&after);
    moved_again = !words_match(before.ffe, after.ffe, 16) || !words_match(before.dfe, after.dfe, 48);
    CHECK(held && moved_again && after.slot == before.slot + 1,
          "gears: freeze written in the last cycle of a slot: update held %d, next update made %d", held,
          moved_again);
  }
}

/* line and settings shared by the equalizer hold and MSE gate checks. The AGC code is
   fixed at 19, which puts this far end near the slicer levels. */
static void equalizer_line_setup(int role) {
  const struct eq_setup setup = {.role = role,
                                 .main_tap = 2,
                                 .noise = 2.0,
                                 .far_amplitude = 100.0,
                                 .open_check = 1,
                                 .agc = 0x012C0013u};
  equalizer_setup(&setup);
}

/* A line whose unit main tap already gives a low mse: DATA against our good-symbol count,
   which without the hold term would have reached DATA earlier. */
static void test_data_hold(int role) {
  const long long hold = role == 0 ? 8192 : 1024;
  long long mc;
  long long data;
  long long unheld;

  equalizer_line_setup(role);
  /* With PN_SEED 0x7FFF this master's mse is below DATA_THR long before its
     hold ends, which the check of the hold term needs. With 0x0089 it is not. */
  write_reg(HEK_PN_SEED, 0x7FFFu);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  if (role == 1) stand_in_probe();
  run_until_phase(4, 4000000);
  /* a slave that loads its EC with this far end on starts CONVERGE with a high mse */
  if (role == 0) {
    far_on = 2;
    hold_threshold();
  }
  run_until_phase(5, 400000);
  far_on = far_line(role);
  CHECK(hek_model_phase() == 5, "DATA hold, role %d: no CONVERGE", role);
  mc = phase_start[5];
  run_until_phase(6, 60000 * 10);
  CHECK(hek_model_phase() == 6, "DATA hold, role %d: no DATA, phase %d", role, hek_model_phase());
  data = phase_start[6];
  /* the hold term alone, with a gate that every good symbol passes */
  unheld = expected_entry(mc, 0, data, open_gate, 1).data_slot;
  printf("DATA hold, role %d: DATA at m_c + %lld, without the hold term m_c + %lld, mse %d\n", role,
         data - mc, unheld - mc, hek_model_mse());
  CHECK(data - mc >= hold + 1024 + 2, "DATA hold, role %d: DATA at m_c + %lld", role, data - mc);
  CHECK(data == expected_data(mc, hold, data),
        "DATA hold, role %d: DATA at m_c + %lld, our count gives m_c + %lld", role, data - mc,
        expected_data(mc, hold, data) - mc);
  CHECK(unheld >= 0 && unheld < data,
        "DATA hold, role %d: the line was not good early enough to test the hold term", role);
}

/* MSE gate: startup to CONVERGE on the DATA hold's line with the far end on */
static long long converge_again(int role) {
  if (role == 1) stand_in_probe();
  run_until_phase(4, 4000000);
  if (role == 0) {
    far_on = 2;
    hold_threshold();
  }
  run_until_phase(5, 400000);
  far_on = far_line(role);
  CHECK(hek_model_phase() == 5, "gate, role %d: no CONVERGE, phase %d", role, hek_model_phase());
  return phase_start[5];
}

static long long gate_converging(int role, unsigned data_gate, unsigned converge, unsigned retries) {
  equalizer_line_setup(role);
  write_reg(HEK_CONVERGE, converge);
  write_reg(GATE_ADDR, data_gate);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (retries << HEK_TRAIN_RETRIES_SHIFT));
  return converge_again(role);
}

/* the first activity window end after symbol m */
static long long window_end_after(long long mc, long long m) {
  long long end = mc + 256 * ((m - mc) / 256) + 255;
  return end > m ? end : end + 256;
}

static int gate_bit(void) {
  unsigned mask;
  int ok;
  unsigned value = read_reg(HEK_STATUS, &mask, &ok);
  CHECK(ok && (mask & HEK_STATUS_GATE_EXPIRED_MASK), "GATE_EXPIRED not readable, mask 0x%08x", mask);
  return (value & HEK_STATUS_GATE_EXPIRED_MASK) != 0;
}

/* runs to DATA and checks the entry slot, GATE_EXPIRED and LINK_UP against our count */
static long long gate_entry(const char *name, int role, long long mc, const struct entry_setting *plan,
                            int plans, int expired, long long link_ups) {
  const long long hold = role == 0 ? 8192 : 1024;
  struct entry_outcome want;
  long long data;
  run_until_phase(6, 80000 * 10);
  CHECK(hek_model_phase() == 6, "%s: no DATA, phase %d cause %d", name, hek_model_phase(),
        hek_model_cause());
  data = phase_start[6];
  want = expected_entry(mc, hold, data, plan, plans);
  run(20);
  printf("%s, role %d: wait from m_c + %lld, DATA at m_c + %lld (our count m_c + %lld), GATE_EXPIRED %d\n",
         name, role, want.gate_start - mc, data - mc, want.data_slot - mc, gate_bit());
  CHECK(data == want.data_slot, "%s: DATA at m_c + %lld, our count gives m_c + %lld", name,
        data - mc, want.data_slot - mc);
  CHECK(want.expired == expired, "%s: our count gives GATE_EXPIRED %d, the case needs %d", name,
        want.expired, expired);
  CHECK(hek_model_gate_start() == want.gate_start, "%s: wait from m_c + %lld, our count m_c + %lld",
        name, hek_model_gate_start() - mc, want.gate_start - mc);
  CHECK(gate_bit() == expired, "%s: GATE_EXPIRED %d after DATA entry", name, gate_bit());
  CHECK(events[0] == link_ups, "%s: %lld LINK_UP events, expected %lld", name, events[0], link_ups);
  return data;
}

/* The MSE gate in both roles: a pass on the threshold, a bound that runs out,
   a write during the wait, GATE_EXPIRED across link loss, strobe loss, STOP
   and START, and the CONVERGE timeout held off during a wait. */
static void test_gate(void) {
  struct entry_setting plan[2];
  long long mc;
  long long data;
  long long m0;
  long long x;
  int role;

  /* passes on the reset threshold; the master waits for it */
  for (role = 1; role >= 0; role--) {
    mc = gate_converging(role, HEK_DATA_GATE_RESET, HEK_CONVERGE_RESET, 3);
    data = gate_entry("gate pass", role, mc, reset_entry, 1, 0, 1);
    m0 = hek_model_gate_start();
    if (role == 0) CHECK(data > m0 + 3, "gate pass, role 0: no wait before DATA");
  }

  /* the example of the specification: two windows after m0 = m_c + 2047 */
  plan[0] = reset_entry[0];
  plan[0].data_gate = 0x00020000u;
  mc = gate_converging(1, plan[0].data_gate, HEK_CONVERGE_RESET, 3);
  data = gate_entry("gate bound", 1, mc, plan, 1, 1, 1);
  m0 = hek_model_gate_start();
  CHECK(m0 - mc == 2047 && data - mc == 2562, "gate bound: wait from m_c + %lld, DATA at m_c + %lld",
        m0 - mc, data - mc);

  /* GATE_EXPIRED survives link loss and STOP, and START clears it */
  far_on = 0;
  run_until_phase(0, 4000 * 10);
  run(20);
  CHECK(hek_model_phase() == 0 && hek_model_cause() == 7 && gate_bit() == 1,
        "gate after link loss: phase %d cause %d GATE_EXPIRED %d", hek_model_phase(),
        hek_model_cause(), gate_bit());
  write_reg(HEK_TRAIN, HEK_TRAIN_STOP_MASK);
  run(40);
  CHECK(gate_bit() == 1, "gate: STOP cleared GATE_EXPIRED");
  write_reg(GATE_ADDR, 0x00FF0000u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (3u << HEK_TRAIN_RETRIES_SHIFT));
  run(40);
  CHECK(hek_model_phase() == 1 && gate_bit() == 0, "gate after START: phase %d GATE_EXPIRED %d",
        hek_model_phase(), gate_bit());

  /* START during a wait ends it, and the next CONVERGE counts its bound afresh */
  mc = converge_again(1);
  run_to_slot(mc + 2047 + 700);
  m0 = hek_model_gate_start();
  CHECK(m0 >= mc && hek_model_phase() == 5, "gate: no wait before the START, phase %d",
        hek_model_phase());
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (3u << HEK_TRAIN_RETRIES_SHIFT));
  run(40);
  CHECK(hek_model_phase() == 1 && events[0] == 1 && gate_bit() == 0,
        "gate: START in the wait gave phase %d, %lld LINK_UP", hek_model_phase(), events[0]);
  plan[0].data_gate = 0x00010000u;
  write_reg(GATE_ADDR, plan[0].data_gate);
  mc = converge_again(1);
  data = gate_entry("gate after START", 1, mc, plan, 1, 1, 2);
  m0 = hek_model_gate_start();
  CHECK(data == window_end_after(mc, m0) + 3, "gate after START: DATA at m_c + %lld, m0 m_c + %lld",
        data - mc, m0 - mc);

  /* strobe loss in DATA leaves it set */
  strobes_on = 0;
  run_until_phase(8, 100);
  run(20);
  CHECK(hek_model_phase() == 8 && gate_bit() == 1, "gate after strobe loss: phase %d GATE_EXPIRED %d",
        hek_model_phase(), gate_bit());

  /* the master's bound, and a bound of 0 that runs out at m0 itself */
  plan[0].data_gate = 0x00030000u;
  mc = gate_converging(0, plan[0].data_gate, HEK_CONVERGE_RESET, 3);
  data = gate_entry("gate bound", 0, mc, plan, 1, 1, 1);
  m0 = hek_model_gate_start();
  CHECK(data == window_end_after(mc, window_end_after(mc, window_end_after(mc, m0))) + 3,
        "gate bound, role 0: DATA at m_c + %lld, m0 m_c + %lld", data - mc, m0 - mc);
  plan[0].data_gate = 0x00000000u;
  mc = gate_converging(1, plan[0].data_gate, HEK_CONVERGE_RESET, 3);
  data = gate_entry("gate bound 0", 1, mc, plan, 1, 1, 1);
  CHECK(data == hek_model_gate_start() + 3, "gate bound 0: DATA at m_c + %lld, m0 m_c + %lld",
        data - mc, hek_model_gate_start() - mc);

  /* a write during the wait: window ends already counted stay counted */
  plan[0].data_gate = 0x00FF0000u;
  mc = gate_converging(1, plan[0].data_gate, HEK_CONVERGE_RESET, 3);
  x = mc + 2047 + 3 * 256 + 10;
  run_to_slot(x);
  m0 = hek_model_gate_start();
  CHECK(m0 >= mc && m0 < x - 2 * 256, "gate write: wait from m_c + %lld", m0 - mc);
  plan[1] = plan[0];
  plan[1].from = x - 2 - mc;
  plan[1].data_gate = 0x00020000u;
  write_reg(GATE_ADDR, plan[1].data_gate);
  data = gate_entry("gate write", 1, mc, plan, 2, 1, 1);
  CHECK(data == window_end_after(mc, x - 1) + 3, "gate write: DATA at m_c + %lld, write at m_c + %lld",
        data - mc, x - mc);

  /* one bad symbol ends the wait, and the next wait has a bound of its own */
  {
    struct entry_setting steps[3];
    plan[0].data_gate = 0x00020000u;
    mc = gate_converging(1, plan[0].data_gate, HEK_CONVERGE_RESET, 3);
    x = mc + 2047 + 100;
    run_to_slot(x);
    steps[0] = plan[0];
    steps[1] = plan[0];
    steps[1].from = x - 2 - mc;
    steps[1].mse_thr = 0x40000000u;
    steps[2] = plan[0];
    steps[2].from = x - 1 - mc;
    write_reg(HEK_MSE_THR, steps[1].mse_thr);
    run_to_slot(x + 1);
    write_reg(HEK_MSE_THR, steps[2].mse_thr);
    data = gate_entry("gate bad symbol", 1, mc, steps, 3, 1, 1);
    m0 = hek_model_gate_start();
    CHECK(m0 == x - 2 + 1024 && data == window_end_after(mc, window_end_after(mc, m0)) + 3,
          "gate bad symbol: second wait from m_c + %lld, DATA at m_c + %lld, bad symbol m_c + %lld",
          m0 - mc, data - mc, x - 2 - mc);
  }

  /* the CONVERGE timeout (3,072 slots) falls due in a wait and is held off,
     then comes one slot after a bad symbol ends the wait */
  plan[0].converge = 0x00400A03u;
  plan[0].data_gate = 0x00FF0000u;
  mc = gate_converging(1, plan[0].data_gate, plan[0].converge, 1);
  run_to_slot(mc + 3072 + 20);
  CHECK(hek_model_phase() == 5 && events[2] == 0,
        "gate timeout: phase %d and %lld failed attempts in the wait", hek_model_phase(), events[2]);
  x = mc + 4000;
  run_to_slot(x);
  plan[1] = plan[0];
  plan[1].from = x - 2 - mc;
  plan[1].mse_thr = 0x40000000u;
  write_reg(HEK_MSE_THR, plan[1].mse_thr);
  run_until_phase(7, 100 * 10);
  {
    struct entry_outcome want = expected_entry(mc, 1024, x + 10, plan, 2);
    printf("gate timeout: wait from m_c + %lld, timeout at m_c + %lld (our count m_c + %lld)\n",
           hek_model_gate_start() - mc, phase_start[7] - mc, want.timeout_slot - mc);
    CHECK(hek_model_phase() == 7 && hek_model_cause() == 4 && hek_model_retries_left() == 0,
          "gate timeout: phase %d cause %d retries %d", hek_model_phase(), hek_model_cause(),
          hek_model_retries_left());
    CHECK(phase_start[7] == x + 2 && want.timeout_slot == x + 2 && want.data_slot < 0,
          "gate timeout: at m_c + %lld, our count m_c + %lld, bad symbol m_c + %lld",
          phase_start[7] - mc, want.timeout_slot - mc, x - 2 - mc);
  }

  /* a bound that runs out after the timeout fell due still enters DATA */
  plan[0].data_gate = 0x00080000u;
  mc = gate_converging(1, plan[0].data_gate, plan[0].converge, 1);
  data = gate_entry("gate late bound", 1, mc, plan, 1, 1, 1);
  CHECK(data > mc + 3072 && events[2] == 0, "gate late bound: DATA at m_c + %lld, %lld failed attempts",
        data - mc, events[2]);
}

/* a slot cut short by an extra strobe: no estimate, no update, no TDR result */
/* dc_seed of an attempt from its raw samples and symbols, as the sum pass forms it */
static int seed_reference(long long p0, int conv_latency) {
  long long word[TAPS];
  long long sum_y[2] = {0, 0};
  long long q[2];
  long long n;
  long long seed;
  int k;
  int p;
  memset(word, 0, sizeof(word));
  for (n = conv_latency + 97; n <= conv_latency + 32863; n++) {
    for (p = 0; p < 2; p++) {
      int y = y_of[p0 + n][p];
      sum_y[p] += y;
      for (k = p; k < TAPS; k += 2) {
        word[k] += (long long)y * x_of(p0 + n - 1 - conv_latency - k / 2);
        if (word[k] > (1LL << 27) - 1) word[k] = (1LL << 27) - 1;
        if (word[k] < -(1LL << 27)) word[k] = -(1LL << 27);
      }
    }
  }
  for (p = 0; p < 2; p++) {
    long long t = 0;
    long long d;
    for (k = p; k < TAPS; k += 2) t += word[k] >> 8;
    d = 32672 * sum_y[p] - 256 * t;
    q[p] = (d * 32865 + (1LL << 29)) >> 30;
  }
  seed = (q[0] + q[1] + 128) >> 8;
  if (seed > (1 << 19) - 1) seed = (1 << 19) - 1;
  if (seed < -(1 << 19)) seed = -(1 << 19);
  return (int)seed;
}

/* the DC loop of QUIET over the residuals of slots first to last */
static long long quiet_dc(long long acc, long long first, long long last, int *bad) {
  long long s;
  int p;
  for (s = first; s <= last; s++) {
    if (slot_phase[s] != 1) continue;
    for (p = 0; p < 2; p++) {
      long long dc = acc >> 12;
      if (res_of[s][p] != 256 * fed_y[s][p] - dc) (*bad)++;
      acc += ((long long)res_of[s][p] * 4096) >> 6;
    }
  }
  return acc;
}

/* The load pass takes dc_seed into dc and dc_acc. Cut by an extra strobe, it
   takes nothing, and both residuals of its pair use the old dc. */
static void test_cut_load(void) {
  long long p0;
  long long q0;
  long long load;
  long long acc;
  long long s;
  int seed;
  int dc;
  int bad = 0;
  int p;
  unsigned value;
  unsigned mask;

  /* uncut */
  start_over();
  offset = 2.3;
  noise = 3.0;
  echo[0] = 200.0;
  echo[5] = -90.0;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  load = p0 + latency + 32866;
  run_to_slot(load + 1);
  seed = seed_reference(p0, latency);
  printf("load pass: dc_seed %d (%.4f LSB), offset %.2f\n", seed, seed / 256.0, offset);
  CHECK(hek_model_loaded_slot() == latency + 32866 && hek_model_dc() == seed,
        "uncut load pass: loaded at %lld, dc %d, dc_seed %d", hek_model_loaded_slot(),
        hek_model_dc(), seed);
  for (p = 0; p < 2; p++) {
    CHECK(res_of[load][p] == 256 * y_of[load][p] - seed,
          "uncut load pass, phase %d: res %d, 256 * y - dc_seed is %d", p, res_of[load][p],
          256 * y_of[load][p] - seed);
  }

  /* cut by an extra strobe two cycles into the slot */
  start_over();
  offset = 2.3;
  noise = 3.0;
  echo[0] = 200.0;
  echo[5] = -90.0;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(1, 100);
  q0 = phase_start[1];
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  acc = quiet_dc(0, q0, p0 - 1, &bad);
  dc = (int)(acc >> 12);
  load = p0 + latency + 32866;
  run_to_slot(load - 1);
  CHECK(hek_model_dc() == dc && bad == 0,
        "first QUIET: dc %d, DC loop gives %d, %d residuals off", hek_model_dc(), dc, bad);
  seed = seed_reference(p0, latency);
  CHECK(seed != dc, "dc_seed equals the QUIET dc (%d), so the cut cannot show", seed);
  run_to_slot(load);
  extra_strobe = cycle + 1;
  run_to_slot(load + 1);
  run(20);
  CHECK(hek_model_phase() == 7 && hek_model_cause() == 6 && hek_model_loaded_slot() < 0,
        "cut load pass: phase %d cause %d, loaded at %lld", hek_model_phase(),
        hek_model_cause(), hek_model_loaded_slot());
  value = read_reg(HEK_AGC_DC, &mask, NULL);
  CHECK(hek_model_dc() == dc && ((int)value >> 12) == dc && (mask & HEK_AGC_DC_DC_MASK) != 0,
        "cut load pass: dc %d, HEK_AGC_DC dc %d, expected %d (dc_seed %d)", hek_model_dc(),
        (int)value >> 12, dc, seed);
  for (p = 0; p < 2; p++) {
    CHECK(res_of[load][p] == 256 * fed_y[load][p] - dc,
          "cut load pass, phase %d: res %d, 256 * y - dc is %d", p, res_of[load][p],
          256 * fed_y[load][p] - dc);
  }

  /* dc_acc kept its low bits: the next QUIET goes on from it */
  run_until_phase(1, 200000);
  q0 = phase_start[1];
  s = q0 + 63;
  run_to_slot(s + 1);
  bad = 0;
  quiet_dc(acc, q0, s, &bad);
  CHECK(bad == 0 && (acc & 0xFFF) != 0,
        "next QUIET: %d residuals off the DC loop from the kept dc_acc (low bits 0x%03llx)", bad,
        acc & 0xFFF);
}

static void test_cut_slot(void) {
  long long p0;
  long long cut;
  int before[TAPS];
  int dc;
  int k;
  int p;
  unsigned value;
  unsigned mask;

  /* a LOAD filter slot: both samples without an estimate, the words unchanged */
  start_over();
  offset = 1.0;
  echo[0] = 200.0;
  echo[5] = -90.0;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  cut = p0 + 1 + 32891 + 10;
  run_to_slot(cut);
  for (k = 0; k < TAPS; k++) before[k] = hek_model_tap(k);
  dc = hek_model_dc();
  next_pair_delta = -2;
  run_to_slot(cut + 1);
  run(20);
  CHECK(hek_model_phase() == 7 && hek_model_cause() == 6, "cut slot: phase %d cause %d",
        hek_model_phase(), hek_model_cause());
  CHECK(est_of[cut - 1][0] != 0 && est_of[cut - 1][1] != 0, "no estimate before the cut slot");
  for (p = 0; p < 2; p++) {
    CHECK(est_of[cut][p] == 0 && res_of[cut][p] == 256 * y_of[cut][p] - dc,
          "cut slot, phase %d: est %d res %d, 256 * y - dc is %d", p, est_of[cut][p],
          res_of[cut][p], 256 * y_of[cut][p] - dc);
  }
  CHECK(taps_equal(before), "EC words changed in a cut slot");

  /* the last TDR slot cut: no TDR_DONE, HEK_TDR keeps its reset value */
  start_over();
  offset = 1.0;
  echo[0] = 200.0;
  echo[20] = -90.0;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  run_to_slot(p0 + 1 + 32890);
  next_pair_delta = -2;
  run(200);
  value = read_reg(HEK_TDR, &mask, NULL);
  CHECK(events[4] == 0 && value == 0xFFu && mask == 0xFFFFFFFFu,
        "cut TDR slot: %lld TDR_DONE, HEK_TDR 0x%08x mask 0x%08x", events[4], value, mask);

  /* a cut correlation pass leaves the words undefined until the next attempt's first pass */
  start_over();
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_BACKOFF, 0x4000ACE1u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(3, 20000);
  CHECK(hek_model_ec_defined(), "EC words undefined before any cut");
  run(500);
  next_pair_delta = -2;
  run(200);
  CHECK(!hek_model_ec_defined() && events[2] == 1 && hek_model_cause() == 6,
        "cut correlation pass: defined %d, %lld failed attempts, cause %d", hek_model_ec_defined(),
        events[2], hek_model_cause());
  value = read_reg(HEK_TAIL_GAIN, &mask, NULL);
  CHECK(mask == 0xFFFFFFFFu && value == 0,
        "HEK_TAIL_GAIN 0x%08x mask 0x%08x after a cut correlation pass, k_p stays 0", value, mask);
  run_until_phase(3, 20000);
  value = read_reg(HEK_TAIL_GAIN, &mask, NULL);
  CHECK(mask == 0xFFFFFFFFu && value == 0, "HEK_TAIL_GAIN 0x%08x mask 0x%08x in the next attempt",
        value, mask);
  p0 = phase_start[2];
  run_to_slot(p0 + 1 + 97);
  CHECK(!hek_model_ec_defined(), "EC words defined before the first correlation pass");
  run_to_slot(p0 + 1 + 98);
  CHECK(hek_model_ec_defined(), "EC words still undefined after the first correlation pass");
}

/* echo tail: arithmetic against values worked out by hand from the specification */
static void test_tail_arithmetic(void) {
  static const int xs[7] = {1, 1, -1, 0, -1, -1, 0};
  static const int32_t us[7] = {65536, 129536, 60964, 59535, -7396, -72758, -71053};
  /* r and NORM of every POLE code as the specification's table gives them */
  static const double poles[16] = {0.937500, 0.953125, 0.960938, 0.964844, 0.968750, 0.976563,
                                    0.980469, 0.982422, 0.984375, 0.988281, 0.990234, 0.992188,
                                    0.994141, 0.996094, 0.997070, 0.998047};
  static const int norms[16] = {1984, 1500, 1255, 1132, 1008, 759, 634, 571,
                                508,  382,  318,  255,  191,  128, 96,  64};
  int32_t u = 0;
  int32_t k;
  int32_t w;
  int i;
  int bad = 0;

  /* u on a short sequence at pole 5 (A 6, B 7), and at pole 0 (A 4, no B) */
  for (i = 0; i < 7; i++) {
    u = hek_m_tail_unit_next(u, xs[i], 5);
    if (u != us[i]) bad++;
  }
  CHECK(bad == 0, "u at pole 5 ends at %d, expected -71053", u);
  u = hek_m_tail_unit_next(0, 1, 0);
  u = hek_m_tail_unit_next(u, 1, 0);
  CHECK(u == 126976, "u at pole 0 after two +1: %d, expected 126976", u);

  /* u saturates at both limits (pole 15 settles at 512 symbols, past Q8.16) */
  u = 0;
  for (i = 0; i < 20000; i++) u = hek_m_tail_unit_next(u, 1, 15);
  CHECK(u == 8388607, "u held at +1 by pole 15: %d", u);
  CHECK(hek_m_tail_unit_next(8388607, 1, 15) == 8388607, "u over its top does not stay there");
  for (i = 0; i < 20000; i++) u = hek_m_tail_unit_next(u, -1, 15);
  CHECK(u == -8388608, "u held at -1 by pole 15: %d", u);

  /* v: rounding and saturation */
  CHECK(hek_m_tail_v(65536) == 64 && hek_m_tail_v(1535) == 1 && hek_m_tail_v(1536) == 2,
        "v rounding up: %d %d %d", hek_m_tail_v(65536), hek_m_tail_v(1535), hek_m_tail_v(1536));
  CHECK(hek_m_tail_v(-513) == -1 && hek_m_tail_v(-512) == 0, "v rounding below 0: %d %d",
        hek_m_tail_v(-513), hek_m_tail_v(-512));
  CHECK(hek_m_tail_v(8388607) == 8191 && hek_m_tail_v(-8388608) == -8192, "v limits: %d %d",
        hek_m_tail_v(8388607), hek_m_tail_v(-8388608));

  /* the product sum: first pair, accumulation and both limits of sat32 */
  CHECK(hek_m_tail_product_sum(999, -3, 65536, 1) == -192, "first product");
  CHECK(hek_m_tail_product_sum(1000, -3, 65536, 0) == 808, "second product");
  CHECK(hek_m_tail_product_sum(2147483547LL, 2047, 8388607, 0) == 2147483647LL, "sum over the top");
  CHECK(hek_m_tail_product_sum(-2147483548LL, 2047, -8388608, 0) == -2147483648LL,
        "sum under the bottom");

  /* gain from given sums, 4 * sat24(...), so Q7.18 with the two lowest bits 0.
     P 123456789, C 1000, pole 5: K = 1884, (1884 * 759) >>> 3 = 178744, plus 4000 - 2 * 15 - 2 * 7 */
  k = hek_m_tail_gain(123456789, 1000, 5);
  CHECK(k == 4 * 182700, "gain P 123456789 C 1000 pole 5: %d, expected 4 * 182700", k);
  /* K = -76, (-76 * 759) >>> 3 = -7211, then -4000 + 2 * 16 + 2 * 8 */
  k = hek_m_tail_gain(-5000000, -1000, 5);
  CHECK(k == 4 * -11163, "gain P -5000000 C -1000 pole 5: %d, expected 4 * -11163", k);
  /* K saturates at 8191, (8191 * 759) >>> 3 = 777121 */
  k = hek_m_tail_gain(2147483647LL, 0, 5);
  CHECK(k == 4 * 777121, "gain with K at its top: %d, expected 4 * 777121", k);
  k = hek_m_tail_gain(2147483647LL, 2000000, 0);
  CHECK(k == 33554428, "gain over the top of sat24: %d, expected 4 * (2^23 - 1)", k);
  k = hek_m_tail_gain(-2147483648LL, -2000000, 0);
  CHECK(k == -33554432, "gain under the bottom of sat24: %d, expected -2^25", k);
  bad = 0;
  for (i = -3000; i <= 3000; i += 7) {
    if (hek_m_tail_gain((int64_t)i * 1234567, i * 13, i & 15) & 3) bad++;
  }
  CHECK(bad == 0, "%d loaded gains have a low bit set", bad);

  /* the state takes k >>> 2: v(129536) = 127, 182700 * 127 >>> 6 = 362545 */
  CHECK(hek_m_tail_state_first(730800, 129536) == 362545 && hek_m_tail_state_first(730803, 129536) == 362545,
        "t at the load: %d %d", hek_m_tail_state_first(730800, 129536), hek_m_tail_state_first(730803, 129536));
  /* -44652 and -44651 both give k >>> 2 = -11163, and -11163 * 127 >>> 6 = -22152 */
  CHECK(hek_m_tail_state_first(-44652, 129536) == -22152 && hek_m_tail_state_first(-44651, 129536) == -22152,
        "t at the load, negative k: %d %d", hek_m_tail_state_first(-44652, 129536),
        hek_m_tail_state_first(-44651, 129536));
  /* k = -1 is -1 after the shift, so -127 >>> 6 = -2 */
  CHECK(hek_m_tail_state_first(-1, 129536) == -2 && hek_m_tail_state_first(3, 129536) == 0,
        "t at the load for k -1 and 3: %d %d", hek_m_tail_state_first(-1, 129536),
        hek_m_tail_state_first(3, 129536));
  CHECK(hek_m_tail_state_first(33554428, 8388607) == 134217727, "t load over the top");
  /* decay(362545) at pole 5 = 362545 - 5665 - 2832 = 354048 */
  CHECK(hek_m_tail_state_next(362545, 1, 730800, 5) == 354048 + 182700 &&
            hek_m_tail_state_next(362545, -1, 730800, 5) == 354048 - 182700 &&
            hek_m_tail_state_next(362545, 0, 730800, 5) == 354048 &&
            hek_m_tail_state_next(362545, 1, 730803, 5) == 354048 + 182700 &&
            hek_m_tail_state_next(362545, 1, -1, 5) == 354048 - 1,
        "t recursion: %d %d %d %d %d", hek_m_tail_state_next(362545, 1, 730800, 5),
        hek_m_tail_state_next(362545, -1, 730800, 5), hek_m_tail_state_next(362545, 0, 730800, 5),
        hek_m_tail_state_next(362545, 1, 730803, 5), hek_m_tail_state_next(362545, 1, -1, 5));
  CHECK(hek_m_tail_state_next(134217727, 1, 33554431, 15) == 134217727, "t recursion over the top");
  CHECK(hek_m_tail_state_next(-134217728, -1, 33554431, 15) == -134217728,
        "t recursion under the bottom");

  /* LMS: sign-sign step of 2^(18 - shift) in k and u >>> shift in t */
  hek_m_tail_lms_step(730800, 536749, -7395, 60964, 5, 14, &k, &w);
  CHECK(k == 730800 - 16 && w == 536749 - 3, "LMS at step 14: k %d w %d", k, w);
  hek_m_tail_lms_step(730800, 536749, -7395, 60964, 5, 0, &k, &w);
  CHECK(k == 730800 - 262144 && w == 536749 - 60964, "LMS at step 0: k %d w %d", k, w);
  hek_m_tail_lms_step(730800, 536749, -7395, 60964, 0, 3, &k, &w);
  CHECK(k == 730800 && w == 536749, "LMS with a zero residual: k %d w %d", k, w);
  /* -72757 >>> 4 = -4548 */
  hek_m_tail_lms_step(100, 1000, 5, -72757, 7, 4, &k, &w);
  CHECK(k == 100 + 16384 && w == 1000 - 4548, "LMS with a negative u: k %d w %d", k, w);
  hek_m_tail_lms_step(0, -134217718, 1, -8388608, 1, 0, &k, &w);
  CHECK(k == 262144 && w == -134217728, "LMS t under the bottom: k %d w %d", k, w);

  /* the pole table against r and NORM of the specification */
  bad = 0;
  for (i = 0; i < 16; i++) {
    double a = ldexp(1.0, -hek_tail_poles[i].a) + (hek_tail_poles[i].b ? ldexp(1.0, -hek_tail_poles[i].b) : 0.0);
    double r = 1.0 - a;
    if (fabs(r - poles[i]) > 1e-6 || hek_tail_poles[i].norm != norms[i] ||
        fabs(16384.0 * (1.0 - r * r) - norms[i]) > 0.5) {
      printf("pole %d: A %d B %d r %.6f NORM %d, table r %.6f NORM %d\n", i, hek_tail_poles[i].a,
             hek_tail_poles[i].b, r, hek_tail_poles[i].norm, poles[i], norms[i]);
      bad++;
    }
  }
  CHECK(bad == 0, "%d pole table entries differ", bad);
}

/* our own unit state from the specification: warm at L + 96 from the PN of the seed */
static int32_t tail_unit_ours[MAX_SLOTS];

/* z - round(z / 2^a) - round(z / 2^b), halves rounded up */
static int32_t our_decay(int32_t z, int a, int b) {
  int64_t value = (int64_t)z - (int64_t)floor(ldexp((double)z, -a) + 0.5);
  if (b != 0) value -= (int64_t)floor(ldexp((double)z, -b) + 0.5);
  return (int32_t)value;
}

static int32_t our_sat(int64_t value, int bits) {
  int64_t top = ((int64_t)1 << (bits - 1)) - 1;
  if (value > top) return (int32_t)top;
  if (value < -top - 1) return (int32_t)(-top - 1);
  return (int32_t)value;
}

static void our_units(long long p0, unsigned seed, int a, int b, long long last) {
  int period[32767];
  unsigned state = seed;
  int32_t u = 0;
  long long n;
  int m;
  for (m = 0; m < 32767; m++) period[m] = pn_reference(&state);
  for (m = 32767 - 512; m < 32767; m++) u = our_sat((int64_t)our_decay(u, a, b) + period[m] * 65536, 24);
  tail_unit_ours[p0 + latency + 96] = u;
  for (n = latency + 97; p0 + n <= last && p0 + n < MAX_SLOTS; n++) {
    u = our_sat((int64_t)our_decay(u, a, b) + x_of(p0 + n - 97 - latency) * 65536, 24);
    tail_unit_ours[p0 + n] = u;
  }
}

static int32_t our_v(int32_t u) { return our_sat((int64_t)floor((u + 512) / 1024.0), 14); }

/* our LMS step of the tail from the specification: shift = min(TAIL_STEP, 18),
   k in 26 bits, and no correction of t when k's step is clipped */
static void our_tail_lms(int32_t k, int32_t t, int32_t u_previous, int32_t u, int32_t res, int step,
                         int32_t *k_next, int32_t *w) {
  int shift = step > 18 ? 18 : step;
  int sigma = ((res > 0) - (res < 0)) * ((u_previous > 0) - (u_previous < 0));
  int64_t exact = (int64_t)k + sigma * (int64_t)ldexp(1.0, 18 - shift);
  *k_next = our_sat(exact, 26);
  if (*k_next != exact) {
    *w = t;
  } else {
    *w = our_sat((int64_t)t + sigma * (int64_t)floor(ldexp((double)u, -shift)), 28);
  }
}

/* TAIL_STEP 16 to 31, k's 26-bit limits with the clipped step, and the readback
   of bits 25 to 10 */
static void test_tail_step_rule(void) {
  static const struct {
    int32_t k;
    int32_t t;
    int32_t u_previous;
    int32_t u;
    int32_t res;
    int step;
    int32_t k_expected;
    int32_t w_expected;
    const char *what;
  } cases[] = {
      /* u = 5000000: u >>> 16 = 76, >>> 17 = 38, >>> 18 = 19 */
      {1000, 20000, 9, 5000000, 3, 16, 1004, 20076, "step 16"},
      {1000, 20000, 9, 5000000, 3, 17, 1002, 20038, "step 17"},
      {1000, 20000, 9, 5000000, 3, 18, 1001, 20019, "step 18"},
      {1000, 20000, 9, 5000000, 3, 19, 1001, 20019, "step 19 as 18"},
      {1000, 20000, 9, 5000000, 3, 31, 1001, 20019, "step 31 as 18"},
      {1000, 20000, -9, 5000000, 3, 31, 999, 19981, "step 31 as 18, sigma -1"},
      /* the top, 2^25 - 1: every step up is clipped and leaves t */
      {33554431, 1000, 1, 70000, 1, 0, 33554431, 1000, "top, step 0"},
      {33554431, 1000, 1, 70000, 1, 18, 33554431, 1000, "top, step 18"},
      {33554431, 1000, 1, 70000, 1, 31, 33554431, 1000, "top, step 31"},
      {33554431, 1000, 1, 70000, -1, 18, 33554430, 1000, "top, step 18 down"},
      /* the load's largest value 2^25 - 4: a step of 4 is clipped to 3 and leaves t */
      {33554428, 1000, 1, 300000, 1, 16, 33554431, 1000, "load top, step 16"},
      {33554428, 1000, 1, 300000, 1, 17, 33554430, 1002, "load top, step 17"},
      {33554427, 1000, 1, 300000, 1, 16, 33554431, 1004, "one below the load top, step 16"},
      /* the bottom, -2^25 */
      {-33554432, 1000, 1, 70000, -1, 18, -33554432, 1000, "bottom, step 18"},
      {-33554432, 1000, 1, -70000, 1, 18, -33554431, 999, "bottom, step 18 up"},
      {-33554430, 1000, 1, 300000, -1, 17, -33554432, 998, "two above the bottom, step 17"},
      {-33554430, 1000, 1, 300000, -1, 16, -33554432, 1000, "two above the bottom, step 16"},
      {-33554432, 1000, 1, 70000, -1, 0, -33554432, 1000, "bottom, step 0"},
  };
  size_t i;
  int32_t k;
  int32_t w;
  int32_t k_ours;
  int32_t w_ours;
  int bad = 0;

  CHECK(hek_m_tail_shift(0) == 0 && hek_m_tail_shift(16) == 16 && hek_m_tail_shift(17) == 17 &&
            hek_m_tail_shift(18) == 18 && hek_m_tail_shift(19) == 18 && hek_m_tail_shift(31) == 18,
        "shift of TAIL_STEP 0, 16, 17, 18, 19, 31: %d %d %d %d %d %d", hek_m_tail_shift(0),
        hek_m_tail_shift(16), hek_m_tail_shift(17), hek_m_tail_shift(18), hek_m_tail_shift(19),
        hek_m_tail_shift(31));
  for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    hek_m_tail_lms_step(cases[i].k, cases[i].t, cases[i].u_previous, cases[i].u, cases[i].res, cases[i].step,
                        &k, &w);
    our_tail_lms(cases[i].k, cases[i].t, cases[i].u_previous, cases[i].u, cases[i].res, cases[i].step,
                 &k_ours, &w_ours);
    CHECK(k == cases[i].k_expected && w == cases[i].w_expected && k_ours == k && w_ours == w,
          "tail LMS, %s: k %d w %d, by hand %d %d, our rule %d %d", cases[i].what, k, w, cases[i].k_expected,
          cases[i].w_expected, k_ours, w_ours);
  }

  /* every step from 0 to 31 against our rule, at both limits and inside */
  for (i = 0; i < 32 * 6; i++) {
    static const int32_t gains[6] = {33554431, 33554428, 5, -1, -33554430, -33554432};
    int step = (int)(i % 32);
    int32_t gain = gains[i / 32];
    int sign;
    for (sign = -1; sign <= 1; sign++) {
      hek_m_tail_lms_step(gain, -5000, 1, -123457, sign, step, &k, &w);
      our_tail_lms(gain, -5000, 1, -123457, sign, step, &k_ours, &w_ours);
      if (k != k_ours || w != w_ours) bad++;
    }
  }
  CHECK(bad == 0, "%d LMS steps over TAIL_STEP 0 to 31 differ from our rule", bad);

  /* bits 25 to 10: 4 * 0x012345 reads 0x0123, -1 reads 0xFFFF */
  CHECK(hek_m_tail_gain_read(4 * 0x012345, -1) == 0xFFFF0123u, "readback of 4 * 0x012345 and -1: 0x%08x",
        hek_m_tail_gain_read(4 * 0x012345, -1));
  CHECK(hek_m_tail_gain_read(33554428, -33554432) == 0x80007FFFu &&
            hek_m_tail_gain_read(1023, 1024) == 0x00010000u &&
            hek_m_tail_gain_read(-1024, -1025) == 0xFFFEFFFFu,
        "readback at the limits and around one LSB: 0x%08x 0x%08x 0x%08x",
        hek_m_tail_gain_read(33554428, -33554432), hek_m_tail_gain_read(1023, 1024),
        hek_m_tail_gain_read(-1024, -1025));
}

/* The load with a one-pole tail beyond the span: every step from the raw samples
   in our own code, then the estimate of the first filter pairs with the EC frozen */
static void test_tail_load(void) {
  const int a = 6;
  const int b = 7;
  const int norm = 759;
  long long p0;
  long long n;
  long long first;
  int64_t r_sum[TAPS];
  int64_t s_sum[2] = {0, 0};
  int64_t c[2];
  int64_t products[2] = {0, 0};
  int32_t k[2];
  int32_t t[2];
  int tap[TAPS];
  int bad_taps = 0;
  int bad_est = 0;
  int p;
  int j;
  unsigned value;
  unsigned mask;

  start_over();
  offset = 3.7;
  noise = 2.0;
  echo[0] = 310.0;
  echo[1] = -150.5;
  echo[2] = 80.25;
  echo[3] = 41.75;
  for (j = 4; j < TAPS; j++) echo[j] = 40.0 * exp(-0.02 * j) * (j % 2 ? -1.0 : 1.0);
  tail_echo_pole = 0.976;
  tail_echo[0] = 2.6;
  tail_echo[1] = -2.1;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(HEK_CTRL, 0x00003102u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  first = p0 + latency + 32891;

  /* u starts warm at L + 96 from the period's last 512 symbols */
  our_units(p0, HEK_PN_SEED_RESET, a, b, p0 + latency + 96);
  run_to_slot(p0 + latency + 96);
  CHECK(hek_model_tail_unit() == tail_unit_ours[p0 + latency + 96], "warm u %d, ours %d",
        hek_model_tail_unit(), tail_unit_ours[p0 + latency + 96]);
  {
    unsigned state = 0x0089u;
    int period[32767];
    int32_t u = 0;
    int m;
    for (m = 0; m < 32767; m++) period[m] = pn_reference(&state);
    for (m = 32767 - 512; m < 32767; m++) u = our_sat((int64_t)our_decay(u, 9, 10) + period[m] * 65536, 24);
    CHECK(hek_m_tail_unit_warm(0x0089u, 14) == u, "warm u for PN_SEED 0x0089 at pole 14: %d, ours %d",
          hek_m_tail_unit_warm(0x0089u, 14), u);
    /* a PN_SEED of 0 sends the sequence of state 0x4000 */
    state = 0x4000u;
    u = 0;
    for (m = 0; m < 32767; m++) period[m] = pn_reference(&state);
    for (m = 32767 - 512; m < 32767; m++) u = our_sat((int64_t)our_decay(u, 6, 7) + period[m] * 65536, 24);
    CHECK(hek_m_tail_unit_warm(0, 5) == u && hek_m_tail_unit_warm(0x4000u, 5) == u,
          "warm u for PN_SEED 0 %d and 0x4000 %d, ours from 0x4000 %d", hek_m_tail_unit_warm(0, 5),
          hek_m_tail_unit_warm(0x4000u, 5), u);
  }
  run_to_slot(first + 300);

  /* correlation, sums and load of the taps */
  for (j = 0; j < TAPS; j++) r_sum[j] = 0;
  for (n = latency + 97; n <= latency + 32863; n++) {
    for (p = 0; p < 2; p++) {
      int y = y_of[p0 + n][p];
      for (j = 0; j < 96; j++) r_sum[2 * j + p] += (int64_t)y * x_of(p0 + n - 1 - latency - j);
      s_sum[p] += y;
    }
  }
  for (p = 0; p < 2; p++) {
    int64_t t_sum = 0;
    int64_t d;
    int64_t q;
    for (j = 0; j < 96; j++) t_sum += (int64_t)floor(r_sum[2 * j + p] / 256.0);
    d = 32672 * s_sum[p] - 256 * t_sum;
    q = (int64_t)floor(((double)d * 32865.0 + 536870912.0) / 1073741824.0);
    c[p] = s_sum[p] - q;
  }
  for (j = 0; j < TAPS; j++) {
    int64_t word = 2 * (r_sum[j] + c[j & 1]);
    tap[j] = (int)floor(word / 256.0);
    if (tap[j] != hek_model_tap(j)) bad_taps++;
  }
  CHECK(bad_taps == 0, "%d loaded taps differ from our load", bad_taps);

  /* unit state, products and gain */
  our_units(p0, HEK_PN_SEED_RESET, a, b, first + 300);
  CHECK(hek_model_tail_unit() == tail_unit_ours[last_slot], "u at slot %lld: %d, ours %d",
        last_slot - p0, hek_model_tail_unit(), tail_unit_ours[last_slot]);
  for (n = latency + 97; n <= latency + 32863; n++) {
    for (p = 0; p < 2; p++) products[p] += (int64_t)y_of[p0 + n][p] * our_v(tail_unit_ours[p0 + n]);
  }
  for (p = 0; p < 2; p++) {
    int64_t big_k = (int64_t)floor((products[p] + 32768.0) / 65536.0);
    int64_t gain;
    if (big_k > 8191) big_k = 8191;
    if (big_k < -8192) big_k = -8192;
    gain = (int64_t)floor(big_k * norm / 8.0) + 4 * c[p] - 2 * (int64_t)floor(c[p] / 64.0) -
           2 * (int64_t)floor(c[p] / 128.0);
    k[p] = 4 * our_sat(gain, 24);
    CHECK(hek_model_tail_gain(p) == k[p] && (hek_model_tail_gain(p) & 3) == 0,
          "k_%d %d, ours %d (P %lld, C %lld)", p, hek_model_tail_gain(p), k[p], (long long)products[p],
          (long long)c[p]);
    CHECK(fabs(k[p] / 262144.0 - tail_echo[p]) < 0.01 * fabs(tail_echo[p]) + 0.02,
          "k_%d is %.4f LSB for a tail of %.4f LSB at pole %.4f", p, k[p] / 262144.0, tail_echo[p],
          tail_echo_pole);
  }
  printf("tail load: k %.4f %.4f LSB (twin %.4f %.4f) for a tail of %.2f %.2f LSB (pole %.3f, model pole 0.9766)\n",
         k[0] / 262144.0, k[1] / 262144.0, hek_twin_echo_tail_gain(0), hek_twin_echo_tail_gain(1),
         tail_echo[0], tail_echo[1], tail_echo_pole);
  for (p = 0; p < 2; p++) {
    CHECK(fabs(hek_twin_echo_tail_gain(p) - k[p] / 262144.0) < 0.002 * fabs(tail_echo[p]) + 0.002,
          "twin k_%d %.4f LSB, model %.4f LSB", p, hek_twin_echo_tail_gain(p), k[p] / 262144.0);
  }
  value = read_reg(HEK_TAIL_GAIN, &mask, NULL);
  CHECK(mask == 0xFFFFFFFFu &&
            value == (((unsigned)floor(k[0] / 1024.0) & 0xFFFFu) | (((unsigned)floor(k[1] / 1024.0) & 0xFFFFu) << 16)),
        "HEK_TAIL_GAIN 0x%08x mask 0x%08x", value, mask);

  /* the state from pair L + 32870 and the estimate of the first filter pairs */
  for (p = 0; p < 2; p++) {
    t[p] = our_sat((int64_t)floor(floor(k[p] / 4.0) * our_v(tail_unit_ours[p0 + latency + 32870]) / 64.0), 28);
  }
  for (n = latency + 32871; p0 + n <= first + 255; n++) {
    for (p = 0; p < 2; p++) {
      t[p] = our_sat((int64_t)our_decay(t[p], a, b) + (int64_t)x_of(p0 + n - 97 - latency) * (int64_t)floor(k[p] / 4.0),
                     28);
      if (p0 + n >= first) {
        int64_t sum = 0;
        for (j = 0; j < 96; j++) sum += (int64_t)tap[2 * j + p] * x_of(p0 + n - 1 - latency - j);
        if (est_of[p0 + n][p] != sum + (int64_t)floor(t[p] / 256.0)) bad_est++;
      }
    }
  }
  CHECK(bad_est == 0, "%d estimates of the first 256 filter pairs differ from ours", bad_est);
  hek_model_erle_start();
  hek_twin_measure_start();
  run_to_slot(first + 556);
  printf("tail load: ERLE over 256 pairs with the EC frozen %.2f dB, twin %.2f dB\n",
         hek_model_erle_db(), hek_twin_erle_db());
  CHECK(hek_model_erle_db() >= 45.0 && hek_twin_erle_db() >= 45.0, "ERLE with the tail %.2f dB, twin %.2f dB",
        hek_model_erle_db(), hek_twin_erle_db());
  CHECK(hek_model_tail_state(0) == t[0] || last_slot != first + 255, "t_0 %d, ours %d",
        hek_model_tail_state(0), t[0]);
}

/* the tail's LMS in CONVERGE, slot by slot against our rule, with EC_FREEZE,
   TAIL_STEP changes (16 to 31 among them), 9 and 11-cycle slots and a cut slot;
   then TAIL_EN 0 and the fields taken at QUIET entry */
static void test_tail_lms(void) {
  const int a = 6;
  const int b = 7;
  long long p0;
  long long mc;
  long long s;
  int32_t k[2];
  int32_t t[2];
  int step = 14;
  int frozen = 0;
  int updates = 0;
  int frozen_slots = 0;
  int bad = 0;
  int nine = 0;
  int eleven = 0;
  int p;
  unsigned value;
  unsigned mask;

  start_over();
  offset = -2.2;
  noise = 2.0;
  echo[0] = 250.0;
  echo[1] = -120.0;
  echo[7] = 30.0;
  tail_echo_pole = 0.97;
  tail_echo[0] = 1.5;
  tail_echo[1] = 0.8;
  run(50);
  write_reg(HEK_QUIET, 0x40010010u);
  write_reg(PEER_ADDR, 0x00204001u);
  write_reg(HEK_CONVERGE, 0x00400AFFu);
  write_reg(HEK_TAIL, 0x0000A105u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(2, 20000);
  p0 = phase_start[2];
  run_until_phase(9, 4000000);
  far_on = 2;
  far_amplitude = 200.0;
  run_until_phase(5, 400000);
  mc = phase_start[5];
  our_units(p0, HEK_PN_SEED_RESET, a, b, mc);
  step = 10;
  for (p = 0; p < 2; p++) {
    k[p] = hek_model_tail_gain(p);
    t[p] = hek_model_tail_state(p);
  }

  /* each slot s from m_c: the update uses pair s - 1 and shows from slot s + 1 */
  for (s = mc; s < mc + 3000; s++) {
    int update;
    long long offset_slot = s - mc;
    if (offset_slot == 1000) {
      write_reg(HEK_CTRL, 0x00003102u);
      frozen = 1;
    } else if (offset_slot == 1300) {
      write_reg(HEK_CTRL, 0x00003100u);
      frozen = 0;
    } else if (offset_slot == 1800) {
      write_reg(HEK_TAIL, 0x00006105u);
      step = 6;
    } else if (offset_slot == 2200) {
      write_reg(HEK_TAIL, 0x00010105u);
      step = 16;
    } else if (offset_slot == 2400) {
      write_reg(HEK_TAIL, 0x00012105u);
      step = 18;
    } else if (offset_slot == 2550) {
      write_reg(HEK_TAIL, 0x00013105u);
      step = 19;
    } else if (offset_slot == 2700) {
      write_reg(HEK_TAIL, 0x0001F105u);
      step = 31;
    } else if (offset_slot == 2850) {
      write_reg(HEK_TAIL, 0x00011105u);
      step = 17;
    }
    if (offset_slot >= 2000 && offset_slot % 7 == 3) {
      next_pair_delta = offset_slot % 2 ? -1 : 1;
      if (next_pair_delta < 0) nine++;
      else eleven++;
    }
    tail_unit_ours[s + 1] =
        our_sat((int64_t)our_decay(tail_unit_ours[s], a, b) + x_of(s + 1 - 97 - latency) * 65536, 24);
    update = s > mc && (slot_phase[s - 1] == 5 || slot_phase[s - 1] == 6) && !frozen;
    if (frozen) frozen_slots++;
    for (p = 0; p < 2; p++) {
      int sigma = 0;
      int32_t w = t[p];
      if (update) {
        int r = res_of[s - 1][p];
        int32_t up = tail_unit_ours[s - 1];
        sigma = (r > 0) - (r < 0);
        sigma *= (up > 0) - (up < 0);
        our_tail_lms(k[p], t[p], up, tail_unit_ours[s], r, step, &k[p], &w);
        if (sigma != 0) updates++;
      }
      t[p] = our_sat((int64_t)our_decay(w, a, b) + (int64_t)x_of(s + 1 - 97 - latency) * (int64_t)floor(k[p] / 4.0),
                     28);
    }
    run_to_slot(s + 1);
    for (p = 0; p < 2; p++) {
      if (hek_model_tail_gain(p) != k[p] || hek_model_tail_state(p) != t[p]) bad++;
    }
    if (bad > 0) {
      printf("tail LMS: first difference at slot m_c + %lld: k %d %d (ours %d %d), t %d %d (ours %d %d)\n",
             offset_slot + 1, hek_model_tail_gain(0), hek_model_tail_gain(1), k[0], k[1],
             hek_model_tail_state(0), hek_model_tail_state(1), t[0], t[1]);
      break;
    }
  }
  CHECK(bad == 0, "the tail's LMS differs from ours");
  CHECK(updates > 1000 && frozen_slots == 300 && nine > 0 && eleven > 0,
        "%d updates, %d frozen slots, %d 9-cycle and %d 11-cycle slots", updates, frozen_slots,
        nine, eleven);
  printf("tail LMS: %d steps checked over 3000 slots, 300 frozen, %d 9-cycle and %d 11-cycle slots, k %.4f %.4f LSB\n",
         updates, nine, eleven, k[0] / 262144.0, k[1] / 262144.0);
  value = read_reg(HEK_TAIL_GAIN, &mask, NULL);
  CHECK(mask == 0xFFFFFFFFu &&
            value == (((unsigned)floor(k[0] / 1024.0) & 0xFFFFu) | (((unsigned)floor(k[1] / 1024.0) & 0xFFFFu) << 16)),
        "HEK_TAIL_GAIN 0x%08x mask 0x%08x in CONVERGE", value, mask);

  /* a cut slot updates nothing, and k keeps its value after the failure */
  s = last_slot;
  next_pair_delta = -2;
  run_to_slot(s + 1);
  run_to_slot(s + 2);
  CHECK(hek_model_phase() == 7 && hek_model_tail_gain(0) == k[0] && hek_model_tail_gain(1) == k[1],
        "after a cut CONVERGE slot: phase %d, k %d %d, before %d %d", hek_model_phase(),
        hek_model_tail_gain(0), hek_model_tail_gain(1), k[0], k[1]);

  /* TAIL_EN is taken at QUIET entry: written to 0 in PROBE, the tail still runs */
  far_on = 0;
  run_until_phase(2, 400000);
  CHECK(hek_model_tail_gain(0) == 0 && hek_model_tail_gain(1) == 0, "k not cleared at slot 0");
  write_reg(HEK_TAIL, 0x0000E005u);
  run_until_phase(4, 4000000);
  run_to_slot(phase_start[2] + latency + 32900);
  CHECK(hek_model_tail_gain(0) != 0 && hek_model_tail_state(0) != 0,
        "TAIL_EN written in PROBE changed the attempt: k %d t %d", hek_model_tail_gain(0),
        hek_model_tail_state(0));

  /* the next attempt takes TAIL_EN 0: k and t stay 0 into CONVERGE, on a line
     without a tail, which would fail the residual check here */
  tail_echo[0] = 0.0;
  tail_echo[1] = 0.0;
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK | (1u << 4));
  run_until_phase(9, 4000000);
  far_on = 2;
  run_until_phase(5, 400000);
  run(5000);
  CHECK(hek_model_phase() == 5 && hek_model_tail_gain(0) == 0 && hek_model_tail_gain(1) == 0 &&
            hek_model_tail_state(0) == 0 && hek_model_tail_state(1) == 0,
        "TAIL_EN 0: phase %d, k %d %d, t %d %d", hek_model_phase(), hek_model_tail_gain(0),
        hek_model_tail_gain(1), hek_model_tail_state(0), hek_model_tail_state(1));
}

/* The slave's reload half a symbol over, worked out from the rule. The slave
   hears the far end of far_line() with a main tap on either phase, or with
   mode 4 the same symbol on both phases. */
#define RELOAD_AT 4096
#define RELOAD_HOLD 5120
#define RELOAD_MSE 4092
#define RELOAD_WINDOW 256

enum reload_case {
  RELOAD_DONE,
  RELOAD_MSE_AT_LOSS,
  RELOAD_TAP_15,
  RELOAD_TIE,
  RELOAD_MASTER,
  RELOAD_DATA_AT_4095,
  RELOAD_DATA_AT_4096,
  RELOAD_FROZEN,
  RELOAD_WINDOW_EDGES
};

static const struct {
  const char *name;
  int role;
  int main_tap;
  int far_mode;
  int loss_below; /* LOSS_THR is the mse after m_c + 4092 less this */
  int data_slot;  /* DATA entry expected there, or 0 for none */
  int reload;
} reload_cases[] = {
    {"reload", 1, 3, 3, 1, 0, 1},
    {"mse at LOSS_THR", 1, 3, 3, 0, 0, 0},
    {"FFE_MAIN 15", 1, 15, 3, 1, 0, 1},
    {"tie", 1, 3, 4, 1, 0, 0},
    {"master", 0, 3, 2, 1, 0, 0},
    {"pair m_c + 4095 in DATA", 1, 3, 3, 1, RELOAD_AT - 1, 0},
    {"DATA from pair m_c + 4096", 1, 3, 3, 1, RELOAD_AT, 1},
    {"freezes set", 1, 3, 3, 1, 0, 1},
    {"window edges", 1, 3, 4, 1, 0, 1},
};

/* z[m] and q[m] from the words in force for symbol m */
static int z_by_hand(const int *f, long long mc, long long m) {
  long long sum = 0;
  int i;
  for (i = 0; i < 16; i++) sum += floor_shift(f[i], 6) * tap_input(mc, m, i);
  return (int)clamp_signed(floor_shift(sum, 12), 14, &(long long){0});
}

static int q_by_hand(int z, const int *b, long long mc, long long m) {
  long long sum = 16LL * z;
  int i;
  for (i = 1; i <= 48; i++) sum -= (long long)b[i - 1] * (m - i >= mc ? d_of[m - i] : 0);
  return (int)clamp_signed(sum, 20, &(long long){0});
}

/* the mse after symbol last, from the slicer errors since m_c */
static long long mse_by_hand(long long mc, long long last) {
  long long mse = (1 << 20) - 1;
  long long m;
  for (m = mc; m <= last; m++) {
    long long e = clamp_signed(floor_shift(err_of[m], 4), 11, &(long long){0});
    mse += floor_shift(e * e - mse, 6);
    if (mse < 0) mse = 0;
    if (mse > (1 << 20) - 1) mse = (1 << 20) - 1;
  }
  return mse;
}

/* the taps of a reload to tap main_tap, as m_c loads them in slave mode */
static int reload_taps(int main_tap) { return taps_at_start(main_tap, 1); }

static void test_reload(enum reload_case variant) {
  const char *name = reload_cases[variant].name;
  const int role = reload_cases[variant].role;
  const int main_tap = reload_cases[variant].main_tap;
  const int moved = main_tap == 15 ? 14 : main_tap + 1;
  const int own = 1 - (main_tap & 1);
  const struct eq_setup setup = {.role = role,
                                 .main_tap = main_tap,
                                 .noise = reload_cases[variant].far_mode == 4 ? 0.0 : 2.0,
                                 .far_amplitude = 100.0,
                                 .open_check = 1,
                                 .agc = 0x012C4010u};
  /* DATA_THR 0 keeps CONVERGE going, unless a DATA entry is planned */
  const unsigned data_thr = 0u;
  const long long data_slot = reload_cases[variant].data_slot;
  unsigned ctrl = ((unsigned)main_tap << 12) | 0x100u | (unsigned)role;
  struct eq_words before;
  struct eq_words after;
  long long a[2] = {0, 0};
  long long mse;
  long long loss_thr;
  long long mc;
  long long m;
  long long s;
  int expected;
  int reloaded;
  int f[16];
  int b[48];
  int missing = 0;
  int bad = 0;

  equalizer_setup(&setup);
  if (reload_cases[variant].far_mode == 4) {
    /* no offset or echo, and a frozen EC, so both phases give the same r */
    offset = 0.0;
    echo[0] = 0.0;
    ctrl |= HEK_CTRL_EC_FREEZE_MASK | HEK_CTRL_FFE_FREEZE_MASK | HEK_CTRL_DFE_FREEZE_MASK;
  }
  if (variant == RELOAD_FROZEN) {
    ctrl |= HEK_CTRL_FFE_FREEZE_MASK | HEK_CTRL_DFE_FREEZE_MASK | HEK_CTRL_TIMING_FREEZE_MASK;
  }
  write_reg(HEK_MSE_THR, 0xFFFF0000u | data_thr);
  /* HOLD_EXP 0 and a gate that expires at once: DATA from slot m0 + 3 */
  write_reg(HEK_CONVERGE, 0x00000030u);
  write_reg(GATE_ADDR, 0x00000000u);
  write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
  if (role == 1) stand_in_probe();
  run_until_phase(role == 1 ? 4 : 9, 4000000);
  if (role == 0) write_reg(HEK_RESID, 0x00700040u);
  far_on = reload_cases[variant].far_mode == 4 ? 4 : far_line(role);
  if (ctrl & (HEK_CTRL_EC_FREEZE_MASK | HEK_CTRL_FFE_FREEZE_MASK)) write_reg(HEK_CTRL, ctrl);
  run_until_phase(5, 4000000);
  CHECK(hek_model_phase() == 5, "reload, %s: no CONVERGE", name);
  mc = phase_start[5];
  /* The phases tie but for pair m_c + 3839, stronger on phase 0, and pair
     m_c + 3840, on phase 1, so that a window one pair early or late gives no reload. */
  if (variant == RELOAD_WINDOW_EDGES) far_pulse_pair = mc + RELOAD_AT - RELOAD_WINDOW - 1;

  /* LOSS_THR against the mse after m_c + 4092, written before slot m_c + 4094 */
  run_to_slot(mc + RELOAD_MSE + 1);
  mse = mse_by_hand(mc, mc + RELOAD_MSE);
  CHECK(mse == hek_model_mse(), "reload, %s: mse after m_c + 4092 is %d, ours %lld", name, hek_model_mse(),
        mse);
  loss_thr = mse - reload_cases[variant].loss_below;
  CHECK(loss_thr >= 0 && loss_thr <= 0xFFFF, "reload, %s: mse %lld out of the range of LOSS_THR", name, mse);
  write_reg(HEK_MSE_THR, ((unsigned)loss_thr << 16) | data_thr);
  if (data_slot != 0) {
    /* symbol s - 2 is judged in slot s, the first good one, so DATA begins at slot s + 1 */
    run_to_slot(mc + data_slot - 1);
    run(3);
    write_reg(HEK_MSE_THR, ((unsigned)loss_thr << 16) | 0xFFFFu);
  }
  run_to_slot(mc + RELOAD_AT - 1);
  take_words(&before);
  run_to_slot(mc + RELOAD_AT);
  take_words(&after);
  run_to_slot(mc + RELOAD_AT + 2);

  for (m = mc + RELOAD_AT - RELOAD_WINDOW; m < mc + RELOAD_AT; m++) {
    if (eq_seen[m] != 3) missing++;
    a[0] += abs(eq_r[m][0]);
    a[1] += abs(eq_r[m][1]);
  }
  if (variant == RELOAD_WINDOW_EDGES) {
    long long early = a[1] - a[0] + abs(eq_r[mc + RELOAD_AT - RELOAD_WINDOW - 1][1]) -
                      abs(eq_r[mc + RELOAD_AT - RELOAD_WINDOW - 1][0]) - abs(eq_r[mc + RELOAD_AT - 1][1]) +
                      abs(eq_r[mc + RELOAD_AT - 1][0]);
    long long late = a[1] - a[0] - abs(eq_r[mc + RELOAD_AT - RELOAD_WINDOW][1]) +
                     abs(eq_r[mc + RELOAD_AT - RELOAD_WINDOW][0]);
    printf("reload, %s: A_1 - A_0 %lld, %lld a pair early, %lld a pair late\n", name, a[1] - a[0], early, late);
    CHECK(early <= 0 && late <= 0, "reload, %s: the shifted windows also favour phase 1", name);
  }
  expected = role == 1 && mse > loss_thr && a[1 - own] > a[own] && slot_phase[mc + RELOAD_AT - 1] == 5;
  reloaded = reload_taps(moved);
  printf("reload, %s: mse %lld against LOSS_THR %lld, A_0 %lld, A_1 %lld, pair m_c + 4095 in phase %d, main tap %d"
         " for z[m_c + 4096]\n",
         name, mse, loss_thr, a[0], a[1], slot_phase[mc + RELOAD_AT - 1], reloaded ? moved : main_tap);
  CHECK(missing == 0, "reload, %s: %d pairs of the window without both inputs", name, missing);
  CHECK(expected == reload_cases[variant].reload, "reload, %s: the case is not met", name);
  CHECK(reloaded == expected, "reload, %s: taps at slot m_c + 4096 %s the reload's", name,
        reloaded ? "are" : "are not");
  if (data_slot != 0) {
    CHECK(phase_start[6] == mc + data_slot && slot_phase[mc + RELOAD_AT] == 6,
          "reload, %s: DATA from slot m_c + %lld", name, phase_start[6] - mc);
  } else {
    CHECK(slot_phase[mc + RELOAD_AT] == 5, "reload, %s: slot m_c + 4096 in phase %d", name,
          slot_phase[mc + RELOAD_AT]);
  }

  /* z[m_c + 4096] and q[m_c + 4096] on the words of slot m_c + 4096 */
  CHECK(z_of[mc + RELOAD_AT] == z_by_hand(after.ffe, mc, mc + RELOAD_AT) &&
            q_of[mc + RELOAD_AT] == q_by_hand(z_of[mc + RELOAD_AT], after.dfe, mc, mc + RELOAD_AT),
        "reload, %s: z %d q %d of m_c + 4096 not from the words of its slot", name, z_of[mc + RELOAD_AT],
        q_of[mc + RELOAD_AT]);

  /* Without a reload, err[m_c + 4093] moves the words as before. A master
     holds them to m_c + 8192, and frozen words stay. */
  if (!expected) {
    memcpy(f, before.ffe, sizeof(f));
    memcpy(b, before.dfe, sizeof(b));
    if (role == 1 && !(ctrl & HEK_CTRL_FFE_FREEZE_MASK)) {
      ffe_step(f, mc, mc + RELOAD_AT - 3, DEFAULT_GEARS, RELOAD_AT - 3, main_tap);
      dfe_step(b, mc, mc + RELOAD_AT - 3, DEFAULT_GEARS, RELOAD_AT - 3);
    }
    CHECK(words_match(f, after.ffe, 16) && words_match(b, after.dfe, 48),
          "reload, %s: words at slot m_c + 4096 are not those of the update by err[m_c + 4093]", name);
    CHECK(role == 0 || !words_match(before.ffe, after.ffe, 16) || (ctrl & HEK_CTRL_FFE_FREEZE_MASK),
          "reload, %s: err[m_c + 4093] moved no FFE word", name);
    if (role == 0) CHECK(taps_at_start(main_tap, 0), "reload, master: taps moved at m_c + 4096");
    return;
  }

  /* the reloaded words hold through the update by err[m_c + 5119], and q takes no DFE */
  for (s = mc + RELOAD_AT; s <= mc + RELOAD_HOLD + 2; s++) {
    run_to_slot(s);
    if (!hek_m_eq_phase(slot_phase[s])) break;
    if (!reload_taps(moved)) bad++;
  }
  for (m = mc + RELOAD_AT; m < s && eq_seen[m] == 3; m++) {
    if (z_of[m] != start_z(mc, m, moved, 1) || q_of[m] != (int)clamp_signed(16LL * z_of[m], 20, &(long long){0})) {
      bad++;
    }
  }
  CHECK(bad == 0, "reload, %s: %d slots or symbols from m_c + 4096 to m_c + %lld off the reloaded words", name,
        bad, s - 1 - mc);
  if (data_slot != 0) {
    printf("reload, %s: reloaded words for z and q from m_c + 4096 to m_c + %lld, phase %d at slot m_c + %lld\n",
           name, m - 1 - mc, hek_model_phase(), s - mc);
    CHECK(m >= mc + RELOAD_AT + 2, "reload, %s: symbols in DATA after the reload end at m_c + %lld", name,
          m - 1 - mc);
    return;
  }
  if (ctrl & HEK_CTRL_FFE_FREEZE_MASK) {
    CHECK(s == mc + RELOAD_HOLD + 3 && reload_taps(moved), "reload, %s: words moved after the hold", name);
    return;
  }

  /* Every update from err[m_c + 5120] on, in the gear of k - m_c - 4096,
     with the taps below the new main tap fixed: gear 1 from 5120, gear 2
     from 9216. */
  run_to_slot(mc + RELOAD_HOLD + 2);
  take_words(&before);
  {
    long long wrong_ffe = -1;
    long long wrong_dfe = -1;
    long long gear_moves[3] = {0, 0, 0};
    const long long last = RELOAD_AT + 1024 + 4096 + 64;
    int first_moved;
    for (s = mc + RELOAD_HOLD + 3; s <= mc + last + 3; s++) {
      long long k = s - 3;
      run_to_slot(s);
      take_words(&after);
      memcpy(f, before.ffe, sizeof(f));
      memcpy(b, before.dfe, sizeof(b));
      ffe_step(f, mc, k, DEFAULT_GEARS, k - mc - RELOAD_AT, moved);
      dfe_step(b, mc, k, DEFAULT_GEARS, k - mc - RELOAD_AT);
      if (wrong_ffe < 0 && !words_match(f, after.ffe, 16)) wrong_ffe = k - mc;
      if (wrong_dfe < 0 && !words_match(b, after.dfe, 48)) wrong_dfe = k - mc;
      if (!words_match(before.ffe, after.ffe, 16)) gear_moves[gear_index(DEFAULT_GEARS, k - mc - RELOAD_AT)]++;
      if (s == mc + RELOAD_HOLD + 3) {
        first_moved = !words_match(before.ffe, after.ffe, 16) && !words_match(before.dfe, after.dfe, 48);
        CHECK(first_moved, "reload, %s: err[m_c + 5120] moved no FFE or no DFE word", name);
      }
      before = after;
    }
    CHECK(wrong_ffe < 0, "reload, %s: FFE words differ after the update by err[m_c + %lld]", name, wrong_ffe);
    CHECK(wrong_dfe < 0, "reload, %s: DFE words differ after the update by err[m_c + %lld]", name, wrong_dfe);
    CHECK(gear_moves[0] == 0 && gear_moves[1] > 0 && gear_moves[2] > 0,
          "reload, %s: FFE moves by gear %lld %lld %lld", name, gear_moves[0], gear_moves[1], gear_moves[2]);
    CHECK(hek_model_phase() == 5, "reload, %s: phase %d at m_c + %lld", name, hek_model_phase(), last + 3);
    printf("reload, %s: words checked after err[m_c + 5120] to err[m_c + %lld], FFE moves in gear 1 %lld, gear 2"
           " %lld\n",
           name, last, gear_moves[1], gear_moves[2]);
  }

  /* a later attempt starts again from FFE_MAIN */
  if (variant == RELOAD_DONE) {
    write_reg(HEK_TRAIN, HEK_TRAIN_START_MASK);
    far_on = 0;
    stand_in_probe();
    run_until_phase(4, 4000000);
    far_on = far_line(role);
    run_until_phase(5, 4000000);
    run_to_slot(phase_start[5] + 1);
    CHECK(phase_start[5] > mc && taps_at_start(main_tap, 1), "reload, %s: the next attempt starts off FFE_MAIN",
          name);
  }
}

int main(void) {
  test_reset_values();
  test_instances();
  test_step();
  test_irq();
  test_strobe_loss();
  test_quiet_timeout_zero();
  test_spacing();
  test_backoff();
  test_slot_start_writes();
  test_backoff_seed();
  test_backoff_unit();
  test_backoff_violation();
  test_startup(1);
  test_startup(0);
  test_startup(7);
  test_cut_load();
  test_lms_slots();
  test_equalizer_start();
  test_readback_entry();
  test_link();
  test_timing_detector();
  test_timing_acquisition();
  test_timing_step_rule();
  test_timing_loop(1);
  test_timing_loop(0);
  test_timing_slots(0);
  test_timing_slots(1);
  test_timing_slots(2);
  test_timing_slots(3);
  test_hold();
  test_slave_quiet();
  test_main_tap(3, 0);
  test_main_tap(15, 0);
  test_main_tap(2, 0);
  test_main_tap(3, 1);
  test_ffe_precursor(1, 3);
  test_ffe_precursor(0, 3);
  test_ffe_precursor(1, 1);
  test_ffe_precursor(1, 0);
  test_eq_exit();
  test_gears(0);
  test_gears(1);
  test_data_hold(0);
  test_data_hold(1);
  test_gate();
  test_reload(RELOAD_DONE);
  test_reload(RELOAD_MSE_AT_LOSS);
  test_reload(RELOAD_TAP_15);
  test_reload(RELOAD_TIE);
  test_reload(RELOAD_MASTER);
  test_reload(RELOAD_DATA_AT_4095);
  test_reload(RELOAD_DATA_AT_4096);
  test_reload(RELOAD_FROZEN);
  test_reload(RELOAD_WINDOW_EDGES);
  test_cut_slot();
  test_tail_arithmetic();
  test_tail_step_rule();
  test_tail_load();
  test_tail_lms();
  printf("%d checks, %d failures\n", checks, failures);
  return failures != 0;
}
