/* Self-test of the two-ended line against the single-ended channel and a direct sum. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../hek_channel.h"
#include "../hek_line.h"

#define TICKS_PER_SYMBOL 320.0
#define TICKS_PER_CYCLE 32.0
#define MAX_LAUNCHES 8192
#define MAX_FAR 65536

static int failures;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    if (!(cond)) {                                         \
      failures++;                                          \
      if (failures <= 20) {                                \
        fprintf(stderr, "FAIL %s:%d: ", __FILE__, __LINE__); \
        fprintf(stderr, __VA_ARGS__);                      \
        fprintf(stderr, "\n");                             \
      }                                                    \
    }                                                      \
  } while (0)

static int code_of(int value) { return value > 0 ? 1 : (value < 0 ? 3 : 0); }

static unsigned rand_state = 12345u;
static int random_symbol(void) {
  rand_state = rand_state * 1103515245u + 12345u;
  return (int)((rand_state >> 16) % 3u) - 1;
}

/*
 * End 0 against the channel. The channel's far end and the line's end 1 send
 * the same symbols at the same instants, and both DACs of end 0 send the same
 * random symbols, so every sample of end 0 must agree with the channel's.
 */
static void compare_with_channel(const char *table, double ppm, long cycles) {
  double slave_symbol = TICKS_PER_SYMBOL / (1.0 + ppm * 1e-6);
  long compared = 0;
  long far_nonzero = 0;

  /* The channel draws a far-end symbol only at its launch, so a first run
     collects them and a second one, from the same seed, is compared. */
  static int far_symbols[MAX_FAR];
  long far_count = 0;
  for (int run = 0; run < 2; run++) {
    CHECK(hek_chan_init(table, 5) == 0, "channel init %s", table);
    hek_chan_config("noise_db", -300.0);
    hek_chan_config("ppm", ppm);
    hek_chan_config("far_start", 0.0);
    /* the line's end 1 launches its symbol j at its instant 2j + 2 */
    hek_chan_config("far_phase", (16.0 + slave_symbol) / TICKS_PER_SYMBOL);
    if (run == 1) {
      break;
    }
    int strobe;
    int data;
    for (long cycle = 0; cycle < cycles + 100; cycle++) {
      hek_chan_cycle(0, 0, 0, 0, &strobe, &data);
    }
    for (far_count = 0; far_count < MAX_FAR; far_count++) {
      int symbol = hek_chan_far_symbol(far_count);
      if (symbol == 2) {
        break;
      }
      far_symbols[far_count] = symbol;
    }
  }
  CHECK(hek_line_init(table, 5) == 0, "line init %s", table);
  hek_line_config(0, "noise_db", -300.0);
  hek_line_config(1, "noise_db", -300.0);
  hek_line_config(1, "ppm", ppm);

  int dac_symbol = 0;
  int next_far = 0;
  int slave_strobe = 0;
  int slave_data = 0;
  long long slave_instants = 0;
  for (long cycle = 0; cycle < cycles; cycle++) {
    int dac_strobe = cycle % 10 == 2;
    if (dac_strobe) {
      dac_symbol = random_symbol();
    }

    /* end 1 gets its next symbol just after each of its phase-0 samples */
    int slave_dac = 0;
    int slave_code = 0;
    if (slave_strobe && (slave_instants & 1) == 1) {
      int symbol = 0;
      if (next_far < far_count) {
        symbol = far_symbols[next_far];
      } else {
        CHECK(0, "far symbol %d not launched by the channel at cycle %ld", next_far, cycle);
      }
      slave_dac = 1;
      slave_code = code_of(symbol);
      next_far++;
    }

    int chan_strobe;
    int chan_data;
    int line_strobe;
    int line_data;
    hek_chan_cycle(dac_strobe, code_of(dac_symbol), 0, 0, &chan_strobe, &chan_data);
    hek_line_drive(0, dac_strobe, code_of(dac_symbol), 0, 0);
    hek_line_drive(1, slave_dac, slave_code, 0, 0);
    hek_line_cycle();
    hek_line_adc(0, &line_strobe, &line_data);
    hek_line_adc(1, &slave_strobe, &slave_data);
    if (slave_strobe) {
      slave_instants++;
    }

    CHECK(chan_strobe == line_strobe, "%s ppm %g cycle %ld: strobe %d, channel %d", table, ppm,
          cycle, line_strobe, chan_strobe);
    if (chan_strobe && line_strobe) {
      double far_error = fabs(hek_line_far(0) - hek_chan_far());
      double echo_error = fabs(hek_line_echo(0) - hek_chan_echo());
      /* launch times are sums of periods, taken per symbol by the channel and
         per half symbol by the line, so they differ by rounding */
      CHECK(far_error < 1e-4, "%s ppm %g cycle %ld: far %.9f, channel %.9f", table, ppm, cycle,
            hek_line_far(0), hek_chan_far());
      CHECK(echo_error < 1e-6, "%s ppm %g cycle %ld: echo %.9f, channel %.9f", table, ppm, cycle,
            hek_line_echo(0), hek_chan_echo());
      CHECK(line_data == chan_data, "%s ppm %g cycle %ld: sample %d, channel %d", table, ppm, cycle,
            line_data, chan_data);
      compared++;
      if (fabs(hek_chan_far()) > 1.0) {
        far_nonzero++;
      }
    }
  }
  CHECK(far_nonzero > compared / 4, "%s ppm %g: the far end reached only %ld of %ld samples", table,
        ppm, far_nonzero, compared);
  printf("line_test: %s ppm %+.0f: %ld samples of end 0 equal to the channel\n", table, ppm,
         compared);
}

/*
 * End 1 against a direct sum. End 1 runs at ppm with phase steps and an extra
 * delay. Its instants, its own launches and the far-end terms from end 0 are
 * recomputed here from the times the test itself keeps.
 */
struct record {
  double time;
  int symbol;
};

static struct record master_launches[MAX_LAUNCHES];
static struct record slave_launches[MAX_LAUNCHES];

static void read_table(const char *path, struct hek_chan_table *table) {
  if (hek_chan_table_read(path, table) != 0) {
    fprintf(stderr, "line_test: cannot read %s\n", path);
    exit(2);
  }
}

static double interpolate(const double *values, long length, double position) {
  if (position < 0.0 || position > (double)(length - 1)) {
    return 0.0;
  }
  long index = (long)position;
  double fraction = position - (double)index;
  return index + 1 < length ? values[index] * (1.0 - fraction) + values[index + 1] * fraction
                            : values[index];
}

static void check_slave_end(const char *path, double ppm, double delay, long cycles) {
  struct hek_chan_table table;
  read_table(path, &table);
  double symbol = TICKS_PER_SYMBOL / (1.0 + ppm * 1e-6);
  double slave_instant = 16.0;
  double master_instant = 16.0;
  long long slave_index = 0;
  long long master_index = 0;
  int master_count = 0;
  int slave_count = 0;
  int pending_master = 0;
  int pending_slave = 0;
  int pending_master_symbol = 0;
  int pending_slave_symbol = 0;
  long compared = 0;
  int steps = 0;

  CHECK(hek_line_init(path, 9) == 0, "line init %s", path);
  hek_line_config(0, "noise_db", -300.0);
  hek_line_config(1, "noise_db", -300.0);
  hek_line_config(1, "ppm", ppm);
  hek_line_config(1, "delay", delay);

  for (long cycle = 0; cycle < cycles && master_count < MAX_LAUNCHES && slave_count < MAX_LAUNCHES;
       cycle++) {
    int master_dac = cycle % 10 == 2;
    int master_symbol = random_symbol();
    int slave_dac = cycle % 10 == 7;
    int slave_symbol = random_symbol();
    /* bursts of later steps, then as many earlier ones */
    int pi_step = cycle % 37 == 5;
    int pi_dir = (cycle / 2000) % 2;
    double cycle_end = (double)(cycle + 1) * TICKS_PER_CYCLE;

    /* a DAC strobe applies to instants of its own cycle */
    if (master_dac) {
      pending_master = 1;
      pending_master_symbol = master_symbol;
    }
    if (slave_dac) {
      pending_slave = 1;
      pending_slave_symbol = slave_symbol;
    }

    /* expected samples of this cycle, in time order like the line */
    int master_due = master_instant < cycle_end;
    int slave_due = slave_instant < cycle_end;
    double expected_far = 0.0;
    double expected_echo = 0.0;
    int slave_first = slave_due && (!master_due || slave_instant < master_instant);
    for (int pass = 0; pass < 2; pass++) {
      int take_slave = pass == 0 ? slave_first : !slave_first;
      if (take_slave && slave_due) {
        if ((slave_index & 1) == 0 && pending_slave) {
          slave_launches[slave_count].time = slave_instant;
          slave_launches[slave_count].symbol = pending_slave_symbol;
          slave_count++;
          pending_slave = 0;
        }
        for (int i = 0; i < master_count; i++) {
          double position =
              (slave_instant - master_launches[i].time - delay * TICKS_PER_SYMBOL) / 5.0;
          expected_far +=
              master_launches[i].symbol * interpolate(table.far, table.far_length, position);
        }
        for (int i = 0; i < slave_count; i++) {
          double position = (slave_instant - slave_launches[i].time - 2.0 * symbol) / 5.0;
          expected_echo +=
              slave_launches[i].symbol * interpolate(table.echo, table.echo_length, position);
        }
        slave_index++;
        slave_instant += symbol / 2.0;
      } else if (!take_slave && master_due) {
        if ((master_index & 1) == 0 && pending_master) {
          master_launches[master_count].time = master_instant;
          master_launches[master_count].symbol = pending_master_symbol;
          master_count++;
          pending_master = 0;
        }
        master_index++;
        master_instant += 160.0;
      }
    }

    hek_line_drive(0, master_dac, code_of(master_symbol), 0, 0);
    hek_line_drive(1, slave_dac, code_of(slave_symbol), pi_step, pi_dir);
    hek_line_cycle();
    int strobe;
    int data;
    hek_line_adc(1, &strobe, &data);
    CHECK(strobe == slave_due, "%s cycle %ld: end 1 strobe %d, expected %d", path, cycle, strobe,
          slave_due);
    if (strobe && slave_due) {
      CHECK(fabs(hek_line_far(1) - expected_far) < 1e-6, "%s cycle %ld: end 1 far %.9f, expected %.9f",
            path, cycle, hek_line_far(1), expected_far);
      CHECK(fabs(hek_line_echo(1) - expected_echo) < 1e-6,
            "%s cycle %ld: end 1 echo %.9f, expected %.9f", path, cycle, hek_line_echo(1),
            expected_echo);
      compared++;
    }

    /* steps at the edge */
    if (pi_step) {
      slave_instant += pi_dir ? -symbol / 64.0 : symbol / 64.0;
      steps += pi_dir ? -1 : 1;
    }
  }
  CHECK(hek_line_pi_steps(1) == steps, "end 1 steps %d, expected %d", hek_line_pi_steps(1), steps);
  CHECK(hek_line_launches(1) == slave_count, "end 1 launches %lld, expected %d",
        hek_line_launches(1), slave_count);
  hek_chan_table_free(&table);
  printf("line_test: %s ppm %+.0f delay %.3f: %ld samples of end 1 equal to the direct sum\n",
         path, ppm, delay, compared);
}

int main(int argc, char **argv) {
  const char *cases = argc > 1 ? argv[1] : "dv/tests/cases";
  const char *names[] = {"c1000", "c300_stub", "short"};
  const double ppms[] = {0.0, 100.0, -100.0};
  char path[512];

  for (int n = 0; n < 3; n++) {
    snprintf(path, sizeof path, "%s/%s.tab", cases, names[n]);
    for (int p = 0; p < 3; p++) {
      compare_with_channel(path, ppms[p], 60000);
    }
  }
  snprintf(path, sizeof path, "%s/c1000.tab", cases);
  check_slave_end(path, 100.0, 0.0, 40000);
  check_slave_end(path, -100.0, 0.375, 40000);
  snprintf(path, sizeof path, "%s/short.tab", cases);
  check_slave_end(path, 100.0, 0.8125, 40000);

  if (failures != 0) {
    printf("line_test: FAILED (%d checks)\n", failures);
    return 1;
  }
  printf("line_test: PASSED\n");
  return 0;
}
