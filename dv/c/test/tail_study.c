/* Echo tail beyond the span: initial and converged ERLE with and without the tail, and the one-pole bound. */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hek_channel.h"
#include "hek_model.h"
#include "hek_regs.h"
#include "hek_twin.h"

#define SPAN 96
#define FILTER_FIRST 32891
#define INITIAL_PAIRS 256
#define CHECK_BLOCKS 16
#define BLOCK_PAIRS 64
#define CONVERGE_LIMIT 200000
#define RUN_LIMIT 400000
#define TABLE_STEPS_PER_SYMBOL 64

/* residual check off and CONVERGE held, so every cable reaches the LMS window */
#define STUDY_RESID 0x007AFFFFu
#define STUDY_CONVERGE 0x00400AFFu

/* HOLD takes its loud blocks against RESID_THR as well, so the threshold goes
   back to its reset value at HOLD entry. Otherwise no block can be loud and
   HOLD times out. */
#define HOLD_RESID ((STUDY_RESID & ~HEK_RESID_THR_MASK) | (HEK_RESID_RESET & HEK_RESID_THR_MASK))

/* Two loud blocks end HOLD, as in the single-instance testbench. With the far
   end silent the noise is raised for HOLD alone, where the DC loop and every
   LMS hold, so that an open line with no far end can leave it. */
#define HOLD_NOISE_DB -20.0
#define STUDY_PEER 0x00024002u

/* Designs: no tail, the specified tail in fixed point, the same with u
   started cold at the window, the same with truncating decay shifts, its
   float form, the float form with the table's least-squares gain in place of
   the correlated one, and the one-pole bound of the table alone (no
   simulation). --step 0 runs without the tail's LMS. */
enum design { DESIGN_OFF, DESIGN_FIXED, DESIGN_COLD, DESIGN_FLOOR, DESIGN_FLOAT, DESIGN_TABLE, DESIGN_BOUND };

static const char *const design_names[] = {"off", "fixed", "cold", "floor", "float", "table", "bound"};

#define STUDY_PN_SEED 0x0089
#define STUDY_TAIL_STEP 18
#define STUDY_GAIN_FRAC 2
#define WARM_STEPS 512
#define PERIOD 32767

/* poles of the bound's search: r = 0 to 0.9995 in steps of 0.0005 */
#define BOUND_FIRST 0.0
#define BOUND_STEP 0.0005
#define BOUND_COUNT 2000

static struct {
  const char *cable;
  char cable_path[512];
  int seed;
  enum design design;
  int shift_a;
  int shift_b;
  double ratio;
  int step;
  int frac;
  int state_frac;
  int spread;
  int lag;
  int warm;
  int lms_load;
  double offset;
  double gain[2];
  int gain_set;
  int pn_seed;
  int far_on;
  int far_below_set;
  double far_below;
  int reach;
  int latency;
  long long symbols;
  long long window;
  double noise_db;
  int header;
} opt;

static struct {
  long long cycle;
  int adc_strobe;
  int adc_data;
  double echo;
  int pcs_symbol;
  uint64_t rng;
  int latency;
  unsigned ctrl;

  long long probe_slot;
  long long filter_slot;
  long long hold_slot;
  long long converge_slot;
  long long last_slot;
  int ctrl_due;
  int resid_due;

  /* ERLE windows: 0 initial (EC frozen), 1 after LMS */
  int window_open[2];
  int window_done[2];
  double model_db[2];
  double twin_db[2];

  /* a line with no echo is judged by its error power instead of its ERLE */
  int echo_free;

  /* k_p and the tail's estimate over the window after LMS, in LSB */
  long long spread_count;
  double gain_sum[2];
  double gain_square[2];
  double estimate_square[2];
  double mismatch_worst;

  /* the twin's residual check blocks, in LSB^2 */
  double block_sum[CHECK_BLOCKS];
  double block_worst;
} sim;

static void usage(void) {
  fprintf(stderr,
          "usage: tail_study --cable NAME|PATH [--cases DIR] [--seed N] [--design off|fixed|cold|floor|float|table|bound]\n"
          "  [--pole A,B] [--ratio R] [--step S] [--frac F] [--state-frac F] [--spread 1] [--lag J]\n"
          "  [--warm 0|1] [--lms-load 0|1] [--offset LSB]\n"
          "  [--far silent|on] [--far-below DB] [--pn-seed S] [--gain K0,K1] [--latency L] [--symbols N] [--window N]\n"
          "  [--noise-db X] [--header 1]\n"
          "       tail_study --reach 1 [--pole A,B] [--pn-seed S]\n");
  exit(2);
}

static void parse_options(int argc, char **argv) {
  const char *cases = "dv/tests/cases";
  int i;
  opt.cable = "c1000_open";
  opt.seed = 1;
  opt.design = DESIGN_OFF;
  opt.shift_a = 6;
  opt.shift_b = 7;
  opt.step = STUDY_TAIL_STEP;
  opt.frac = STUDY_GAIN_FRAC;
  opt.lag = 96;
  opt.warm = 1;
  opt.latency = 1;
  opt.pn_seed = STUDY_PN_SEED;
  opt.symbols = 50000;
  opt.window = 4096;
  opt.noise_db = -60.0;
  for (i = 1; i + 1 < argc; i += 2) {
    const char *key = argv[i];
    const char *value = argv[i + 1];
    if (strcmp(key, "--cable") == 0) {
      opt.cable = value;
    } else if (strcmp(key, "--cases") == 0) {
      cases = value;
    } else if (strcmp(key, "--seed") == 0) {
      opt.seed = atoi(value);
    } else if (strcmp(key, "--design") == 0) {
      int d;
      for (d = 0; d <= DESIGN_BOUND; d++) {
        if (strcmp(value, design_names[d]) == 0) break;
      }
      if (d > DESIGN_BOUND) usage();
      opt.design = (enum design)d;
    } else if (strcmp(key, "--pole") == 0) {
      if (sscanf(value, "%d,%d", &opt.shift_a, &opt.shift_b) != 2) usage();
    } else if (strcmp(key, "--ratio") == 0) {
      opt.ratio = atof(value);
    } else if (strcmp(key, "--step") == 0) {
      opt.step = atoi(value);
    } else if (strcmp(key, "--frac") == 0) {
      opt.frac = atoi(value);
    } else if (strcmp(key, "--state-frac") == 0) {
      opt.state_frac = atoi(value);
    } else if (strcmp(key, "--spread") == 0) {
      opt.spread = atoi(value);
    } else if (strcmp(key, "--lag") == 0) {
      opt.lag = atoi(value);
    } else if (strcmp(key, "--warm") == 0) {
      opt.warm = atoi(value);
    } else if (strcmp(key, "--lms-load") == 0) {
      opt.lms_load = atoi(value);
    } else if (strcmp(key, "--gain") == 0) {
      if (sscanf(value, "%lf,%lf", &opt.gain[0], &opt.gain[1]) != 2) usage();
      opt.gain_set = 1;
    } else if (strcmp(key, "--pn-seed") == 0) {
      opt.pn_seed = (int)strtol(value, NULL, 0);
      if (opt.pn_seed < 0 || opt.pn_seed > 0x7FFF) usage();
    } else if (strcmp(key, "--offset") == 0) {
      opt.offset = atof(value);
    } else if (strcmp(key, "--far") == 0) {
      if (strcmp(value, "on") == 0) {
        opt.far_on = 1;
      } else if (strcmp(value, "silent") == 0) {
        opt.far_on = 0;
      } else {
        usage();
      }
    } else if (strcmp(key, "--far-below") == 0) {
      opt.far_on = 1;
      opt.far_below_set = 1;
      opt.far_below = atof(value);
    } else if (strcmp(key, "--reach") == 0) {
      opt.reach = atoi(value);
    } else if (strcmp(key, "--latency") == 0) {
      opt.latency = atoi(value);
      if (opt.latency < 0 || opt.latency > 7) usage();
    } else if (strcmp(key, "--symbols") == 0) {
      opt.symbols = atoll(value);
    } else if (strcmp(key, "--window") == 0) {
      opt.window = atoll(value);
    } else if (strcmp(key, "--noise-db") == 0) {
      opt.noise_db = atof(value);
    } else if (strcmp(key, "--header") == 0) {
      opt.header = atoi(value);
    } else {
      usage();
    }
  }
  if (i != argc || opt.shift_a < 1 || opt.shift_a > 12 || opt.shift_b < 0 || opt.shift_b > 12 || opt.step < 0 ||
      opt.frac < 0 || opt.frac > 8 || opt.step > 16 + opt.frac ||
      opt.state_frac < 0 || opt.state_frac > opt.frac || opt.symbols <= 0 || opt.window <= 0) {
    usage();
  }
  if (strchr(opt.cable, '/') != NULL) {
    snprintf(opt.cable_path, sizeof(opt.cable_path), "%s", opt.cable);
  } else {
    snprintf(opt.cable_path, sizeof(opt.cable_path), "%s/%s.tab", cases, opt.cable);
  }
}

static uint64_t next_random(void) {
  sim.rng ^= sim.rng >> 12;
  sim.rng ^= sim.rng << 25;
  sim.rng ^= sim.rng >> 27;
  return sim.rng * 0x2545F4914F6CDD1DULL;
}

static int random_pam3(void) { return (int)(((next_random() >> 32) * 3ULL) >> 32) - 1; }

/* The echo of the table on the tap grid (tap k at step 32k), zero past its end. */
static double *read_taps(long *count) {
  FILE *file = fopen(opt.cable_path, "r");
  char line[256];
  double *echo;
  double *taps;
  long length = -1;
  long read = 0;
  long k;
  int in_echo = 0;
  if (file == NULL) return NULL;
  while (fgets(line, sizeof(line), file) != NULL) {
    if (sscanf(line, "echo_length %ld", &length) == 1) break;
  }
  if (length <= 0) {
    fclose(file);
    return NULL;
  }
  echo = calloc((size_t)length, sizeof(double));
  while (echo != NULL && read < length && fgets(line, sizeof(line), file) != NULL) {
    if (!in_echo) {
      in_echo = strncmp(line, "echo", 4) == 0 && line[4] != '_';
      continue;
    }
    echo[read++] = strtod(line, NULL);
  }
  fclose(file);
  if (echo == NULL || read < length) {
    free(echo);
    return NULL;
  }
  *count = (length + TABLE_STEPS_PER_SYMBOL / 2 - 1) / (TABLE_STEPS_PER_SYMBOL / 2);
  taps = calloc((size_t)*count, sizeof(double));
  for (k = 0; taps != NULL && k < *count; k++) taps[k] = echo[(TABLE_STEPS_PER_SYMBOL / 2) * k];
  free(echo);
  return taps;
}

/* a "# key value" line of the table's header, or -1 */
static double table_header(const char *key) {
  FILE *file = fopen(opt.cable_path, "r");
  char line[256];
  char name[64];
  double value = -1.0;
  double read;
  if (file == NULL) return -1.0;
  while (fgets(line, sizeof(line), file) != NULL && line[0] == '#') {
    if (sscanf(line, "# %63s %lf", name, &read) == 2 && strcmp(name, key) == 0) {
      value = read;
      break;
    }
  }
  fclose(file);
  return value;
}

/* Least-squares fit of g_p * r^i to the taps at lags SPAN + i of phase p,
   the span itself taken as exact: the gains and the ERLE it leaves. */
static double fit_tail(const double *taps, long count, double ratio, double gain[2]) {
  double echo = 0.0;
  double left = 0.0;
  int p;
  long k;
  for (k = 0; k < count; k++) echo += taps[k] * taps[k];
  for (p = 0; p < 2; p++) {
    double cross = 0.0;
    double weight = 1.0;
    double tail = 0.0;
    for (k = 2 * SPAN + p; k < count; k += 2) {
      cross += taps[k] * weight;
      tail += taps[k] * taps[k];
      weight *= ratio;
    }
    gain[p] = cross * (1.0 - ratio * ratio);
    left += tail - cross * gain[p];
  }
  return left > 0.0 ? 10.0 * log10(echo / left) : 300.0;
}

static void window_start(int w) {
  hek_model_erle_start();
  hek_twin_measure_start();
  sim.window_open[w] = 1;
}

static void window_end(int w) {
  sim.model_db[w] = sim.echo_free ? 0.0 : hek_model_erle_db();
  sim.twin_db[w] = sim.echo_free ? hek_twin_error_db() : hek_twin_erle_db();
  sim.window_open[w] = 0;
  sim.window_done[w] = 1;
}

/* the fixed form's k_p and estimate of one slot of the window after LMS */
static void spread_add(void) {
  int p;
  sim.spread_count++;
  for (p = 0; p < 2; p++) {
    double gain = ldexp((double)hek_twin_tail_value("k", p), -16 - opt.frac);
    double estimate = floor(ldexp((double)hek_twin_tail_value("t", p), -8 - opt.state_frac)) / 256.0;
    sim.gain_sum[p] += gain;
    sim.gain_square[p] += gain * gain;
    sim.estimate_square[p] += estimate * estimate;
  }
}

/* how far t_p has left k_p * u since CONVERGE began, in LSB */
static void mismatch_add(void) {
  double unit = ldexp((double)hek_twin_tail_value("u", 0), -16);
  int p;
  for (p = 0; p < 2; p++) {
    double state = ldexp((double)hek_twin_tail_value("t", p), -16 - opt.state_frac);
    double gain = ldexp((double)hek_twin_tail_value("k", p), -16 - opt.frac);
    double mismatch = fabs(state - gain * unit);
    if (mismatch > sim.mismatch_worst) sim.mismatch_worst = mismatch;
  }
}

/* mean and rms spread of k_p over the window, the power of the tail's
   estimate, and the largest distance of t_p from k_p * u */
static void spread_row(void) {
  double count = (double)(sim.spread_count > 0 ? sim.spread_count : 1);
  int p;
  printf("spread %-11s %4d %4d %4d %4d", opt.cable, opt.seed, opt.step, opt.frac, opt.state_frac);
  for (p = 0; p < 2; p++) {
    double mean = sim.gain_sum[p] / count;
    double variance = sim.gain_square[p] / count - mean * mean;
    printf(" %+9.5f %9.5f %10.6f", mean, sqrt(variance > 0.0 ? variance : 0.0), sim.estimate_square[p] / count);
  }
  printf(" %.6f\n", sim.mismatch_worst);
}

/* residual-check block of pair n, or -1 outside the check */
static int check_block(long long n) {
  long long first;
  if (sim.filter_slot < 0) return -1;
  first = sim.filter_slot + (1LL << (int)HEK_GET(HEK_RESID_RESET, HEK_RESID_SETTLE_EXP));
  if (n < first || n >= first + CHECK_BLOCKS * BLOCK_PAIRS) return -1;
  return (int)((n - first) / BLOCK_PAIRS);
}

static void block_add(long long n, double residual) {
  int block = check_block(n);
  double e = floor(residual);
  if (block < 0) return;
  if (e > 2047.0) e = 2047.0;
  if (e < -2048.0) e = -2048.0;
  sim.block_sum[block] += e * e;
}

static void on_slot(long long slot, int phase) {
  if (phase == HEK_PHASE_PROBE && sim.probe_slot < 0) {
    sim.probe_slot = slot;
    sim.filter_slot = slot + sim.latency + FILTER_FIRST;
  }
  if (phase == HEK_PHASE_CORRELATE && !(sim.ctrl & HEK_CTRL_EC_FREEZE_MASK) && !sim.window_done[0]) {
    sim.ctrl |= HEK_CTRL_EC_FREEZE_MASK;
    sim.ctrl_due = 1;
  }
  if (sim.filter_slot >= 0 && slot == sim.filter_slot) window_start(0);
  if (sim.filter_slot >= 0 && slot == sim.filter_slot + INITIAL_PAIRS && sim.window_open[0]) {
    window_end(0);
    sim.ctrl &= ~HEK_CTRL_EC_FREEZE_MASK;
    sim.ctrl_due = 1;
  }
  /* the master waits in HOLD for the far end's blocks */
  if (phase == HEK_PHASE_HOLD && sim.hold_slot < 0) {
    sim.hold_slot = slot;
    sim.resid_due = 1;
    if (opt.far_on) {
      hek_chan_config("far_start", (double)sim.cycle / 10.0);
    } else {
      hek_chan_config("noise_db", HOLD_NOISE_DB);
    }
  }
  /* with the far end silent, HOLD ends on loud noise instead */
  if (phase == HEK_PHASE_CONVERGE && sim.converge_slot < 0) {
    sim.converge_slot = slot;
    if (!opt.far_on) hek_chan_config("noise_db", opt.noise_db);
  }
  if (sim.converge_slot >= 0 && slot == sim.converge_slot + opt.symbols) window_start(1);
  if (sim.window_open[1] && slot == sim.converge_slot + opt.symbols + opt.window) window_end(1);
  if (sim.window_open[1]) spread_add();
  if (sim.converge_slot >= 0 && opt.design == DESIGN_FIXED) mismatch_add();
  sim.last_slot = slot;
}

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
  hek_twin_cycle(sim.adc_strobe, sim.adc_data, sim.pcs_symbol);
  if (sim.adc_strobe) {
    hek_model_truth(sim.echo);
    hek_twin_truth(sim.echo);
    block_add(hek_twin_slot(), hek_twin_residual());
  }

  while (hek_model_pop(HEK_S_DAC, &index, &a, &b, &c)) {
    dac_strobe = 1;
    dac_symbol = (int)a;
  }
  while (hek_model_pop(HEK_S_TXREQ, &index, &a, &b, &c)) sim.pcs_symbol = random_pam3();
  while (hek_model_pop(HEK_S_STEP, &index, &a, &b, &c)) {
    pi_step = 1;
    pi_dir = (int)a;
  }
  while (hek_model_pop(HEK_S_PHASE, &index, &a, &b, &c)) on_slot(index, (int)a);

  hek_chan_cycle(dac_strobe, dac_symbol, pi_step, pi_dir, &sim.adc_strobe, &sim.adc_data);
  if (sim.adc_strobe) sim.echo = hek_chan_echo();
  sim.cycle++;
}

static void write_both(unsigned addr, unsigned data) {
  hek_model_apb_write((int)addr, data);
  hek_twin_apb_write((int)addr, data);
  run_cycle();
}

static void print_header(void) {
  printf("%-11s %4s %-6s %-6s %-6s %-7s %4s %8s %8s %7s %7s %8s %8s %8s\n", "cable", "seed", "pn", "design", "case",
         "pole", "step", "k0", "k1", "init", "lms", "check", "init_ref", "lms_ref");
}

/* far end and offset of the run: "-" for far end silent and no offset */
static void case_text(char *text, size_t size) {
  int used = 0;
  text[0] = '\0';
  if (opt.offset != 0.0) used += snprintf(text + used, size - (size_t)used, "dc%.0f", opt.offset);
  if (opt.far_on && opt.far_below_set) {
    snprintf(text + used, size - (size_t)used, "%sfar%.0f", used ? "+" : "", opt.far_below);
  } else if (opt.far_on) {
    snprintf(text + used, size - (size_t)used, "%sfar", used ? "+" : "");
  } else if (!used) {
    snprintf(text, size, "-");
  }
}

/* Spec arithmetic alone, no channel: what the 512 warm steps leave of a cold
   start, and the largest partial sum of v over the window, which sets the
   raw DC offset at which P_p reaches its 32-bit limit. */
static int reach_row(void) {
  static int symbol[PERIOD];
  uint32_t state = (uint32_t)opt.pn_seed;
  double ratio = 1.0 - ldexp(1.0, -opt.shift_a) - (opt.shift_b > 0 ? ldexp(1.0, -opt.shift_b) : 0.0);
  int64_t u = 0;
  int64_t sum = 0;
  int64_t largest = 0;
  int m;
  for (m = 0; m < PERIOD; m++) {
    uint32_t f = (((state >> 14) ^ (state >> 13)) & 1u) | (state == 0 ? 1u : 0u);
    state = ((state << 1) | f) & 0x7FFFu;
    symbol[m] = f ? 1 : -1;
  }
  for (m = PERIOD - WARM_STEPS; m < PERIOD + PERIOD; m++) {
    int64_t decayed = u - ((u + ((int64_t)1 << (opt.shift_a - 1))) >> opt.shift_a);
    int64_t v;
    if (opt.shift_b > 0) decayed -= (u + ((int64_t)1 << (opt.shift_b - 1))) >> opt.shift_b;
    u = decayed + symbol[m % PERIOD] * ((int64_t)1 << 16);
    if (u > (1 << 23) - 1) u = (1 << 23) - 1;
    if (u < -(1 << 23)) u = -(1 << 23);
    if (m < PERIOD) continue;
    v = (u + (1 << 9)) >> 10;
    if (v > (1 << 13) - 1) v = (1 << 13) - 1;
    if (v < -(1 << 13)) v = -(1 << 13);
    sum += v;
    if (llabs(sum) > largest) largest = llabs(sum);
  }
  printf("reach %d,%-3d 0x%04X %7.3f %9lld %7.0f\n", opt.shift_a, opt.shift_b, opt.pn_seed, pow(ratio, WARM_STEPS),
         (long long)largest, ldexp(1.0, 31) / (double)largest);
  return 0;
}

static void pole_text(char *text, size_t size) {
  if (opt.ratio > 0.0) {
    snprintf(text, size, "%.4f", opt.ratio);
  } else {
    snprintf(text, size, "%d,%d", opt.shift_a, opt.shift_b);
  }
}

/* the bound's row: best pole of the search, no simulation */
static int bound_row(void) {
  long count = 0;
  double *taps = read_taps(&count);
  double gain[2];
  double best_db = -1.0;
  double best_ratio = 0.0;
  double best_gain[2] = {0.0, 0.0};
  char text[16];
  int i;
  if (taps == NULL) {
    fprintf(stderr, "tail_study: cannot read the echo of %s\n", opt.cable_path);
    return 1;
  }
  for (i = 0; i < BOUND_COUNT; i++) {
    double ratio = BOUND_FIRST + BOUND_STEP * i;
    double db = fit_tail(taps, count, ratio, gain);
    if (db > best_db) {
      best_db = db;
      best_ratio = ratio;
      best_gain[0] = gain[0];
      best_gain[1] = gain[1];
    }
  }
  free(taps);
  if (best_db >= 300.0) {
    printf("%-11s %4d %-6s %-6s %-6s %-7s %4s %+8.4f %+8.4f %7s %7s %8s %8s %8s\n", opt.cable, opt.seed, "-", "bound",
           "-", "-", "-", 0.0, 0.0, "inf", "inf", "-", "-", "-");
    return 0;
  }
  snprintf(text, sizeof(text), "%.4f", best_ratio);
  printf("%-11s %4d %-6s %-6s %-6s %-7s %4s %+8.4f %+8.4f %7.2f %7.2f %8s %8s %8s\n", opt.cable, opt.seed, "-", "bound",
         "-", text, "-", best_gain[0], best_gain[1], best_db, best_db, "-", "-", "-");
  return 0;
}

int main(int argc, char **argv) {
  int design_mode = HEK_TWIN_TAIL_OFF;
  double ratio;
  char text[16];
  char case_name[32];
  int block;
  int i;
  parse_options(argc, argv);
  if (opt.header) {
    print_header();
    return 0;
  }
  if (opt.reach) return reach_row();
  if (opt.design == DESIGN_BOUND) return bound_row();
  if (hek_chan_init(opt.cable_path, opt.seed) != 0) {
    fprintf(stderr, "tail_study: cannot load %s\n", opt.cable_path);
    return 1;
  }
  hek_chan_config("noise_db", opt.noise_db);
  if (opt.offset != 0.0) hek_chan_config("adc_offset", opt.offset);
  if (opt.far_below_set) {
    double echo_power = table_header("echo_power");
    double far_power = table_header("far_power");
    if (echo_power <= 0.0 || far_power <= 0.0) {
      fprintf(stderr, "tail_study: %s has no echo or far-end power for --far-below\n", opt.cable_path);
      return 1;
    }
    hek_chan_config("far_gain_db", 10.0 * log10(echo_power / far_power) - opt.far_below);
  }

  memset(&sim, 0, sizeof(sim));
  sim.echo_free = table_header("echo_power") == 0.0;
  sim.rng = 0x9E3779B97F4A7C15ULL ^ (uint64_t)(uint32_t)opt.seed * 0x100000001B3ULL;
  sim.probe_slot = -1;
  sim.filter_slot = -1;
  sim.hold_slot = -1;
  sim.converge_slot = -1;
  sim.ctrl = (HEK_CTRL_RESET & ~HEK_CTRL_CONV_LATENCY_MASK) | HEK_SET(HEK_CTRL_CONV_LATENCY, (unsigned)opt.latency);
  hek_chan_config("conv_latency", opt.latency);
  sim.latency = (int)HEK_GET(sim.ctrl, HEK_CTRL_CONV_LATENCY);
  sim.pcs_symbol = random_pam3();

  hek_model_reset();
  hek_twin_reset();
  if (opt.design == DESIGN_FLOAT || opt.design == DESIGN_TABLE) design_mode = HEK_TWIN_TAIL_FLOAT;
  if (opt.design == DESIGN_FIXED || opt.design == DESIGN_COLD || opt.design == DESIGN_FLOOR) {
    design_mode = HEK_TWIN_TAIL_FIXED;
  }
  if (opt.design == DESIGN_COLD) opt.warm = 0;
  hek_twin_tail_config(design_mode, opt.shift_a, opt.shift_b);
  if (opt.ratio > 0.0) hek_twin_tail_option("ratio", opt.ratio);
  hek_twin_tail_option("frac", opt.frac);
  hek_twin_tail_option("state_frac", opt.state_frac);
  hek_twin_tail_option("step", opt.step);
  hek_twin_tail_option("lag", opt.lag);
  hek_twin_tail_option("warm", opt.warm);
  hek_twin_tail_option("lms_load", opt.lms_load);
  hek_twin_tail_option("floor_decay", opt.design == DESIGN_FLOOR);
  ratio = opt.ratio > 0.0 ? opt.ratio
                          : 1.0 - ldexp(1.0, -opt.shift_a) - (opt.shift_b > 0 ? ldexp(1.0, -opt.shift_b) : 0.0);
  if (opt.design == DESIGN_TABLE) {
    long count = 0;
    double *taps = read_taps(&count);
    double gain[2];
    if (taps == NULL) {
      fprintf(stderr, "tail_study: cannot read the echo of %s\n", opt.cable_path);
      return 1;
    }
    fit_tail(taps, count, ratio, gain);
    free(taps);
    hek_twin_tail_override(0, gain[0]);
    hek_twin_tail_override(1, gain[1]);
  }
  if (opt.gain_set) {
    hek_twin_tail_override(0, opt.gain[0]);
    hek_twin_tail_override(1, opt.gain[1]);
  }
  hek_model_stream_enable(HEK_S_EQIN, 0);
  hek_model_stream_enable(HEK_S_FFE, 0);
  hek_model_stream_enable(HEK_S_SLICER, 0);
  hek_model_stream_enable(HEK_S_DECISION, 0);
  hek_model_stream_enable(HEK_S_EVENT, 0);
  hek_model_stream_enable(HEK_S_RESID, 0);

  for (i = 0; i < 16; i++) run_cycle();
  write_both(HEK_RESID, STUDY_RESID);
  write_both(HEK_CONVERGE, STUDY_CONVERGE);
  write_both(HEK_PEER, STUDY_PEER);
  write_both(HEK_CTRL, sim.ctrl);
  write_both(HEK_PN_SEED, (unsigned)opt.pn_seed);
  /* the study's designs stand in for the specified tail, so the model and the
     twin run without theirs */
  write_both(HEK_TAIL, HEK_TAIL_RESET & ~HEK_TAIL_EN_MASK);
  write_both(HEK_TRAIN, HEK_SET(HEK_TRAIN_START, 1) | HEK_SET(HEK_TRAIN_RETRIES, 0));

  while (!sim.window_done[1] && sim.cycle < 10LL * (RUN_LIMIT + opt.symbols + opt.window)) {
    run_cycle();
    /* writes go between cycles, never from inside one */
    if (sim.ctrl_due) {
      sim.ctrl_due = 0;
      write_both(HEK_CTRL, sim.ctrl);
    }
    if (sim.resid_due) {
      sim.resid_due = 0;
      write_both(HEK_RESID, HOLD_RESID);
    }
    if (sim.converge_slot < 0 && sim.probe_slot >= 0 && sim.last_slot > sim.probe_slot + CONVERGE_LIMIT) break;
    if (sim.converge_slot >= 0 && hek_model_phase() != HEK_PHASE_CONVERGE && hek_model_phase() != HEK_PHASE_DATA) {
      break;
    }
  }

  sim.block_worst = 0.0;
  for (block = 0; block < CHECK_BLOCKS; block++) {
    double energy = sim.block_sum[block] / (2.0 * BLOCK_PAIRS);
    if (energy > sim.block_worst) sim.block_worst = energy;
  }
  pole_text(text, sizeof(text));
  case_text(case_name, sizeof(case_name));
  printf("%-11s %4d 0x%04X %-6s %-6s %-7s %4d %+8.4f %+8.4f %7.2f", opt.cable, opt.seed, opt.pn_seed,
         design_names[opt.design], case_name, opt.design == DESIGN_OFF ? "-" : text, opt.step, ldexp((double)hek_twin_tail_value("k_load_q16", 0), -16),
         ldexp((double)hek_twin_tail_value("k_load_q16", 1), -16),
         sim.window_done[0] ? sim.twin_db[0] : -999.0);
  if (!sim.window_done[1]) {
    if (sim.echo_free) {
      printf(" %7s %8.1f %8s %8s\n", "none", sim.block_worst, "-", "none");
    } else {
      printf(" %7s %8.1f %8.2f %8s\n", "none", sim.block_worst, sim.window_done[0] ? sim.model_db[0] : -999.0, "none");
    }
    fprintf(stderr, "tail_study: %s seed %d %s left before the LMS window (phase %d cause %d)\n", opt.cable,
            opt.seed, design_names[opt.design], hek_model_phase(), hek_model_cause());
    return 1;
  }
  if (sim.echo_free) {
    printf(" %7.2f %8.1f %8s %8s\n", sim.twin_db[1], sim.block_worst, "-", "-");
  } else {
    printf(" %7.2f %8.1f %8.2f %8.2f\n", sim.twin_db[1], sim.block_worst, sim.model_db[0], sim.model_db[1]);
  }
  if (opt.spread) spread_row();
  return 0;
}
