/* Line channel of the testbench: DAC, hybrid, cable, far end and ADC. */
#include "hek_channel.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define TICKS_PER_CYCLE 32
#define TICKS_PER_STEP 5
#define TICKS_PER_HALF 160
#define TICKS_PER_SYMBOL 320
#define STEPS_PER_SYMBOL 64
#define ADC_MIN (-2048)
#define ADC_MAX 2047
#define LAUNCH_RING 1024
#define FAR_RING 1024
#define FAR_RECORD_BITS 20
#define FAR_RECORD (1L << FAR_RECORD_BITS)
#define NOISE_OFF_DB (-200.0)
#define SYMBOL_UNKNOWN 2
#define TWO_PI 6.283185307179586

struct launch {
  double time;
  int symbol;
};

static struct {
  int loaded;
  double *echo;
  long echo_length;
  double *far;
  long far_length;
  double ref_power;

  /* settings */
  double ppm;
  double noise_db;
  double adc_offset;
  double far_start;
  double far_stop;
  double far_gain;
  double far_phase;
  double echo_gain;
  int grid;
  int conv_latency;
  int adc_enable;

  /* random sources */
  uint64_t noise_state;
  int noise_spare_valid;
  double noise_spare;
  uint64_t far_key;

  /* ADC instants */
  long long cycle;
  long long next_instant;
  long long instant_index;
  long long last_instant;
  int pi_steps;

  /* DAC launches */
  int dac_pending;
  int dac_pending_symbol;
  struct launch launches[LAUNCH_RING];
  long long launch_count;
  int bad_symbols;

  /* far end */
  double far_next_time;
  long long far_next_index;
  struct launch far_launches[FAR_RING];
  signed char *far_record;

  /* components of the last sample */
  double last_echo;
  double last_far;
  double last_offset;
  double last_noise;
  double last_far_phase;
  int held_data;
} chan;

/* random numbers */
static uint64_t splitmix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ULL;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ULL;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBULL;
  return x ^ (x >> 31);
}

static uint64_t xorshift64star(void) {
  chan.noise_state ^= chan.noise_state >> 12;
  chan.noise_state ^= chan.noise_state << 25;
  chan.noise_state ^= chan.noise_state >> 27;
  return chan.noise_state * 0x2545F4914F6CDD1DULL;
}

static double uniform_open(void) {
  return ((double)(xorshift64star() >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

/* Box-Muller, both outputs used */
static double gaussian(void) {
  if (chan.noise_spare_valid) {
    chan.noise_spare_valid = 0;
    return chan.noise_spare;
  }
  double radius = sqrt(-2.0 * log(uniform_open()));
  double angle = TWO_PI * uniform_open();
  chan.noise_spare = radius * sin(angle);
  chan.noise_spare_valid = 1;
  return radius * cos(angle);
}

/* Far-end data is a hash of the symbol index, so symbol k does not depend on
   how many noise samples were drawn before it. */
static int far_data(long long k) {
  uint64_t hash = splitmix64(chan.far_key + (uint64_t)k);
  return (int)(((hash >> 32) * 3ULL) >> 32) - 1;
}

/* table loading, shared with the two-ended line */
void hek_chan_table_free(struct hek_chan_table *table) {
  free(table->echo);
  free(table->far);
  table->echo = NULL;
  table->far = NULL;
}

static void free_table(void) {
  struct hek_chan_table table = {chan.echo, chan.echo_length, chan.far, chan.far_length, 0.0};
  hek_chan_table_free(&table);
  free(chan.far_record);
  chan.echo = NULL;
  chan.far = NULL;
  chan.far_record = NULL;
  chan.loaded = 0;
}

static int read_values(FILE *file, double *values, long count) {
  for (long i = 0; i < count; i++) {
    if (fscanf(file, "%lf", &values[i]) != 1) {
      return -1;
    }
  }
  return 0;
}

int hek_chan_table_read(const char *path, struct hek_chan_table *table) {
  FILE *file = fopen(path, "r");
  if (file == NULL) {
    fprintf(stderr, "hek_chan: cannot open %s\n", path);
    return -1;
  }

  char line[512];
  long steps = 0;
  int have_ref = 0;
  int have_echo = 0;
  int have_far = 0;
  int status = 0;
  memset(table, 0, sizeof *table);
  table->echo_length = -1;
  table->far_length = -1;

  while (status == 0 && fgets(line, sizeof line, file) != NULL) {
    char key[64];
    char rest[448];
    if (line[0] == '#' || sscanf(line, "%63s", key) != 1) {
      continue;
    }
    rest[0] = '\0';
    sscanf(line, "%*s %447s", rest);

    if (strcmp(key, "name") == 0) {
      continue;
    } else if (strcmp(key, "steps_per_symbol") == 0) {
      steps = strtol(rest, NULL, 10);
    } else if (strcmp(key, "ref_power") == 0) {
      table->ref_power = strtod(rest, NULL);
      have_ref = 1;
    } else if (strcmp(key, "echo_length") == 0) {
      table->echo_length = strtol(rest, NULL, 10);
    } else if (strcmp(key, "far_length") == 0) {
      table->far_length = strtol(rest, NULL, 10);
    } else if (strcmp(key, "echo") == 0 && table->echo_length > 0 && !have_echo) {
      table->echo = (double *)calloc((size_t)table->echo_length, sizeof(double));
      status = table->echo == NULL ? -1 : read_values(file, table->echo, table->echo_length);
      have_echo = 1;
    } else if (strcmp(key, "far") == 0 && table->far_length > 0 && !have_far) {
      table->far = (double *)calloc((size_t)table->far_length, sizeof(double));
      status = table->far == NULL ? -1 : read_values(file, table->far, table->far_length);
      have_far = 1;
    } else {
      fprintf(stderr, "hek_chan: %s: unexpected line: %s", path, line);
      status = -1;
    }
  }

  /* anything after the far values is an error */
  double extra;
  if (status == 0 && fscanf(file, "%lf", &extra) == 1) {
    fprintf(stderr, "hek_chan: %s: more values than far_length\n", path);
    status = -1;
  }
  fclose(file);

  if (status == 0 && (steps != STEPS_PER_SYMBOL || !have_ref || !have_echo || !have_far ||
                      table->ref_power < 0.0)) {
    fprintf(stderr, "hek_chan: %s: incomplete table\n", path);
    status = -1;
  }
  if (status != 0) {
    fprintf(stderr, "hek_chan: %s: table not loaded\n", path);
    hek_chan_table_free(table);
  }
  return status;
}

static int load_table(const char *path) {
  struct hek_chan_table table;
  int status = hek_chan_table_read(path, &table);
  if (status == 0) {
    chan.echo = table.echo;
    chan.echo_length = table.echo_length;
    chan.far = table.far;
    chan.far_length = table.far_length;
    chan.ref_power = table.ref_power;
  }

  /* the launch rings must outlast both responses */
  if (status == 0 && (chan.echo_length > (LAUNCH_RING / 2) * STEPS_PER_SYMBOL ||
                      chan.far_length > (FAR_RING / 2) * STEPS_PER_SYMBOL)) {
    fprintf(stderr, "hek_chan: %s: response longer than %d symbols\n", path, LAUNCH_RING / 2);
    fprintf(stderr, "hek_chan: %s: table not loaded\n", path);
    status = -1;
  }
  if (status != 0) {
    free_table();
  }
  return status;
}

int hek_chan_init(const char *table_path, int seed) {
  free_table();
  memset(&chan, 0, sizeof chan);
  if (load_table(table_path) != 0) {
    return -1;
  }
  chan.far_record = (signed char *)malloc(FAR_RECORD);
  if (chan.far_record == NULL) {
    free_table();
    return -1;
  }

  /* defaults */
  chan.ppm = 0.0;
  chan.noise_db = -60.0;
  chan.adc_offset = 0.0;
  chan.far_start = -1.0;
  chan.far_stop = -1.0;
  chan.far_gain = 1.0;
  chan.echo_gain = 1.0;
  chan.grid = 0;
  chan.conv_latency = 1;
  chan.adc_enable = 1;

  /* seeds */
  uint64_t base = splitmix64((uint64_t)(uint32_t)seed);
  chan.noise_state = splitmix64(base ^ 0x6E6F697365ULL) | 1ULL;
  chan.far_key = splitmix64(base ^ 0x666172ULL);

  /* time */
  chan.cycle = 0;
  chan.next_instant = TICKS_PER_CYCLE / 2;
  chan.instant_index = 0;
  chan.last_instant = -1;
  chan.last_far_phase = -1.0;
  chan.far_next_time = 0.0;
  chan.far_next_index = 0;
  chan.loaded = 1;
  return 0;
}

/* settings */
static long long floor_div(long long a, long long b) {
  long long q = a / b;
  return (a % b != 0 && (a < 0) != (b < 0)) ? q - 1 : q;
}

void hek_chan_config(const char *key, double value) {
  if (!chan.loaded) {
    fprintf(stderr, "hek_chan: config %s before a successful init\n", key);
    abort();
  }
  if (strcmp(key, "ppm") == 0) {
    chan.ppm = value;
  } else if (strcmp(key, "noise_db") == 0) {
    chan.noise_db = value;
  } else if (strcmp(key, "noise_lsb") == 0) {
    chan.noise_db = value > 0.0 ? 10.0 * log10(value * value / chan.ref_power) : NOISE_OFF_DB;
  } else if (strcmp(key, "adc_offset") == 0) {
    chan.adc_offset = value;
  } else if (strcmp(key, "far_start") == 0) {
    chan.far_start = value;
  } else if (strcmp(key, "far_stop") == 0) {
    chan.far_stop = value;
  } else if (strcmp(key, "far_gain_db") == 0) {
    chan.far_gain = pow(10.0, value / 20.0);
  } else if (strcmp(key, "echo_gain_db") == 0) {
    chan.echo_gain = pow(10.0, value / 20.0);
  } else if (strcmp(key, "far_phase") == 0) {
    chan.far_next_time += (value - chan.far_phase) * TICKS_PER_SYMBOL;
    chan.far_phase = value;
  } else if (strcmp(key, "grid") == 0) {
    chan.grid = value != 0.0;
  } else if (strcmp(key, "conv_latency") == 0) {
    if (value < 0.0 || value > 7.0 || value != floor(value)) {
      fprintf(stderr, "hek_chan: conv_latency %g outside 0 to 7\n", value);
      abort();
    }
    chan.conv_latency = (int)value;
  } else if (strcmp(key, "adc_skew") == 0) {
    if (value < 0.0 || value >= TICKS_PER_CYCLE || value != floor(value)) {
      fprintf(stderr, "hek_chan: adc_skew %g outside 0 to 31\n", value);
      abort();
    }
    chan.next_instant =
        floor_div(chan.next_instant, TICKS_PER_CYCLE) * TICKS_PER_CYCLE + (long long)value;
  } else if (strcmp(key, "adc_enable") == 0) {
    int enable = value != 0.0;
    if (enable && !chan.adc_enable) {
      long long skew = chan.next_instant - floor_div(chan.next_instant, TICKS_PER_CYCLE) *
                                               TICKS_PER_CYCLE;
      chan.next_instant = chan.cycle * TICKS_PER_CYCLE + skew;
      chan.instant_index = 0;
    }
    chan.adc_enable = enable;
  } else if (strcmp(key, "pair_restart") == 0) {
    chan.instant_index = 0;
  } else {
    fprintf(stderr, "hek_chan: unknown setting %s\n", key);
    abort();
  }
}

/* signal paths */
double hek_chan_table_value(const double *table, long length, double position) {
  if (position < 0.0 || position > (double)(length - 1)) {
    return 0.0;
  }
  long index = (long)floor(position);
  double fraction = position - (double)index;
  if (fraction == 0.0) {
    return table[index];
  }
  return table[index] * (1.0 - fraction) + table[index + 1] * fraction;
}

static double echo_at(long long time) {
  long long origin = (long long)(chan.conv_latency + 1) * TICKS_PER_SYMBOL;
  long long span = (long long)chan.echo_length * TICKS_PER_STEP;
  double sum = 0.0;

  for (long long i = chan.launch_count - 1; i >= 0 && i >= chan.launch_count - LAUNCH_RING;
       i--) {
    const struct launch *launch = &chan.launches[i % LAUNCH_RING];
    long long delay = time - (long long)launch->time - origin;
    if (delay >= span) {
      break;
    }
    if (chan.grid) {
      delay = floor_div(delay + TICKS_PER_HALF / 2, TICKS_PER_HALF) * TICKS_PER_HALF;
    }
    if (launch->symbol == 0 || delay < 0) {
      continue;
    }
    sum += launch->symbol *
           hek_chan_table_value(chan.echo, chan.echo_length, (double)delay / TICKS_PER_STEP);
  }
  return chan.echo_gain * sum;
}

static void far_launch_until(double time) {
  while (chan.far_next_time <= time) {
    long long k = chan.far_next_index;
    double launch_time = chan.far_next_time;
    int active = chan.far_start >= 0.0 && launch_time >= chan.far_start * TICKS_PER_SYMBOL &&
                 (chan.far_stop < 0.0 || launch_time < chan.far_stop * TICKS_PER_SYMBOL);
    int symbol = active ? far_data(k) : 0;

    chan.far_launches[k % FAR_RING].time = launch_time;
    chan.far_launches[k % FAR_RING].symbol = symbol;
    chan.far_record[k % FAR_RECORD] = (signed char)symbol;
    chan.far_next_index = k + 1;
    chan.far_next_time += TICKS_PER_SYMBOL / (1.0 + chan.ppm * 1e-6);
  }
}

static double far_at(double time) {
  double span = (double)chan.far_length * TICKS_PER_STEP;
  double sum = 0.0;

  for (long long k = chan.far_next_index - 1; k >= 0 && k >= chan.far_next_index - FAR_RING;
       k--) {
    const struct launch *launch = &chan.far_launches[k % FAR_RING];
    double delay = time - launch->time;
    if (delay >= span) {
      break;
    }
    if (launch->symbol == 0) {
      continue;
    }
    sum += launch->symbol * hek_chan_table_value(chan.far, chan.far_length, delay / TICKS_PER_STEP);
  }
  return chan.far_gain * sum;
}

static int take_sample(void) {
  long long time = chan.next_instant;

  /* DAC converts on phase-0 instants */
  if ((chan.instant_index & 1) == 0 && chan.dac_pending) {
    struct launch *launch = &chan.launches[chan.launch_count % LAUNCH_RING];
    launch->time = (double)time;
    launch->symbol = chan.dac_pending_symbol;
    chan.launch_count++;
    chan.dac_pending = 0;
  }

  far_launch_until((double)time);
  if (chan.far_next_index > 0) {
    const struct launch *latest = &chan.far_launches[(chan.far_next_index - 1) % FAR_RING];
    double position = ((double)time - latest->time) * (1.0 + chan.ppm * 1e-6) / TICKS_PER_SYMBOL;
    chan.last_far_phase = position - floor(position);
  }
  chan.last_echo = echo_at(time);
  chan.last_far = far_at((double)time);
  chan.last_offset = chan.adc_offset;
  chan.last_noise = 0.0;
  if (chan.noise_db > NOISE_OFF_DB) {
    chan.last_noise = sqrt(chan.ref_power * pow(10.0, chan.noise_db / 10.0)) * gaussian();
  }

  /* quantize and clip */
  double value = chan.last_echo + chan.last_far + chan.last_offset + chan.last_noise;
  double rounded = floor(value + 0.5);
  int code;
  if (rounded <= ADC_MIN) {
    code = ADC_MIN;
  } else if (rounded >= ADC_MAX) {
    code = ADC_MAX;
  } else {
    code = (int)rounded;
  }

  chan.last_instant = chan.instant_index;
  chan.instant_index++;
  chan.next_instant += TICKS_PER_HALF;
  return code;
}

static int decode_symbol(int symbol) {
  switch (symbol & 3) {
    case 1:
      return 1;
    case 3:
      return -1;
    case 2:
      chan.bad_symbols++;
      return 0;
    default:
      return 0;
  }
}

void hek_chan_cycle(int dac_strobe, int dac_symbol, int pi_step, int pi_dir, int *adc_strobe,
                    int *adc_data) {
  if (!chan.loaded) {
    fprintf(stderr, "hek_chan: cycle before a successful init\n");
    abort();
  }

  /* the sample of this cycle, ahead of this cycle's edge */
  *adc_strobe = 0;
  if (chan.adc_enable && chan.next_instant < (chan.cycle + 1) * TICKS_PER_CYCLE) {
    chan.held_data = take_sample();
    *adc_strobe = 1;
  }
  *adc_data = chan.held_data;

  /* commands registered at the edge */
  if (pi_step) {
    chan.next_instant += pi_dir ? -TICKS_PER_STEP : TICKS_PER_STEP;
    chan.pi_steps += pi_dir ? -1 : 1;
  }
  if (dac_strobe) {
    chan.dac_pending = 1;
    chan.dac_pending_symbol = decode_symbol(dac_symbol);
  }
  chan.cycle++;
}

/* accessors */
double hek_chan_echo(void) { return chan.last_echo; }

double hek_chan_far(void) { return chan.last_far; }

double hek_chan_offset(void) { return chan.last_offset; }

double hek_chan_noise(void) { return chan.last_noise; }

double hek_chan_far_phase(void) { return chan.last_far_phase; }

int hek_chan_far_symbol(long long k) {
  if (k < 0) {
    return 0;
  }
  if (!chan.loaded || k >= chan.far_next_index || k < chan.far_next_index - FAR_RECORD) {
    return SYMBOL_UNKNOWN;
  }
  return chan.far_record[k % FAR_RECORD];
}

long long hek_chan_instant(void) { return chan.last_instant; }

int hek_chan_pi_steps(void) { return chan.pi_steps; }

double hek_chan_echo_tap(int k, int latency) {
  if (!chan.loaded || k < 0) {
    return 0.0;
  }
  long index = (long)STEPS_PER_SYMBOL * (latency - chan.conv_latency) + (long)k * (STEPS_PER_SYMBOL / 2);
  if (index < 0 || index >= chan.echo_length) {
    return 0.0;
  }
  return chan.echo_gain * chan.echo[index];
}

int hek_chan_bad_symbols(void) { return chan.bad_symbols; }

double hek_chan_far_peak(void) {
  double peak = 0.0;
  if (!chan.loaded) {
    return 0.0;
  }
  for (long i = 0; i < chan.far_length; i++) {
    peak = fmax(peak, fabs(chan.far[i]));
  }
  return chan.far_gain * peak;
}

double hek_chan_far_offset(void) {
  long long phase0 = (chan.instant_index & 1) ? chan.next_instant + TICKS_PER_HALF : chan.next_instant;
  double offset = fmod(chan.far_next_time - (double)phase0, (double)TICKS_PER_SYMBOL);
  if (offset < 0.0) {
    offset += TICKS_PER_SYMBOL;
  }
  return offset / TICKS_PER_SYMBOL;
}

double hek_chan_far_peak_delay(void) {
  long best = 0;
  if (!chan.loaded) {
    return 0.0;
  }
  for (long i = 1; i < chan.far_length; i++) {
    if (fabs(chan.far[i]) > fabs(chan.far[best])) {
      best = i;
    }
  }
  return (double)best / STEPS_PER_SYMBOL;
}
