/* Self-test of the line channel against independent computations. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../hek_channel.h"

#define TABLE_MAX 65536
#define GRID_PER_TAP 32

static int failures;

#define CHECK(cond, ...)                    \
  do {                                      \
    if (!(cond)) {                          \
      failures++;                           \
      fprintf(stderr, "FAIL %s:%d: ", __FILE__, __LINE__); \
      fprintf(stderr, __VA_ARGS__);         \
      fprintf(stderr, "\n");                \
    }                                       \
  } while (0)

/* our own reading of the echo values, independent of the channel's loader */
static double table_echo[TABLE_MAX];
static long table_length;

static int read_echo(const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  int inside = 0;
  table_length = 0;
  if (file == NULL) {
    return -1;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    if (strncmp(line, "echo", 4) == 0 && (line[4] == '\n' || line[4] == '\0')) {
      inside = 1;
    } else if (strncmp(line, "far", 3) == 0 && (line[3] == '\n' || line[3] == '\0')) {
      break;
    } else if (inside && table_length < TABLE_MAX) {
      table_echo[table_length++] = strtod(line, NULL);
    }
  }
  fclose(file);
  return table_length > 0 ? 0 : -1;
}

static double echo_index(long index) {
  return (index >= 0 && index < table_length) ? table_echo[index] : 0.0;
}

static void quiet_channel(void) {
  hek_chan_config("noise_db", -300);
  hek_chan_config("far_start", -1);
}

/* strobe spacing without steps; instant i at 160 i + skew ticks is returned
   by the call of the cycle it falls in */
static void test_spacing(const char *table, int skew) {
  int strobe;
  int data;
  long long last = -1;
  long gaps = 0;
  long long instant = 0;
  CHECK(hek_chan_init(table, 1) == 0, "init %s", table);
  quiet_channel();
  hek_chan_config("adc_skew", skew);
  for (long long cycle = 0; cycle < 100000; cycle++) {
    hek_chan_cycle(0, 0, 0, 0, &strobe, &data);
    if (strobe) {
      CHECK(cycle == (160 * instant + skew) / 32, "skew %d: instant %lld in call %lld", skew,
            instant, cycle);
      instant++;
      if (last >= 0) {
        CHECK(cycle - last == 5, "gap %lld at cycle %lld", cycle - last, cycle);
        gaps++;
      }
      last = cycle;
    }
  }
  CHECK(gaps == 19999, "%ld gaps in 100000 cycles", gaps);
}

/*
 * One step: the sample instants sit at skew ticks of T/320 in their cycle
 * (32 ticks), and a step moves them by 5 ticks. We expect a gap of 6 exactly
 * when skew + 5 >= 32 for a later step, and 4 when skew - 5 < 0 for an earlier
 * one.
 */
static void test_one_step(const char *table, int skew, int dir) {
  int strobe;
  int data;
  long long last = -1;
  int odd_gaps = 0;
  int expected_gap = 5;
  if (dir == 0 && skew + 5 >= 32) {
    expected_gap = 6;
  }
  if (dir == 1 && skew - 5 < 0) {
    expected_gap = 4;
  }
  CHECK(hek_chan_init(table, 2) == 0, "init");
  quiet_channel();
  hek_chan_config("adc_skew", skew);
  for (long long cycle = 0; cycle < 2000; cycle++) {
    int step = cycle == 1002;
    hek_chan_cycle(0, 0, step, dir, &strobe, &data);
    if (strobe) {
      if (last >= 0 && cycle - last != 5) {
        odd_gaps++;
        CHECK(cycle - last == expected_gap, "skew %d dir %d: gap %lld", skew, dir, cycle - last);
      }
      last = cycle;
    }
  }
  CHECK(odd_gaps == (expected_gap != 5), "skew %d dir %d: %d odd gaps", skew, dir, odd_gaps);
  CHECK(hek_chan_pi_steps() == (dir ? -1 : 1), "step count %d", hek_chan_pi_steps());
}

/* 32 steps one way move the strobes by exactly 5 cycles */
static void test_many_steps(const char *table, int dir) {
  int strobe;
  int data;
  long long last = -1;
  long long shift = 0;
  CHECK(hek_chan_init(table, 3) == 0, "init");
  quiet_channel();
  for (long long cycle = 0; cycle < 2000; cycle++) {
    int step = cycle >= 100 && cycle < 100 + 32 * 10 && cycle % 10 == 0;
    hek_chan_cycle(0, 0, step, dir, &strobe, &data);
    if (strobe) {
      if (last >= 0) {
        long long gap = cycle - last;
        CHECK(gap == 5 || gap == (dir ? 4 : 6), "dir %d gap %lld", dir, gap);
        shift += gap - 5;
      }
      last = cycle;
    }
  }
  CHECK(shift == (dir ? -5 : 5), "dir %d: 32 steps shift %lld cycles", dir, shift);
}

/*
 * Drives DAC strobes the way the block does: slot cycle 2, counted from the
 * cycle after each phase-1 strobe. Returns the number of pairs seen.
 */
struct driver {
  long long strobes;
  long long dac_cycle;
  long long pair;
};

static void drive_cycle(struct driver *drv, long long cycle, int symbol, int step, int dir,
                        int *strobe, int *data, int *launched) {
  int dac = cycle == drv->dac_cycle;
  hek_chan_cycle(dac, symbol, step, dir, strobe, data);
  *launched = dac;
  if (*strobe) {
    /* this strobe is driven in cycle + 1 */
    if (drv->strobes & 1) {
      drv->dac_cycle = cycle + 1 + 3;
      drv->pair = (drv->strobes >> 1) + 1;
    }
    drv->strobes++;
  }
}

/* grid = 1: the sample is the convolution of the symbols with the table */
static void test_convolution(const char *table, const char *echo_path) {
  static int symbols[20000];
  struct driver drv = {0, -1, 0};
  int strobe;
  int data;
  int launched;
  long checked = 0;
  unsigned rng = 12345;

  CHECK(read_echo(echo_path) == 0, "read %s", echo_path);
  CHECK(hek_chan_init(table, 4) == 0, "init");
  quiet_channel();
  hek_chan_config("grid", 1);

  for (long long cycle = 0; cycle < 150000; cycle++) {
    /* x[n] of slot n, launched in slot n (the slot after pair n - 1) */
    long long slot = drv.pair;
    rng = rng * 1103515245u + 12345u;
    if (cycle == drv.dac_cycle && slot < 20000) {
      symbols[slot] = (int)((rng >> 16) % 3) - 1;
    }
    int symbol = slot < 20000 ? symbols[slot] : 0;
    long long strobe_index = drv.strobes;
    drive_cycle(&drv, cycle, symbol & 3, 0, 0, &strobe, &data, &launched);
    if (!strobe) {
      continue;
    }

    /* pair n, phase p: sum over k of h[k] x[n - 2 - j], h[k] = echo[32k] */
    long long n = strobe_index >> 1;
    int p = (int)(strobe_index & 1);
    if (n < 300 || n >= 14000) {
      continue;
    }
    double expected = 0.0;
    for (long k = p; k * GRID_PER_TAP < table_length; k += 2) {
      long long m = n - 2 - k / 2;
      if (m >= 1) {
        expected += echo_index(k * GRID_PER_TAP) * symbols[m];
      }
    }
    double code = floor(expected + 0.5);
    code = code < -2048 ? -2048 : (code > 2047 ? 2047 : code);
    CHECK(fabs(hek_chan_echo() - expected) < 1e-6, "pair %lld phase %d echo %.6f expected %.6f",
          n, p, hek_chan_echo(), expected);
    CHECK(data == (int)code, "pair %lld phase %d data %d expected %.0f", n, p, data, code);
    CHECK(hek_chan_instant() == strobe_index, "instant %lld", hek_chan_instant());
    checked++;
  }
  CHECK(checked > 20000, "only %ld samples checked", checked);
}

/*
 * Step transient: one +1 symbol and then zeros. Before the step, pair
 * n + 2 + i samples table index 64 i (phase 0) or 64 i + 32 (phase 1). A later
 * step moves every following sample one T/64 later against that launch. With
 * grid = 1 the delay is rounded back to the T/2 grid.
 */
static void test_transient(const char *table, const char *echo_path, int dir, int grid) {
  struct driver drv = {0, -1, 0};
  int strobe;
  int data;
  int launched;
  long long launch_slot = -1;
  long long step_cycle = -1;
  long long step_strobes = -1;
  long checked = 0;

  CHECK(read_echo(echo_path) == 0, "read %s", echo_path);
  CHECK(hek_chan_init(table, 5) == 0, "init");
  quiet_channel();
  hek_chan_config("grid", grid);

  for (long long cycle = 0; cycle < 3000; cycle++) {
    int symbol = 0;
    if (cycle == drv.dac_cycle && drv.pair == 10) {
      symbol = 1;
      launch_slot = drv.pair;
    }
    /* step with the DAC strobe of slot 20 */
    int step = cycle == drv.dac_cycle && drv.pair == 20;
    if (step) {
      step_cycle = cycle;
      step_strobes = drv.strobes;
    }
    long long strobe_index = drv.strobes;
    drive_cycle(&drv, cycle, symbol, step, dir, &strobe, &data, &launched);
    if (!strobe || launch_slot < 0) {
      continue;
    }

    /* pair n phase p against launch slot s: index 64 (n - s - 2) + 32 p */
    long long n = strobe_index >> 1;
    int p = (int)(strobe_index & 1);
    long index = (long)(64 * (n - launch_slot - 2) + 32 * p);
    if (!grid && step_cycle >= 0 && strobe_index >= step_strobes) {
      index += dir ? -1 : 1;
    }
    double expected = echo_index(index);
    CHECK(fabs(hek_chan_echo() - expected) < 1e-9, "dir %d grid %d pair %lld phase %d echo %.6f, table[%ld] %.6f",
          dir, grid, n, p, hek_chan_echo(), index, expected);
    checked++;
  }
  CHECK(step_cycle >= 0 && checked > 300, "transient not exercised");
}

/* the far end runs at (1 + ppm) times our symbol rate */
static long long far_launched(void) {
  long long low = 0;
  long long high = 1LL << 24;
  while (low < high) {
    long long mid = (low + high) / 2;
    if (hek_chan_far_symbol(mid) == 2) {
      high = mid;
    } else {
      low = mid + 1;
    }
  }
  return low;
}

static void test_ppm(const char *table, double ppm) {
  int strobe;
  int data;
  long long cycles = 4000000;
  long counts[3] = {0, 0, 0};
  CHECK(hek_chan_init(table, 6) == 0, "init");
  quiet_channel();
  hek_chan_config("far_start", 0);
  hek_chan_config("ppm", ppm);
  for (long long cycle = 0; cycle < cycles; cycle++) {
    hek_chan_cycle(0, 0, 0, 0, &strobe, &data);
  }

  /* instant i sits at 16 + 160 i ticks of T/320 without steps */
  long long last_tick = hek_chan_instant() * 160 + 16;
  double period = 320.0 / (1.0 + ppm * 1e-6);
  long long expected = (long long)floor(last_tick / period) + 1;
  long long launched = far_launched();
  CHECK(launched == expected, "ppm %g: %lld far symbols, expected %lld", ppm, launched, expected);

  /* the count resolves the rate to one symbol over the run */
  double ours = (double)last_tick / 320.0;
  double offset = ((double)(launched - 1) - ours) / ours * 1e6;
  CHECK(fabs(offset - ppm) < 1e6 / ours, "ppm %g: measured %.3f ppm", ppm, offset);

  for (long long k = 0; k < launched; k++) {
    int symbol = hek_chan_far_symbol(k);
    CHECK(symbol >= -1 && symbol <= 1, "far symbol %lld is %d", k, symbol);
    if (symbol >= -1 && symbol <= 1) {
      counts[symbol + 1]++;
    }
  }
  for (int i = 0; i < 3; i++) {
    double share = (double)counts[i] / (double)launched;
    CHECK(fabs(share - 1.0 / 3.0) < 0.01, "far level %d share %.4f", i - 1, share);
  }
}

static double read_ref_power(const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  double value = -1.0;
  if (file == NULL) {
    return -1.0;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    if (strncmp(line, "ref_power ", 10) == 0) {
      value = strtod(line + 10, NULL);
    }
  }
  fclose(file);
  return value;
}

/* noise power, offset, rounding and clipping of every sample */
static void test_sample(const char *table, double noise_db, double offset) {
  int strobe;
  int data;
  double sum = 0.0;
  double square = 0.0;
  long count = 0;
  double reference = read_ref_power(table);
  CHECK(reference > 0.0, "no ref_power in %s", table);
  CHECK(hek_chan_init(table, 7) == 0, "init");
  hek_chan_config("noise_db", noise_db);
  hek_chan_config("adc_offset", offset);
  hek_chan_config("far_start", 0);
  for (long long cycle = 0; cycle < 1000000; cycle++) {
    int dac = cycle % 10 == 4;
    hek_chan_cycle(dac, (int)(cycle / 10 % 3) - 1, 0, 0, &strobe, &data);
    if (!strobe) {
      continue;
    }
    double value = hek_chan_echo() + hek_chan_far() + hek_chan_offset() + hek_chan_noise();
    double code = floor(value + 0.5);
    code = code < -2048 ? -2048 : (code > 2047 ? 2047 : code);
    CHECK(data == (int)code, "data %d for %.4f", data, value);
    CHECK(hek_chan_offset() == offset, "offset %f", hek_chan_offset());
    sum += hek_chan_noise();
    square += hek_chan_noise() * hek_chan_noise();
    count++;
  }
  double power = square / count;
  double expected = reference * pow(10.0, noise_db / 10.0);
  CHECK(fabs(power / expected - 1.0) < 0.02, "noise power %.4f, expected %.4f", power, expected);
  CHECK(fabs(sum / count) < 4.0 * sqrt(expected / count), "noise mean %.5f", sum / count);
}

static void test_bad_tables(const char *folder) {
  char path[512];
  CHECK(hek_chan_init("/nonexistent/table.tab", 1) != 0, "missing table accepted");
  snprintf(path, sizeof path, "%s/chan_test_truncated.tab", folder);
  FILE *file = fopen(path, "w");
  CHECK(file != NULL, "cannot write %s", path);
  if (file != NULL) {
    fprintf(file, "name bad\nsteps_per_symbol 64\nref_power 1\necho_length 4\nfar_length 4\n");
    fprintf(file, "echo\n1\n2\n3\n4\nfar\n1\n2\n");
    fclose(file);
    CHECK(hek_chan_init(path, 1) != 0, "truncated table accepted");
  }
}

int main(int argc, char **argv) {
  char table[512];
  if (argc != 3) {
    fprintf(stderr, "usage: %s CASES_FOLDER SCRATCH_FOLDER\n", argv[0]);
    return 2;
  }
  snprintf(table, sizeof table, "%s/c300_stub.tab", argv[1]);

  test_spacing(table, 0);
  test_spacing(table, 16);
  test_spacing(table, 31);
  test_one_step(table, 16, 0);
  test_one_step(table, 30, 0);
  test_one_step(table, 16, 1);
  test_one_step(table, 2, 1);
  test_many_steps(table, 0);
  test_many_steps(table, 1);
  test_convolution(table, table);
  test_transient(table, table, 0, 0);
  test_transient(table, table, 1, 0);
  test_transient(table, table, 0, 1);
  test_transient(table, table, 1, 1);
  test_ppm(table, 100.0);
  test_ppm(table, -100.0);
  test_ppm(table, 0.0);
  test_sample(table, -60.0, 0.0);
  test_sample(table, -20.0, 0.3);
  test_sample(table, -60.0, 1500.0);
  test_bad_tables(argv[2]);

  if (failures) {
    printf("chan_test: %d checks failed\n", failures);
    return 1;
  }
  printf("chan_test: all checks passed\n");
  return 0;
}
