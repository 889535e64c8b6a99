/* Closed-loop convergence study of the reference model and the double-precision twin. */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hek_channel.h"
#include "hek_model.h"
#include "hek_regs.h"
#include "hek_twin.h"

#define TAPS 192
#define SPAN 96
#define X_RING 1024
#define PROBE_END 32863
#define FILTER_FIRST 32891
#define LIVE_PAIRS 256
#define MAX_WRITES 32
#define MAX_SYMBOLS (1 << 20)
#define SYNC_SYMBOLS 2048
#define DELAY_MIN (-16)
#define DELAY_MAX 600
#define SLICER_LEVEL 8192.0
#define CYCLES_PER_SYMBOL 10
#define CONVERGE_LIMIT 200000
#define PULSE_LAGS 64
#define MAX_OPTIONS 16
#define SWEEP_SETTLE 256
#define SWEEP_SYMBOLS 4096
#define SETTLE_STEPS 2
#define BLOCK_PAIRS 64
#define STAND_IN_BLOCKS 520
#define FINAL_SYMBOLS 4096
#define MAIN_WINDOW_FIRST 7936
#define MAIN_WINDOW_LAST 8191
#define AFTER_WINDOW_LAST 16384
#define ACTIVITY_WINDOW 256
#define ENTRY_SYMBOLS 2000
#define MOVE_FIRST 7000
#define MOVE_WINDOW 2500
/* two loud blocks end HOLD, as in the single-instance testbench, whose far
   end also starts at HOLD entry */
#define MASTER_PEER 0x00024002u

enum study { STUDY_PROBE_INIT, STUDY_MASTER, STUDY_SLAVE };

struct reg_write {
  unsigned addr;
  unsigned data;
};

static struct {
  enum study study;
  const char *study_name;
  char cable_path[512];
  const char *cable_name;
  double ppm;
  int seed;
  long long symbols;
  long long window;
  double noise_db;
  int loop;
  int symmetric;
  long long hold;
  long long trace;
  int pulse;
  long long sweep;
  int follow_twin;
  int main_rule;
  long long main_pairs;
  long long main_hold;
  int twin_steps_only;
  long long eq_hold;
  long long horizon;
  char chan_key[MAX_OPTIONS][32];
  double chan_value[MAX_OPTIONS];
  int chan_count;
  char option_key[MAX_OPTIONS][32];
  double option_value[MAX_OPTIONS];
  int option_count;
  struct reg_write writes[MAX_WRITES];
  int write_count;
  unsigned ctrl;
  unsigned data_gate;
  double mc_phase;
  double far_phase;
} opt;

static struct {
  long long cycle;
  int adc_strobe;
  int adc_data;
  double echo;
  double far;
  int pcs_symbol;
  uint64_t rng;
  int x[X_RING];
  int latency;
  int far_running;

  long long quiet_slot;
  long long probe_slot;
  long long filter_slot;
  long long converge_slot;
  long long data_slot;
  long long end_slot;
  int phase;
  int done;

  /* initial ERLE on the taps as loaded, frozen */
  int snapshot;
  double model_tap[TAPS];
  double twin_tap[TAPS];
  double snap_echo;
  double snap_model_error;
  double snap_twin_error;
  long long snap_samples;
  double live_model;
  double live_twin;

  /* converged ERLE */
  int erle_on;
  double erle_model;
  double erle_twin;

  /* decisions and slicer errors from the first CONVERGE slot */
  signed char *d_model;
  signed char *d_twin;
  float *e_model;
  float *e_twin;
  long long last_symbol;

  /* twin DATA criterion, followed in the driver */
  double twin_mse;
  int twin_activity;
  int twin_window_done;
  int twin_window_active;
  long long twin_hold;
  long long twin_data_slot;

  /* MSE gate of the twin: wait start, window ends counted, how it ended */
  int twin_gate_wait;
  long long twin_gate_start;
  long long twin_gate_windows;
  int twin_gate_expired;

  /* manual steps from the driver, and the detector sweep */
  int inject;
  int sweep_index;
  long long sweep_next;

  /* FFE taps and phase steps over the measured symbols */
  long long measure_first;
  int steps_at_first;
  int steps_at_last;
  double ffe_min[16];
  double ffe_max[16];
  double ffe_start[16];

  /* net phase steps at each symbol from the first CONVERGE slot */
  int *steps_log;
  long long steps_count;

  /* far-end launch grid against our phase-0 instants at m_c, in symbols */
  double phase_mc;

  /* far-end response at our sampling instants, by symbol lag and phase */
  double pulse[PULSE_LAGS][2];
  long long pulse_samples[2];
} sim;

/* options */

static const struct {
  const char *name;
  unsigned addr;
} reg_names[] = {
    {"CTRL", HEK_CTRL},         {"TDR_START", HEK_TDR_START}, {"QUIET", HEK_QUIET},
    {"RESID", HEK_RESID},       {"CLIP", HEK_CLIP},           {"CONVERGE", HEK_CONVERGE},
    {"MSE_THR", HEK_MSE_THR},   {"BACKOFF", HEK_BACKOFF},     {"EC_GEAR", HEK_EC_GEAR},
    {"FFE_GEAR", HEK_FFE_GEAR}, {"DFE_GEAR", HEK_DFE_GEAR},   {"TIMING", HEK_TIMING},
    {"AGC", HEK_AGC},           {"PN_SEED", HEK_PN_SEED},     {"DC_CFG", HEK_DC_CFG},
    {"PEER", HEK_PEER},         {"DATA_GATE", HEK_DATA_GATE},
};

static void usage(void) {
  fprintf(stderr,
          "usage: twin_study --test probe_init|master|slave --cable NAME|PATH [--ppm X]\n"
          "  [--seed N] [--symbols N] [--window N] [--noise-db X] [--write REG=VALUE]...\n"
          "  [--loop 0|1] [--symmetric PAIRS] [--hold N] [--trace N] [--pulse 0|1] [--cases DIR]\n"
          "  [--timing KEY=VALUE]... [--chan KEY=VALUE]... [--eq-hold N] [--sweep N] [--follow model|twin]\n"
          "  [--main-rule off|spec|earlier|restart] [--main-pairs N] [--main-hold N]\n"
          "  [--steps both|twin] [--horizon N] [--mc-phase X]\n"
          "REG is a register name (EC_GEAR, FFE_GEAR, CTRL, ...) or a byte offset.\n");
  exit(2);
}

static int parse_write(const char *text, struct reg_write *w) {
  const char *equal = strchr(text, '=');
  char name[32];
  size_t length;
  size_t i;
  char *end;
  if (equal == NULL || equal == text) return -1;
  length = (size_t)(equal - text);
  if (length >= sizeof(name)) return -1;
  memcpy(name, text, length);
  name[length] = '\0';
  w->data = (unsigned)strtoul(equal + 1, &end, 0);
  if (*end != '\0' || end == equal + 1) return -1;
  for (i = 0; i < sizeof(reg_names) / sizeof(reg_names[0]); i++) {
    if (strcmp(name, reg_names[i].name) == 0) {
      w->addr = reg_names[i].addr;
      return 0;
    }
  }
  w->addr = (unsigned)strtoul(name, &end, 0);
  return *end == '\0' ? 0 : -1;
}

static void parse_options(int argc, char **argv) {
  const char *cases = "dv/tests/cases";
  const char *cable = "c1000";
  int i;
  opt.study = STUDY_PROBE_INIT;
  opt.study_name = "probe_init";
  opt.seed = 1;
  opt.symbols = -1;
  opt.window = 4096;
  opt.noise_db = -60.0;
  opt.trace = 0;
  opt.ctrl = HEK_CTRL_RESET;
  opt.data_gate = HEK_DATA_GATE_RESET;
  opt.main_rule = HEK_TWIN_MAIN_SPEC;
  opt.main_pairs = HEK_TWIN_MAIN_PAIRS;
  opt.main_hold = HEK_TWIN_MASTER_HOLD;
  opt.hold = HEK_TWIN_LOOP_FIRST;
  opt.mc_phase = -1.0;
  for (i = 1; i < argc; i++) {
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (value == NULL) usage();
    if (strcmp(argv[i], "--test") == 0) {
      opt.study_name = value;
      if (strcmp(value, "probe_init") == 0) {
        opt.study = STUDY_PROBE_INIT;
      } else if (strcmp(value, "master") == 0) {
        opt.study = STUDY_MASTER;
      } else if (strcmp(value, "slave") == 0) {
        opt.study = STUDY_SLAVE;
      } else {
        usage();
      }
    } else if (strcmp(argv[i], "--cable") == 0) {
      cable = value;
    } else if (strcmp(argv[i], "--cases") == 0) {
      cases = value;
    } else if (strcmp(argv[i], "--ppm") == 0) {
      opt.ppm = atof(value);
    } else if (strcmp(argv[i], "--seed") == 0) {
      opt.seed = atoi(value);
    } else if (strcmp(argv[i], "--symbols") == 0) {
      opt.symbols = atoll(value);
    } else if (strcmp(argv[i], "--window") == 0) {
      opt.window = atoll(value);
    } else if (strcmp(argv[i], "--noise-db") == 0) {
      opt.noise_db = atof(value);
    } else if (strcmp(argv[i], "--loop") == 0) {
      opt.loop = atoi(value);
    } else if (strcmp(argv[i], "--symmetric") == 0) {
      opt.symmetric = atoi(value);
    } else if (strcmp(argv[i], "--hold") == 0) {
      opt.hold = atoll(value);
    } else if (strcmp(argv[i], "--pulse") == 0) {
      opt.pulse = atoi(value);
    } else if (strcmp(argv[i], "--sweep") == 0) {
      opt.sweep = atoll(value);
    } else if (strcmp(argv[i], "--main-rule") == 0) {
      if (strcmp(value, "off") == 0) {
        opt.main_rule = HEK_TWIN_MAIN_OFF;
      } else if (strcmp(value, "spec") == 0) {
        opt.main_rule = HEK_TWIN_MAIN_SPEC;
      } else if (strcmp(value, "earlier") == 0) {
        opt.main_rule = HEK_TWIN_MAIN_EARLIER;
      } else if (strcmp(value, "restart") == 0) {
        opt.main_rule = HEK_TWIN_MAIN_RESTART;
      } else {
        usage();
      }
    } else if (strcmp(argv[i], "--main-pairs") == 0) {
      opt.main_pairs = atoll(value);
      if (opt.main_pairs < 1) usage();
    } else if (strcmp(argv[i], "--main-hold") == 0) {
      opt.main_hold = atoll(value);
    } else if (strcmp(argv[i], "--steps") == 0) {
      if (strcmp(value, "twin") == 0) {
        opt.twin_steps_only = 1;
      } else if (strcmp(value, "both") == 0) {
        opt.twin_steps_only = 0;
      } else {
        usage();
      }
    } else if (strcmp(argv[i], "--follow") == 0) {
      if (strcmp(value, "twin") == 0) {
        opt.follow_twin = 1;
      } else if (strcmp(value, "model") == 0) {
        opt.follow_twin = 0;
      } else {
        usage();
      }
    } else if (strcmp(argv[i], "--timing") == 0) {
      const char *equal = strchr(value, '=');
      size_t length = equal == NULL ? 0 : (size_t)(equal - value);
      if (opt.option_count == MAX_OPTIONS || length == 0 || length >= sizeof(opt.option_key[0])) usage();
      memcpy(opt.option_key[opt.option_count], value, length);
      opt.option_key[opt.option_count][length] = '\0';
      opt.option_value[opt.option_count] = strtod(equal + 1, NULL);
      opt.option_count++;
    } else if (strcmp(argv[i], "--horizon") == 0) {
      opt.horizon = atoll(value);
      if (opt.horizon < 0 || opt.horizon > MAX_SYMBOLS) usage();
    } else if (strcmp(argv[i], "--mc-phase") == 0) {
      opt.mc_phase = atof(value);
      if (opt.mc_phase < 0.0 || opt.mc_phase >= 1.0) usage();
    } else if (strcmp(argv[i], "--eq-hold") == 0) {
      opt.eq_hold = atoll(value);
    } else if (strcmp(argv[i], "--chan") == 0) {
      const char *equal = strchr(value, '=');
      size_t length = equal == NULL ? 0 : (size_t)(equal - value);
      if (opt.chan_count == MAX_OPTIONS || length == 0 || length >= sizeof(opt.chan_key[0])) usage();
      memcpy(opt.chan_key[opt.chan_count], value, length);
      opt.chan_key[opt.chan_count][length] = '\0';
      opt.chan_value[opt.chan_count] = strtod(equal + 1, NULL);
      if (strcmp(opt.chan_key[opt.chan_count], "far_phase") == 0) opt.far_phase = opt.chan_value[opt.chan_count];
      opt.chan_count++;
    } else if (strcmp(argv[i], "--trace") == 0) {
      opt.trace = atoll(value);
    } else if (strcmp(argv[i], "--write") == 0) {
      if (opt.write_count == MAX_WRITES || parse_write(value, &opt.writes[opt.write_count]) != 0) {
        usage();
      }
      if (opt.writes[opt.write_count].addr == HEK_CTRL) opt.ctrl = opt.writes[opt.write_count].data;
      if (opt.writes[opt.write_count].addr == HEK_DATA_GATE) opt.data_gate = opt.writes[opt.write_count].data;
      opt.write_count++;
    } else {
      usage();
    }
    i++;
  }
  if (opt.symbols < 0) opt.symbols = opt.study == STUDY_PROBE_INIT ? 50000 : 200000;
  if (opt.window <= 0 || opt.symbols <= 0) usage();
  if (strchr(cable, '/') != NULL) {
    snprintf(opt.cable_path, sizeof(opt.cable_path), "%s", cable);
  } else {
    snprintf(opt.cable_path, sizeof(opt.cable_path), "%s/%s.tab", cases, cable);
  }
  opt.cable_name = cable;
}

/* helpers */

static uint64_t next_random(void) {
  sim.rng ^= sim.rng >> 12;
  sim.rng ^= sim.rng << 25;
  sim.rng ^= sim.rng >> 27;
  return sim.rng * 0x2545F4914F6CDD1DULL;
}

static int random_pam3(void) { return (int)(((next_random() >> 32) * 3ULL) >> 32) - 1; }

static int x_at(long long slot) { return slot < 0 ? 0 : sim.x[slot & (X_RING - 1)]; }

static double db10(double ratio) { return ratio > 0.0 ? 10.0 * log10(ratio) : -999.0; }

static unsigned read_reg(unsigned addr) {
  unsigned value = 0;
  hek_model_apb_read((int)addr, &value, NULL);
  return value;
}

/* stream handling */

static void take_snapshot(void) {
  int k;
  for (k = 0; k < TAPS; k++) {
    sim.model_tap[k] = hek_model_tap(k) / 256.0;
    sim.twin_tap[k] = hek_twin_tap(k);
  }
  sim.snapshot = 1;
}

/* initial ERLE: the frozen load-pass taps against the true echo while the far end is silent */
static void on_residual(long long n, int p) {
  double model_est = 0.0;
  double twin_est = 0.0;
  int j;
  if (!sim.snapshot || sim.filter_slot < 0 || n < sim.filter_slot) return;
  if (sim.converge_slot >= 0) return;
  for (j = 0; j < SPAN; j++) {
    int x = x_at(n - 1 - sim.latency - j);
    model_est += sim.model_tap[2 * j + p] * x;
    twin_est += sim.twin_tap[2 * j + p] * x;
  }
  sim.snap_echo += sim.echo * sim.echo;
  sim.snap_model_error += (sim.echo - model_est) * (sim.echo - model_est);
  sim.snap_twin_error += (sim.echo - twin_est) * (sim.echo - twin_est);
  sim.snap_samples++;
}

/* The far component of sample (n, p) against far-end symbol n - lag, with the
   decision delay of the equalizer left out. */
static void on_far_sample(long long n, int p) {
  int lag;
  if (!opt.pulse || sim.converge_slot < 0) return;
  for (lag = 0; lag < PULSE_LAGS; lag++) {
    int a = hek_chan_far_symbol(n - lag);
    if (a == 2) continue;
    sim.pulse[lag][p] += sim.far * a;
  }
  sim.pulse_samples[p]++;
}

static void print_pulse(void) {
  int lag;
  double peak = 0.0;
  int peak_lag = 0;
  int peak_phase = 0;
  if (!opt.pulse || sim.pulse_samples[1] == 0) return;
  for (lag = 0; lag < PULSE_LAGS; lag++) {
    int p;
    for (p = 0; p < 2; p++) {
      double h = sim.pulse[lag][p] / (sim.pulse_samples[p] * (2.0 / 3.0));
      if (fabs(h) > fabs(peak)) {
        peak = h;
        peak_lag = lag;
        peak_phase = p;
      }
    }
  }
  printf("far pulse at our instants (LSB per unit symbol), peak %.1f at lag %d phase %d:\n", peak,
         peak_lag, peak_phase);
  for (lag = peak_lag - 3 < 0 ? 0 : peak_lag - 3; lag < PULSE_LAGS && lag <= peak_lag + 8; lag++) {
    printf("  lag %2d: p0 %8.2f p1 %8.2f\n", lag,
           sim.pulse[lag][0] / (sim.pulse_samples[0] * (2.0 / 3.0)),
           sim.pulse[lag][1] / (sim.pulse_samples[1] * (2.0 / 3.0)));
  }
}

/* The twin's own DATA entry: 2^HOLD_EXP good symbols, then the MSE gate. The
   gate register is kept here, because the model need not have it. */
static void twin_data_criterion(long long n, int d, double err) {
  unsigned mse_thr = read_reg(HEK_MSE_THR);
  unsigned converge = read_reg(HEK_CONVERGE);
  double data_thr = HEK_GET(mse_thr, HEK_MSE_THR_DATA_THR);
  double gate_thr = HEK_GET(opt.data_gate, HEK_DATA_GATE_THR);
  long long gate_windows = HEK_GET(opt.data_gate, HEK_DATA_GATE_WINDOWS);
  int hold_exp = (int)HEK_GET(converge, HEK_CONVERGE_HOLD_EXP);
  int act_min = (int)HEK_GET(converge, HEK_CONVERGE_ACT_MIN);
  int window_end = (n - sim.converge_slot) % ACTIVITY_WINDOW == ACTIVITY_WINDOW - 1;
  int bound_out;
  double e = err / 16.0;
  if (e > 1023.0) e = 1023.0;
  if (e < -1024.0) e = -1024.0;
  sim.twin_mse += (e * e - sim.twin_mse) / 64.0;
  if (d != 0) sim.twin_activity++;
  if (window_end) {
    sim.twin_window_done = 1;
    sim.twin_window_active = sim.twin_activity >= act_min;
    sim.twin_activity = 0;
  }
  if (sim.twin_data_slot >= 0) return;
  if (!(sim.twin_mse < data_thr && sim.twin_window_done && sim.twin_window_active &&
        n - sim.converge_slot >= hek_twin_eq_hold())) {
    sim.twin_hold = 0;
    sim.twin_gate_wait = 0;
    return;
  }
  sim.twin_hold++;
  if (sim.twin_hold < (1LL << hold_exp)) return;

  if (!sim.twin_gate_wait) {
    sim.twin_gate_wait = 1;
    sim.twin_gate_start = n;
    sim.twin_gate_windows = 0;
    bound_out = gate_windows == 0;
  } else {
    if (window_end) sim.twin_gate_windows++;
    bound_out = window_end && sim.twin_gate_windows >= gate_windows;
  }
  if (sim.twin_mse >= gate_thr && !bound_out) return;

  sim.twin_gate_expired = sim.twin_mse >= gate_thr;
  sim.twin_data_slot = n + 3;
  if (opt.follow_twin && opt.study != STUDY_PROBE_INIT) {
    sim.end_slot = sim.twin_data_slot + opt.symbols;
    sim.measure_first = sim.twin_data_slot;
  }
}

/* FFE tap range and net phase steps over the measured symbols */
static void track_measure(long long n) {
  int i;
  if (sim.measure_first < 0 || n < sim.measure_first) return;
  for (i = 0; i < 16; i++) {
    double f = hek_twin_ffe_tap(i);
    if (n == sim.measure_first) {
      sim.ffe_min[i] = f;
      sim.ffe_max[i] = f;
      sim.ffe_start[i] = f;
    }
    if (f < sim.ffe_min[i]) sim.ffe_min[i] = f;
    if (f > sim.ffe_max[i]) sim.ffe_max[i] = f;
  }
  if (n == sim.measure_first) sim.steps_at_first = hek_chan_pi_steps();
  sim.steps_at_last = hek_chan_pi_steps();
}

static void on_slicer(long long n, long long d, long long err) {
  long long i = n - sim.converge_slot;
  double q_twin = 0.0;
  int d_twin = 0;
  if (sim.converge_slot < 0 || i < 0 || i >= MAX_SYMBOLS) return;
  if (!hek_twin_slicer(n, &q_twin, &d_twin)) {
    fprintf(stderr, "twin_study: twin has no symbol %lld\n", n);
    exit(1);
  }
  sim.d_model[i] = (signed char)d;
  sim.e_model[i] = (float)err;
  sim.d_twin[i] = (signed char)d_twin;
  sim.e_twin[i] = (float)(q_twin - SLICER_LEVEL * d_twin);
  sim.last_symbol = n;
  sim.steps_log[i] = hek_chan_pi_steps();
  if (i >= sim.steps_count) sim.steps_count = i + 1;
  twin_data_criterion(n, d_twin, sim.e_twin[i]);
  track_measure(n);
}

static void on_phase(long long slot, int phase) {
  /* A slave probes only after a master's, so in slave mode the far end stands in
     for one from the third block of the first QUIET, for a little more than the
     slave's run of 512 blocks, and then stays silent until CONVERGE. */
  if (opt.study == STUDY_SLAVE && phase == HEK_PHASE_QUIET && sim.quiet_slot < 0) sim.quiet_slot = slot;
  if (sim.quiet_slot >= 0 && slot == sim.quiet_slot + 2 * BLOCK_PAIRS) {
    hek_chan_config("far_start", (double)(sim.cycle / CYCLES_PER_SYMBOL + 1));
  }
  if (sim.quiet_slot >= 0 && slot == sim.quiet_slot + (2 + STAND_IN_BLOCKS) * BLOCK_PAIRS) {
    hek_chan_config("far_stop", (double)(sim.cycle / CYCLES_PER_SYMBOL + 1));
  }

  /* The far end starts at HOLD entry (master) or CONVERGE entry (slave) and
     stops with a failed attempt. */
  {
    int linked = phase == HEK_PHASE_HOLD || phase == HEK_PHASE_CONVERGE || phase == HEK_PHASE_DATA;
    if (linked && !sim.far_running) {
      hek_chan_config("far_stop", -1.0);
      hek_chan_config("far_start", (double)sim.cycle / CYCLES_PER_SYMBOL);
      sim.far_running = 1;
    }
    if (!linked && sim.far_running) {
      hek_chan_config("far_stop", (double)sim.cycle / CYCLES_PER_SYMBOL);
      sim.far_running = 0;
    }
  }

  if (phase == HEK_PHASE_PROBE && sim.phase != HEK_PHASE_PROBE && sim.probe_slot < 0) {
    sim.probe_slot = slot;
    sim.latency = (int)HEK_GET(opt.ctrl, HEK_CTRL_CONV_LATENCY);
    sim.filter_slot = slot + sim.latency + FILTER_FIRST;
  }
  if (sim.filter_slot >= 0 && slot == sim.filter_slot) {
    hek_model_erle_start();
    hek_twin_measure_start();
  }
  if (sim.filter_slot >= 0 && slot == sim.filter_slot + LIVE_PAIRS) {
    sim.live_model = hek_model_erle_db();
    sim.live_twin = hek_twin_erle_db();
  }
  if (phase == HEK_PHASE_CONVERGE && sim.converge_slot < 0) {
    sim.converge_slot = slot;

    /* The far end is silent until now, so its launch grid can be moved to
       the phase asked for at m_c. It only ever moves later. */
    if (opt.mc_phase >= 0.0) {
      double shift = fmod(opt.mc_phase - hek_chan_far_offset() + 2.0, 1.0);
      opt.far_phase += shift;
      hek_chan_config("far_phase", opt.far_phase);
    }
    sim.phase_mc = hek_chan_far_offset();
    if (opt.follow_twin && opt.study != STUDY_PROBE_INIT) sim.end_slot = slot + 100000 + opt.symbols;
    if (opt.study == STUDY_PROBE_INIT) {
      sim.end_slot = slot + opt.symbols + opt.window;
    }
  }
  if (phase == HEK_PHASE_DATA && sim.data_slot < 0) {
    sim.data_slot = slot;
    if (opt.study != STUDY_PROBE_INIT && !opt.follow_twin) {
      sim.end_slot = slot + opt.symbols;
      sim.measure_first = slot;
    }
  }
  if (opt.study == STUDY_PROBE_INIT && sim.converge_slot >= 0) {
    if (slot == sim.converge_slot + opt.symbols) {
      hek_model_erle_start();
      hek_twin_measure_start();
      sim.erle_on = 1;
    }
  }
  if (sim.converge_slot >= 0 && phase != HEK_PHASE_CONVERGE && phase != HEK_PHASE_DATA) {
    sim.done = 1;
  }
  if (sim.end_slot >= 0 && slot >= sim.end_slot) sim.done = 1;
  if (opt.horizon > 0 && sim.converge_slot >= 0 && slot >= sim.converge_slot + opt.horizon) sim.done = 1;
  if (sim.probe_slot >= 0 && sim.converge_slot < 0 && slot > sim.probe_slot + CONVERGE_LIMIT) {
    sim.done = 1;
  }
  sim.phase = phase;
}

/* one clock cycle of the closed loop */
static void run_cycle(void) {
  long long index;
  long long a;
  long long b;
  long long c;
  int dac_strobe = 0;
  int dac_symbol = 0;
  int pi_step = 0;
  int pi_dir = 0;

  hek_model_cycle(sim.adc_strobe, sim.adc_data, sim.pcs_symbol);
  hek_twin_cycle_step(sim.adc_strobe, sim.adc_data, sim.pcs_symbol, &pi_step, &pi_dir);
  if (sim.adc_strobe) {
    hek_model_truth(sim.echo);
    hek_twin_truth(sim.echo);
  }

  while (hek_model_pop(HEK_S_DAC, &index, &a, &b, &c)) {
    dac_strobe = 1;
    dac_symbol = (int)a;
    sim.x[index & (X_RING - 1)] = (int)a;
  }
  while (hek_model_pop(HEK_S_TXREQ, &index, &a, &b, &c)) sim.pcs_symbol = random_pam3();
  while (hek_model_pop(HEK_S_STEP, &index, &a, &b, &c)) {
    if (!pi_step && !opt.twin_steps_only) {
      pi_step = 1;
      pi_dir = (int)a;
    }
  }
  if (!pi_step && sim.inject != 0 && sim.cycle % CYCLES_PER_SYMBOL == 0) {
    pi_step = 1;
    pi_dir = sim.inject < 0;
    sim.inject += sim.inject < 0 ? 1 : -1;
  }
  while (hek_model_pop(HEK_S_RESID, &index, &a, &b, &c)) {
    on_residual(index, (int)a);
    on_far_sample(index, (int)a);
  }
  while (hek_model_pop(HEK_S_SLICER, &index, &a, &b, &c)) on_slicer(index, b, c);
  while (hek_model_pop(HEK_S_PHASE, &index, &a, &b, &c)) on_phase(index, (int)a);
  if (!sim.snapshot && hek_model_loaded_slot() >= 0) take_snapshot();

  hek_chan_cycle(dac_strobe, dac_symbol, pi_step, pi_dir, &sim.adc_strobe, &sim.adc_data);
  if (sim.adc_strobe) {
    sim.echo = hek_chan_echo();
    sim.far = hek_chan_far();
  }
  sim.cycle++;
}

static void write_both(unsigned addr, unsigned data) {
  hek_model_apb_write((int)addr, data);
  hek_twin_apb_write((int)addr, data);
  run_cycle();
}

/* results */

/* decision delay D: d[n] is compared with far-end symbol n - D */
static int find_delay(const signed char *d, long long first, long long count, int *matches) {
  int best_delay = DELAY_MIN;
  int best = -1;
  int delay;
  for (delay = DELAY_MIN; delay <= DELAY_MAX; delay++) {
    int hits = 0;
    long long n;
    for (n = first; n < first + count; n++) {
      int far = hek_chan_far_symbol(n - delay);
      if (far != 2 && far == d[n - sim.converge_slot]) hits++;
    }
    if (hits > best) {
      best = hits;
      best_delay = delay;
    }
  }
  *matches = best;
  return best_delay;
}

struct symbol_result {
  long long count;
  long long errors;
  long long unknown;
  double snr_db;
  int delay_start;
  int match_start;
  int delay_end;
  int match_end;
};

static struct symbol_result measure_symbols(const signed char *d, const float *e, long long first,
                                            long long last) {
  struct symbol_result r;
  double sum = 0.0;
  long long n;
  memset(&r, 0, sizeof(r));
  r.delay_start = find_delay(d, first, SYNC_SYMBOLS, &r.match_start);
  r.delay_end = find_delay(d, last - SYNC_SYMBOLS + 1, SYNC_SYMBOLS, &r.match_end);
  for (n = first; n <= last; n++) {
    int far = hek_chan_far_symbol(n - r.delay_start);
    double err = e[n - sim.converge_slot];
    sum += err * err;
    r.count++;
    if (far == 2) {
      r.unknown++;
    } else if (far != d[n - sim.converge_slot]) {
      r.errors++;
    }
  }
  r.snr_db = db10((2.0 / 3.0) * SLICER_LEVEL * SLICER_LEVEL * (double)r.count / sum);
  return r;
}

/* slicer SNR over symbols first to last */
static double span_snr_db(const float *e, long long first, long long last) {
  double sum = 0.0;
  long long n;
  for (n = first; n <= last; n++) sum += (double)e[n - sim.converge_slot] * e[n - sim.converge_slot];
  return db10((2.0 / 3.0) * SLICER_LEVEL * SLICER_LEVEL * (double)(last - first + 1) / sum);
}

/* Detector sweep: with the equalizer frozen, walk the phase in steps from the
   driver and print each detector's mean at every offset. */
static const int sweep_offsets[] = {0, 4, 8, 16, 24, 32, 0, -4, -8, -16, -24, -32, 0};

static void sweep_step(void) {
  static long long last_slot = -1;
  static int offset;
  static int measuring;
  long long slot = hek_model_slot();
  int count = (int)(sizeof(sweep_offsets) / sizeof(sweep_offsets[0]));
  if (sim.converge_slot < 0 || slot == last_slot) return;
  last_slot = slot;
  if (sim.sweep_index < 0) {
    if (slot < sim.converge_slot + opt.sweep) return;
    write_both(HEK_CTRL, opt.ctrl | HEK_CTRL_FFE_FREEZE_MASK | HEK_CTRL_DFE_FREEZE_MASK |
                             HEK_CTRL_TIMING_FREEZE_MASK);
    printf("sweep: equalizer and loop frozen at slot %lld, b1 %.1f, taps", slot, 16.0 * hek_twin_dfe_tap(0));
    {
      int i;
      for (i = 0; i < 8; i++) printf(" %+.4f", hek_twin_ffe_tap(i));
    }
    printf("\n");
    sim.sweep_index = 0;
    sim.inject = sweep_offsets[0];
    offset = sweep_offsets[0];
    measuring = 0;
    sim.sweep_next = slot + 64 + SWEEP_SETTLE;
    return;
  }
  if (sim.sweep_index >= count || slot < sim.sweep_next) return;
  if (!measuring) {
    double mean[4];
    hek_twin_detector_means(mean, 1);
    measuring = 1;
    sim.sweep_next = slot + SWEEP_SYMBOLS;
    return;
  }
  {
    double mean[7];
    double sum = 0.0;
    long long n;
    long long symbols = hek_twin_detector_means_all(mean, 7, 1);
    for (n = slot - SWEEP_SYMBOLS; n < slot - 4; n++) {
      double e = sim.e_twin[n - sim.converge_slot];
      sum += e * e;
    }
    printf("sweep offset %+3d steps (later positive): mean u on q %9.1f, q before b1 %9.1f, z %9.1f, precursor %9.1f, post precursor %9.1f, post mm %9.1f, gardner %9.1f over %lld symbols, twin snr %.2f dB\n",
           offset, mean[0], mean[1], mean[2], mean[3], mean[4], mean[5], mean[6], symbols,
           db10((2.0 / 3.0) * SLICER_LEVEL * SLICER_LEVEL * (double)(SWEEP_SYMBOLS - 4) / sum));
  }
  measuring = 0;
  sim.sweep_index++;
  if (sim.sweep_index >= count) {
    sim.done = 1;
    return;
  }
  sim.inject = sweep_offsets[sim.sweep_index] - offset;
  offset = sweep_offsets[sim.sweep_index];
  sim.sweep_next = slot + abs(sim.inject) + SWEEP_SETTLE;
}

static void print_command(int argc, char **argv) {
  int i;
  printf("command:");
  for (i = 0; i < argc; i++) printf(" %s", argv[i]);
  printf("\n");
}

/* Sampling phase against the far end's symbols in steps (1/64 symbol), i
   symbols after the first CONVERGE slot: the drift of the offset plus the net
   steps. */
static double loop_phase(long long i, int steps) { return steps + opt.ppm * 1e-6 * 64.0 * (double)i; }

static void trace_line(void) {
  long long slot = hek_model_slot();
  double integ = 0.0;
  double pacc = 0.0;
  long long later = 0;
  long long earlier = 0;
  int main_tap = (int)HEK_GET(opt.ctrl, HEK_CTRL_FFE_MAIN);
  int i;
  hek_twin_timing_state(&integ, &pacc, &later, &earlier);
  printf("trace slot %lld phase %d mse %d twin_mse %.0f main %d pi %d (+%lld -%lld) integ %.0f loop_phase %.1f ffe",
         slot, hek_model_phase(), hek_model_mse(), hek_twin_mse(), hek_twin_main_tap(), hek_chan_pi_steps(), later,
         earlier, integ, loop_phase(slot - sim.converge_slot, hek_chan_pi_steps()));
  for (i = main_tap - 2; i <= main_tap + 2; i++) {
    if (i >= 0 && i < 16) printf(" %+.4f/%+.4f", hek_model_ffe_tap(i) / 262144.0, hek_twin_ffe_tap(i));
  }
  printf(" dfe1 %d/%.1f", hek_model_dfe_tap(0), 16.0 * hek_twin_dfe_tap(0));
  {
    double mean[7];
    hek_twin_detector_means_all(mean, 7, 1);
    printf(" u %.0f %.0f %.0f %.0f %.0f %.0f %.0f\n", mean[0], mean[1], mean[2], mean[3], mean[4], mean[5], mean[6]);
  }
}

/* per-block error counts, to show where a slip or a burst happened */
static void print_blocks(const struct symbol_result *model, const struct symbol_result *twin,
                         long long first, long long last) {
  long long block = 20000;
  long long start;
  for (start = first; start <= last; start += block) {
    long long stop = start + block - 1 < last ? start + block - 1 : last;
    long long model_errors = 0;
    long long twin_errors = 0;
    long long model_late = 0;
    long long twin_late = 0;
    double model_sum = 0.0;
    double twin_sum = 0.0;
    long long n;
    for (n = start; n <= stop; n++) {
      long long i = n - sim.converge_slot;
      int far_model = hek_chan_far_symbol(n - model->delay_start);
      int far_twin = hek_chan_far_symbol(n - twin->delay_start);
      if (far_model != 2 && far_model != sim.d_model[i]) model_errors++;
      if (far_twin != 2 && far_twin != sim.d_twin[i]) twin_errors++;
      if (hek_chan_far_symbol(n - model->delay_end) != sim.d_model[i]) model_late++;
      if (hek_chan_far_symbol(n - twin->delay_end) != sim.d_twin[i]) twin_late++;
      model_sum += (double)sim.e_model[i] * sim.e_model[i];
      twin_sum += (double)sim.e_twin[i] * sim.e_twin[i];
    }
    printf("block %lld..%lld: model errors %lld (%lld at end delay) snr %.2f dB, twin errors %lld (%lld) snr %.2f dB\n",
           start - first, stop - first, model_errors, model_late,
           db10((2.0 / 3.0) * SLICER_LEVEL * SLICER_LEVEL * (double)(stop - start + 1) / model_sum),
           twin_errors, twin_late,
           db10((2.0 / 3.0) * SLICER_LEVEL * SLICER_LEVEL * (double)(stop - start + 1) / twin_sum));
  }
}

/* net steps and FFE tap ranges over the measured symbols */
static void print_loop(long long first, long long last) {
  int main_tap = (int)HEK_GET(opt.ctrl, HEK_CTRL_FFE_MAIN);
  double expected = -opt.ppm * 1e-6 * 64.0 * (double)(last - first + 1);
  double side = 0.0;
  int i;
  if (sim.measure_first < 0 || sim.measure_first != first) {
    printf("LOOP no tap record for the measured symbols\n");
    return;
  }
  printf("ffe range over the measured symbols:");
  for (i = 0; i < 16; i++) {
    double range = sim.ffe_max[i] - sim.ffe_min[i];
    if (i < 8) printf(" %d:%+.3f..%+.3f", i, sim.ffe_min[i], sim.ffe_max[i]);
    if (i != main_tap && range > side) side = range;
  }
  printf("\n");
  printf("LOOP closed_at %lld steps %d expected %.1f side_excursion %.4f taps_m1_m_p1 %+.4f %+.4f %+.4f\n",
         hek_twin_timing_closed_at() >= 0 ? hek_twin_timing_closed_at() - sim.converge_slot : -1,
         sim.steps_at_last - sim.steps_at_first, expected, side, hek_twin_ffe_tap(main_tap - 1),
         hek_twin_ffe_tap(main_tap), hek_twin_ffe_tap(main_tap + 1));
}

/* One row of a sweep table, from the twin's figures. to_data counts slots from
   m_c, wait the symbols from the start of the gate's wait to the symbol that
   ended it, and symbols counts only those checked against a known far-end
   symbol. snr_entry covers the first ENTRY_SYMBOLS DATA symbols, snr_db the run. */
static void print_row(int data, long long to_data, double snr_entry, double snr_db, long long errors,
                      long long symbols) {
  double far_phase = 0.0;
  long long wait = data ? sim.twin_data_slot - 3 - sim.twin_gate_start : -1;
  const char *gate = !data ? "-" : sim.twin_gate_expired ? "bound" : "mse";
  int i;
  for (i = 0; i < opt.chan_count; i++) {
    if (strcmp(opt.chan_key[i], "far_phase") == 0) far_phase = opt.chan_value[i];
  }
  printf("ROW %-10s %9.3f %8d %6s %10lld %8lld %6s %9.2f %8.2f %8lld %8lld\n", opt.cable_name, far_phase,
         hek_twin_main_tap(), data ? "yes" : "no", to_data, wait, gate, snr_entry, snr_db, errors, symbols);
}

static void report(void) {
  long long probe_end = sim.probe_slot >= 0 ? sim.probe_slot + PROBE_END : -1;
  printf("cable %s ppm %+.1f seed %d role %d loop %d symmetric %d\n", opt.cable_name, opt.ppm,
         opt.seed, (int)(opt.ctrl & 1u) | (opt.study == STUDY_SLAVE), opt.loop, opt.symmetric);
  printf("gears: ec 0x%06x ffe 0x%06x dfe 0x%06x, ctrl 0x%04x, agc 0x%08x, mse_thr 0x%08x, timing 0x%04x\n",
         read_reg(HEK_EC_GEAR), read_reg(HEK_FFE_GEAR), read_reg(HEK_DFE_GEAR), read_reg(HEK_CTRL),
         read_reg(HEK_AGC), read_reg(HEK_MSE_THR), read_reg(HEK_TIMING));
  printf("slots: probe %lld, probe end %lld, converge %lld, data %lld, last %lld, final phase %d cause %d\n",
         sim.probe_slot, probe_end, sim.converge_slot, sim.data_slot, hek_model_slot(),
         hek_model_phase(), hek_model_cause());
  if (sim.converge_slot < 0) {
    printf("RESULT no CONVERGE: phase %d cause %d\n", hek_model_phase(), hek_model_cause());
    if (opt.study != STUDY_PROBE_INIT) print_row(0, -1, -999.0, -999.0, -1, 0);
    return;
  }

  if (opt.study == STUDY_PROBE_INIT) {
    double model_init = db10(sim.snap_echo / sim.snap_model_error);
    double twin_init = db10(sim.snap_echo / sim.snap_twin_error);
    int complete = sim.erle_on && hek_model_slot() >= sim.end_slot &&
                   (hek_model_phase() == HEK_PHASE_CONVERGE || hek_model_phase() == HEK_PHASE_DATA);
    printf("initial ERLE (load-pass taps frozen, %lld samples, far end silent): model %.2f dB, twin %.2f dB, target 45 dB: %s/%s\n",
           sim.snap_samples, model_init, twin_init, model_init >= 45.0 ? "met" : "NOT met",
           twin_init >= 45.0 ? "met" : "NOT met");
    {
      double model_sq = 0.0;
      double twin_sq = 0.0;
      double worst = 0.0;
      int k;
      for (k = 0; k < TAPS; k++) {
        double truth = hek_chan_echo_tap(k, sim.latency);
        model_sq += (sim.model_tap[k] - truth) * (sim.model_tap[k] - truth);
        twin_sq += (sim.twin_tap[k] - truth) * (sim.twin_tap[k] - truth);
        if (fabs(sim.model_tap[k] - truth) > worst) worst = fabs(sim.model_tap[k] - truth);
      }
      printf("loaded taps against the table: model rms %.4f LSB worst %.4f LSB, twin rms %.4f LSB\n",
             sqrt(model_sq / TAPS), worst, sqrt(twin_sq / TAPS));
    }
    printf("initial ERLE (live, first %d filter pairs, LMS at CHECK_SHIFT): model %.2f dB, twin %.2f dB\n",
           LIVE_PAIRS, sim.live_model, sim.live_twin);
    if (!complete) {
      printf("RESULT converged ERLE not measured: the attempt left CONVERGE/DATA at slot %lld (phase %d cause %d)\n",
             hek_model_slot(), hek_model_phase(), hek_model_cause());
      return;
    }
    sim.erle_model = hek_model_erle_db();
    sim.erle_twin = hek_twin_erle_db();
    printf("converged ERLE (after %lld symbols of LMS with the far end on, over %lld symbols): model %.2f dB, twin %.2f dB, target 55 dB: %s/%s\n",
           opt.symbols, opt.window, sim.erle_model, sim.erle_twin,
           sim.erle_model >= 55.0 ? "met" : "NOT met", sim.erle_twin >= 55.0 ? "met" : "NOT met");
    printf("RESULT probe_init %s init %.2f/%.2f converged %.2f/%.2f data_at %lld\n", opt.cable_name,
           model_init, twin_init, sim.erle_model, sim.erle_twin,
           sim.data_slot >= 0 ? sim.data_slot - probe_end : -1);
    return;
  }

  {
    long long first;
    long long last = sim.last_symbol;
    long long to_data = sim.twin_data_slot >= 0 ? sim.twin_data_slot - sim.converge_slot : -1;
    struct symbol_result model;
    struct symbol_result twin;
    double entry_db;
    if (opt.follow_twin && sim.twin_data_slot >= 0) {
      first = sim.twin_data_slot;
    } else if (opt.follow_twin) {
      first = sim.converge_slot + 60000 < last ? sim.converge_slot + 60000 : last - SYNC_SYMBOLS;
    } else if (sim.data_slot >= 0) {
      printf("model DATA %lld symbols after probe end (target 60000): %s\n", sim.data_slot - probe_end,
             sim.data_slot - probe_end <= 60000 ? "met" : "NOT met");
      first = sim.data_slot;
    } else {
      printf("model DATA not reached (target 60000 symbols after probe end): NOT met\n");
      first = sim.converge_slot + 60000 < last ? sim.converge_slot + 60000 : last - SYNC_SYMBOLS;
    }
    if (opt.follow_twin && sim.data_slot >= 0) {
      printf("model DATA %lld symbols after probe end\n", sim.data_slot - probe_end);
    }
    if (sim.twin_data_slot >= 0) {
      printf("twin DATA criterion met %lld symbols after probe end (target 60000): %s\n",
             sim.twin_data_slot - probe_end, sim.twin_data_slot - probe_end <= 60000 ? "met" : "NOT met");
    } else {
      printf("twin DATA criterion not met\n");
    }
    if (last - first + 1 < 2 * SYNC_SYMBOLS) {
      printf("RESULT %s %s too few symbols to measure (%lld)\n", opt.study_name, opt.cable_name,
             last - first + 1);
      print_row(sim.twin_data_slot >= 0, to_data, -999.0, -999.0, -1, 0);
      return;
    }
    model = measure_symbols(sim.d_model, sim.e_model, first, last);
    twin = measure_symbols(sim.d_twin, sim.e_twin, first, last);
    printf("decision delay: model %d (%d/%d match) end %d (%d/%d), twin %d (%d/%d) end %d (%d/%d)\n",
           model.delay_start, model.match_start, SYNC_SYMBOLS, model.delay_end, model.match_end,
           SYNC_SYMBOLS, twin.delay_start, twin.match_start, SYNC_SYMBOLS, twin.delay_end,
           twin.match_end, SYNC_SYMBOLS);
    print_blocks(&model, &twin, first, last);
    printf("symbols %lld from %s: model snr %.2f dB errors %lld, twin snr %.2f dB errors %lld (unknown far %lld), targets 22 dB and 0 errors\n",
           model.count, sim.data_slot >= 0 ? "DATA entry" : "converge + 60000", model.snr_db,
           model.errors, twin.snr_db, twin.errors, model.unknown);
    printf("RESULT %s %s ppm %+.0f main_tap %d data_at %lld twin_data_at %lld snr %.2f/%.2f errors %lld/%lld symbols %lld pi_steps %d\n",
           opt.study_name, opt.cable_name, opt.ppm, hek_twin_main_tap(),
           sim.data_slot >= 0 ? sim.data_slot - probe_end : -1,
           sim.twin_data_slot >= 0 ? sim.twin_data_slot - probe_end : -1, model.snr_db, twin.snr_db,
           model.errors, twin.errors, model.count, hek_chan_pi_steps());
    entry_db = span_snr_db(sim.e_twin, first, first + ENTRY_SYMBOLS - 1);
    printf("first %d symbols from %s: model snr %.2f dB, twin snr %.2f dB\n", ENTRY_SYMBOLS,
           opt.follow_twin ? "twin DATA entry" : "DATA entry", span_snr_db(sim.e_model, first, first + ENTRY_SYMBOLS - 1),
           entry_db);
    print_row(sim.twin_data_slot >= 0, to_data, entry_db, twin.snr_db, twin.errors, twin.count - twin.unknown);
    print_loop(first, last);
  }
}

/* Acquisition row of the slave: the far-end phase at m_c (launch grid after
   our phase-0 instant, and the far pulse's peak after it in clock cycles),
   symbols from m_c to the FFE reload, the end of acquisition and DATA, the
   slicer SNR over the first ENTRY_SYMBOLS DATA symbols and errors after DATA,
   and the largest movement of the loop phase (net steps less the offset's
   drift) within any MOVE_WINDOW symbols from m_c + MOVE_FIRST to the end,
   the main tap at the end and the mse of the reload's first check. */
static void print_acquisition(void) {
  long long count = sim.steps_count;
  long long to_data = sim.twin_data_slot >= 0 ? sim.twin_data_slot - sim.converge_slot : -1;
  long long closed = hek_twin_timing_closed_at();
  long long reload = hek_twin_reload_at();
  double peak_cycles = fmod(sim.phase_mc + hek_chan_far_peak_delay(), 1.0) * CYCLES_PER_SYMBOL;
  double entry_db = -999.0;
  double move = 0.0;
  long long errors = -1;
  long long checked = 0;
  long long i;
  long long j;
  if (opt.study != STUDY_SLAVE || sim.converge_slot < 0) return;
  if (count < MOVE_FIRST + MOVE_WINDOW) {
    printf("ACQ too few symbols (%lld)\n", count);
    return;
  }
  for (i = MOVE_FIRST; i + MOVE_WINDOW <= count; i++) {
    double start = loop_phase(i, sim.steps_log[i]);
    for (j = i + 1; j < i + MOVE_WINDOW; j++) {
      double away = fabs(loop_phase(j, sim.steps_log[j]) - start);
      if (away > move) move = away;
    }
  }
  if (to_data >= 0 && sim.last_symbol - sim.twin_data_slot + 1 >= 2 * SYNC_SYMBOLS) {
    struct symbol_result twin = measure_symbols(sim.d_twin, sim.e_twin, sim.twin_data_slot, sim.last_symbol);
    entry_db = span_snr_db(sim.e_twin, sim.twin_data_slot, sim.twin_data_slot + ENTRY_SYMBOLS - 1);
    errors = twin.errors;
    checked = twin.count - twin.unknown;
  }
  printf("ACQ %s %+.0f %d %.3f %.3f %.2f %lld %lld %lld %.2f %lld %lld %.1f %d %.0f\n", opt.cable_name, opt.ppm, opt.seed,
         opt.far_phase, sim.phase_mc, peak_cycles, reload >= 0 ? reload - sim.converge_slot : -1,
         closed >= 0 ? closed - sim.converge_slot : -1, to_data, entry_db, errors, checked, move,
         hek_twin_main_tap(), hek_twin_reload_mse());
}

/* Pull-in of the slave's loop against the phase it ends at, and how far the
   phase moves in the master's main-tap window and in the 8,192 symbols after
   it. The final phase is the mean over the last FINAL_SYMBOLS of the run, so
   the run must end well after the loop has settled. */
static void print_pull_in(void) {
  long long count = sim.steps_count;
  long long settled = 0;
  double final = 0.0;
  double window_mean = 0.0;
  double window_low = 1e9;
  double window_high = -1e9;
  double excursion = 0.0;
  double window_net;
  double after_net;
  long long i;
  if (opt.study != STUDY_SLAVE || sim.converge_slot < 0) return;
  if (count <= AFTER_WINDOW_LAST || count < 2 * FINAL_SYMBOLS) {
    printf("PULLIN %s ppm %+.0f ki %u kp %u seed %d too few symbols (%lld)\n", opt.cable_name, opt.ppm,
           HEK_GET(read_reg(HEK_TIMING), HEK_TIMING_KI_SHIFT), HEK_GET(read_reg(HEK_TIMING), HEK_TIMING_KP_SHIFT),
           opt.seed, count);
    return;
  }

  for (i = count - FINAL_SYMBOLS; i < count; i++) final += loop_phase(i, sim.steps_log[i]);
  final /= FINAL_SYMBOLS;
  for (i = 0; i < count; i++) {
    if (fabs(loop_phase(i, sim.steps_log[i]) - final) > SETTLE_STEPS) settled = i + 1;
  }
  if (settled > count - FINAL_SYMBOLS) settled = -1;

  for (i = MAIN_WINDOW_FIRST; i <= MAIN_WINDOW_LAST; i++) {
    double phase = loop_phase(i, sim.steps_log[i]);
    window_mean += phase;
    if (phase < window_low) window_low = phase;
    if (phase > window_high) window_high = phase;
  }
  window_mean /= MAIN_WINDOW_LAST - MAIN_WINDOW_FIRST + 1;
  for (i = MAIN_WINDOW_LAST + 1; i <= AFTER_WINDOW_LAST; i++) {
    double away = loop_phase(i, sim.steps_log[i]) - window_mean;
    if (fabs(away) > fabs(excursion)) excursion = away;
  }

  window_net = loop_phase(MAIN_WINDOW_LAST, sim.steps_log[MAIN_WINDOW_LAST]) -
               loop_phase(MAIN_WINDOW_FIRST, sim.steps_log[MAIN_WINDOW_FIRST]);
  after_net = loop_phase(AFTER_WINDOW_LAST, sim.steps_log[AFTER_WINDOW_LAST]) -
              loop_phase(MAIN_WINDOW_LAST + 1, sim.steps_log[MAIN_WINDOW_LAST + 1]);
  printf("PULLIN %s ppm %+.0f ki %u kp %u seed %d settled_at %lld final %.1f window_net %+.1f window_span %.1f"
         " after_net %+.1f after_excursion %+.1f symbols %lld\n",
         opt.cable_name, opt.ppm, HEK_GET(read_reg(HEK_TIMING), HEK_TIMING_KI_SHIFT),
         HEK_GET(read_reg(HEK_TIMING), HEK_TIMING_KP_SHIFT), opt.seed, settled, final, window_net,
         window_high - window_low, after_net, excursion, count);
}

int main(int argc, char **argv) {
  int i;
  long long next_trace;
  parse_options(argc, argv);
  print_command(argc, argv);

  if (hek_chan_init(opt.cable_path, opt.seed) != 0) {
    fprintf(stderr, "twin_study: cannot load %s\n", opt.cable_path);
    return 1;
  }
  hek_chan_config("ppm", opt.ppm);
  hek_chan_config("noise_db", opt.noise_db);
  for (i = 0; i < opt.chan_count; i++) hek_chan_config(opt.chan_key[i], opt.chan_value[i]);

  memset(&sim, 0, sizeof(sim));
  sim.rng = 0x9E3779B97F4A7C15ULL ^ (uint64_t)(uint32_t)opt.seed * 0x100000001B3ULL;
  if (sim.rng == 0) sim.rng = 1;
  sim.quiet_slot = -1;
  sim.probe_slot = -1;
  sim.filter_slot = -1;
  sim.converge_slot = -1;
  sim.data_slot = -1;
  sim.end_slot = -1;
  sim.twin_data_slot = -1;
  sim.measure_first = -1;
  sim.sweep_index = -1;
  sim.pcs_symbol = random_pam3();
  sim.d_model = calloc(MAX_SYMBOLS, 1);
  sim.d_twin = calloc(MAX_SYMBOLS, 1);
  sim.e_model = calloc(MAX_SYMBOLS, sizeof(float));
  sim.e_twin = calloc(MAX_SYMBOLS, sizeof(float));
  sim.steps_log = calloc(MAX_SYMBOLS, sizeof(int));
  if (!sim.d_model || !sim.d_twin || !sim.e_model || !sim.e_twin || !sim.steps_log) {
    fprintf(stderr, "twin_study: out of memory\n");
    return 1;
  }

  hek_model_reset();
  hek_twin_reset();
  hek_twin_timing_config(opt.loop, opt.symmetric, opt.hold);
  hek_twin_main_rule(opt.main_rule);
  hek_twin_main_pairs(opt.main_pairs);
  hek_twin_main_hold(opt.main_hold);
  for (i = 0; i < opt.option_count; i++) hek_twin_timing_option(opt.option_key[i], opt.option_value[i]);
  hek_model_stream_enable(HEK_S_EQIN, 0);
  hek_model_stream_enable(HEK_S_FFE, 0);
  hek_model_stream_enable(HEK_S_DECISION, 0);
  hek_model_stream_enable(HEK_S_EVENT, 0);

  /* registers, then START with three retries */
  if (opt.study == STUDY_SLAVE) opt.ctrl |= HEK_CTRL_ROLE_MASK;
  for (i = 0; i < 16; i++) run_cycle();
  if (!(opt.ctrl & HEK_CTRL_ROLE_MASK)) write_both(HEK_PEER, MASTER_PEER);
  for (i = 0; i < opt.write_count; i++) {
    if (opt.writes[i].addr != HEK_CTRL) write_both(opt.writes[i].addr, opt.writes[i].data);
  }
  write_both(HEK_CTRL, opt.eq_hold > 0 ? opt.ctrl | HEK_CTRL_FFE_FREEZE_MASK | HEK_CTRL_DFE_FREEZE_MASK : opt.ctrl);
  write_both(HEK_TRAIN, HEK_SET(HEK_TRAIN_START, 1) | HEK_SET(HEK_TRAIN_RETRIES, 3));

  next_trace = opt.trace;
  while (!sim.done) {
    run_cycle();
    if (opt.eq_hold > 0 && sim.converge_slot >= 0 && hek_model_slot() == sim.converge_slot + opt.eq_hold) {
      opt.eq_hold = 0;
      write_both(HEK_CTRL, opt.ctrl);
    }
    if (opt.sweep > 0) sweep_step();
    if (opt.trace > 0 && sim.converge_slot >= 0 && hek_model_slot() - sim.converge_slot >= next_trace) {
      trace_line();
      next_trace += opt.trace;
    }
  }
  report();
  print_pulse();
  print_pull_in();
  print_acquisition();
  return 0;
}
