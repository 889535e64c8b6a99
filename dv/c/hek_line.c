/* Two-ended line of the link testbench: two PHYs over one cable. */
#include "hek_line.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hek_channel.h"

#define TICKS_PER_CYCLE 32
#define TICKS_PER_STEP 5
#define TICKS_PER_HALF 160
#define TICKS_PER_SYMBOL 320
#define STEPS_PER_SYMBOL 64
#define NUM_TAPS 192
#define ADC_MIN (-2048)
#define ADC_MAX 2047
#define LAUNCH_RING 1024
#define NOISE_OFF_DB (-200.0)
#define TWO_PI 6.283185307179586

struct line_launch {
  double time;
  int symbol;
};

struct line_end {
  /* settings */
  double ppm;
  double noise_db;
  double adc_offset;
  double echo_gain;
  double far_gain;
  double delay;
  int conv_latency;
  int adc_enable;

  /* noise */
  uint64_t noise_state;
  int noise_spare_valid;
  double noise_spare;

  /* ADC instants, in ticks of end 0 */
  double next_instant;
  long long instant_index;
  int pi_steps;

  /* DAC launches */
  int dac_pending;
  int dac_pending_symbol;
  struct line_launch launches[LAUNCH_RING];
  long long launch_count;
  int bad_symbols;

  /* outputs of the block in this cycle */
  int drive_dac_strobe;
  int drive_dac_symbol;
  int drive_pi_step;
  int drive_pi_dir;

  /* ADC output for the next cycle and the parts of the last sample */
  int adc_strobe;
  int held_data;
  double last_echo;
  double last_far;
  double last_noise;
  double far_phase;
};

static struct {
  int loaded;
  struct hek_chan_table table;
  long long cycle;
  struct line_end ends[HEK_LINE_ENDS];
} line;

/* random numbers, the same generators as the single-ended channel */
static uint64_t splitmix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ULL;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ULL;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBULL;
  return x ^ (x >> 31);
}

static uint64_t xorshift64star(struct line_end *end) {
  end->noise_state ^= end->noise_state >> 12;
  end->noise_state ^= end->noise_state << 25;
  end->noise_state ^= end->noise_state >> 27;
  return end->noise_state * 0x2545F4914F6CDD1DULL;
}

static double uniform_open(struct line_end *end) {
  return ((double)(xorshift64star(end) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double gaussian(struct line_end *end) {
  if (end->noise_spare_valid) {
    end->noise_spare_valid = 0;
    return end->noise_spare;
  }
  double radius = sqrt(-2.0 * log(uniform_open(end)));
  double angle = TWO_PI * uniform_open(end);
  end->noise_spare = radius * sin(angle);
  end->noise_spare_valid = 1;
  return radius * cos(angle);
}

/* setup */
static void check_end(int end, const char *what) {
  if (!line.loaded) {
    fprintf(stderr, "hek_line: %s before a successful init\n", what);
    abort();
  }
  if (end < 0 || end >= HEK_LINE_ENDS) {
    fprintf(stderr, "hek_line: %s of end %d\n", what, end);
    abort();
  }
}

static double symbol_ticks(const struct line_end *end) {
  return TICKS_PER_SYMBOL / (1.0 + end->ppm * 1e-6);
}

int hek_line_init(const char *table_path, int seed) {
  hek_chan_table_free(&line.table);
  memset(&line, 0, sizeof line);
  if (hek_chan_table_read(table_path, &line.table) != 0) {
    return -1;
  }
  if (line.table.echo_length > (LAUNCH_RING / 2) * STEPS_PER_SYMBOL ||
      line.table.far_length > (LAUNCH_RING / 2) * STEPS_PER_SYMBOL) {
    fprintf(stderr, "hek_line: %s: response longer than %d symbols\n", table_path,
            LAUNCH_RING / 2);
    hek_chan_table_free(&line.table);
    return -1;
  }

  uint64_t base = splitmix64((uint64_t)(uint32_t)seed);
  for (int e = 0; e < HEK_LINE_ENDS; e++) {
    struct line_end *end = &line.ends[e];
    end->noise_db = -60.0;
    end->echo_gain = 1.0;
    end->far_gain = 1.0;
    end->conv_latency = 1;
    end->adc_enable = 1;
    end->noise_state = splitmix64(base ^ (0x6E6F697365ULL + (uint64_t)e)) | 1ULL;
    end->next_instant = TICKS_PER_CYCLE / 2;
    end->far_phase = -1.0;
  }
  line.loaded = 1;
  return 0;
}

void hek_line_config(int end_index, const char *key, double value) {
  check_end(end_index, key);
  struct line_end *end = &line.ends[end_index];
  double cycle_start = floor(end->next_instant / TICKS_PER_CYCLE) * TICKS_PER_CYCLE;

  if (strcmp(key, "ppm") == 0) {
    end->ppm = value;
  } else if (strcmp(key, "noise_db") == 0) {
    end->noise_db = value;
  } else if (strcmp(key, "adc_offset") == 0) {
    end->adc_offset = value;
  } else if (strcmp(key, "echo_gain_db") == 0) {
    end->echo_gain = pow(10.0, value / 20.0);
  } else if (strcmp(key, "far_gain_db") == 0) {
    end->far_gain = pow(10.0, value / 20.0);
  } else if (strcmp(key, "delay") == 0) {
    if (value < 0.0) {
      fprintf(stderr, "hek_line: delay %g is negative\n", value);
      abort();
    }
    end->delay = value * TICKS_PER_SYMBOL;
  } else if (strcmp(key, "conv_latency") == 0) {
    if (value < 0.0 || value > 7.0 || value != floor(value)) {
      fprintf(stderr, "hek_line: conv_latency %g outside 0 to 7\n", value);
      abort();
    }
    end->conv_latency = (int)value;
  } else if (strcmp(key, "adc_skew") == 0) {
    if (value < 0.0 || value >= TICKS_PER_CYCLE || value != floor(value)) {
      fprintf(stderr, "hek_line: adc_skew %g outside 0 to 31\n", value);
      abort();
    }
    end->next_instant = cycle_start + value;
  } else if (strcmp(key, "adc_enable") == 0) {
    int enable = value != 0.0;
    if (enable && !end->adc_enable) {
      end->next_instant = (double)line.cycle * TICKS_PER_CYCLE + (end->next_instant - cycle_start);
      end->instant_index = 0;
    }
    end->adc_enable = enable;
  } else if (strcmp(key, "pair_restart") == 0) {
    end->instant_index = 0;
  } else {
    fprintf(stderr, "hek_line: unknown setting %s\n", key);
    abort();
  }
}

/* signal paths */
static double echo_at(const struct line_end *end, double time) {
  double origin = (end->conv_latency + 1) * symbol_ticks(end);
  double span = (double)line.table.echo_length * TICKS_PER_STEP;
  double sum = 0.0;

  for (long long i = end->launch_count - 1; i >= 0 && i >= end->launch_count - LAUNCH_RING; i--) {
    const struct line_launch *launch = &end->launches[i % LAUNCH_RING];
    double delay = time - launch->time - origin;
    if (delay >= span) {
      break;
    }
    if (launch->symbol == 0 || delay < 0.0) {
      continue;
    }
    sum += launch->symbol *
           hek_chan_table_value(line.table.echo, line.table.echo_length, delay / TICKS_PER_STEP);
  }
  return end->echo_gain * sum;
}

static double far_at(const struct line_end *end, const struct line_end *other, double time) {
  double span = (double)line.table.far_length * TICKS_PER_STEP;
  double sum = 0.0;

  for (long long i = other->launch_count - 1; i >= 0 && i >= other->launch_count - LAUNCH_RING;
       i--) {
    const struct line_launch *launch = &other->launches[i % LAUNCH_RING];
    double delay = time - launch->time - end->delay;
    if (delay >= span) {
      break;
    }
    if (launch->symbol == 0 || delay < 0.0) {
      continue;
    }
    sum += launch->symbol *
           hek_chan_table_value(line.table.far, line.table.far_length, delay / TICKS_PER_STEP);
  }
  return end->far_gain * sum;
}

/* DAC converts on phase-0 instants */
static void launch_pending(struct line_end *end) {
  if ((end->instant_index & 1) == 0 && end->dac_pending) {
    struct line_launch *launch = &end->launches[end->launch_count % LAUNCH_RING];
    launch->time = end->next_instant;
    launch->symbol = end->dac_pending_symbol;
    end->launch_count++;
    end->dac_pending = 0;
  }
}

static void take_sample(int end_index) {
  struct line_end *end = &line.ends[end_index];
  const struct line_end *other = &line.ends[1 - end_index];
  double time = end->next_instant;

  end->last_echo = echo_at(end, time);
  end->last_far = far_at(end, other, time);
  end->last_noise = 0.0;
  if (end->noise_db > NOISE_OFF_DB) {
    end->last_noise =
        sqrt(line.table.ref_power * pow(10.0, end->noise_db / 10.0)) * gaussian(end);
  }
  if ((end->instant_index & 1) == 0 && other->launch_count > 0) {
    const struct line_launch *launch = &other->launches[(other->launch_count - 1) % LAUNCH_RING];
    double position = (time - launch->time - end->delay) / symbol_ticks(other);
    end->far_phase = position - floor(position);
  }

  /* quantize and clip */
  double value = end->last_echo + end->last_far + end->adc_offset + end->last_noise;
  double rounded = floor(value + 0.5);
  if (rounded <= ADC_MIN) {
    end->held_data = ADC_MIN;
  } else if (rounded >= ADC_MAX) {
    end->held_data = ADC_MAX;
  } else {
    end->held_data = (int)rounded;
  }

  end->adc_strobe = 1;
  end->instant_index++;
  end->next_instant += symbol_ticks(end) / 2.0;
}

static int decode_symbol(struct line_end *end, int symbol) {
  switch (symbol & 3) {
    case 1:
      return 1;
    case 3:
      return -1;
    case 2:
      end->bad_symbols++;
      return 0;
    default:
      return 0;
  }
}

void hek_line_drive(int end_index, int dac_strobe, int dac_symbol, int pi_step, int pi_dir) {
  check_end(end_index, "drive");
  struct line_end *end = &line.ends[end_index];
  end->drive_dac_strobe = dac_strobe;
  end->drive_dac_symbol = dac_symbol;
  end->drive_pi_step = pi_step;
  end->drive_pi_dir = pi_dir;
}

void hek_line_cycle(void) {
  check_end(0, "cycle");
  double cycle_end = (double)(line.cycle + 1) * TICKS_PER_CYCLE;

  /* The DAC takes the symbol strobed in this cycle at a phase-0 instant that
     falls inside the same cycle. With a 4-cycle strobe gap the phase-0 sample
     of pair n is taken in slot cycle 2, the cycle of its own DAC strobe. */
  for (int e = 0; e < HEK_LINE_ENDS; e++) {
    struct line_end *end = &line.ends[e];
    if (end->drive_dac_strobe) {
      end->dac_pending = 1;
      end->dac_pending_symbol = decode_symbol(end, end->drive_dac_symbol);
    }
  }

  /* Each end has at most one instant per cycle. They are taken in time order,
     and every launch at or before an instant is made before its sample, so a
     launch at one end reaches every later or simultaneous sample of the other. */
  int due[HEK_LINE_ENDS];
  for (int e = 0; e < HEK_LINE_ENDS; e++) {
    line.ends[e].adc_strobe = 0;
    due[e] = line.ends[e].adc_enable && line.ends[e].next_instant < cycle_end;
  }
  int first = (due[1] && (!due[0] || line.ends[1].next_instant < line.ends[0].next_instant)) ? 1 : 0;
  int order[HEK_LINE_ENDS] = {first, 1 - first};
  for (int k = 0; k < HEK_LINE_ENDS; k++) {
    int e = order[k];
    if (!due[e]) {
      continue;
    }
    for (int j = k; j < HEK_LINE_ENDS; j++) {
      struct line_end *launcher = &line.ends[order[j]];
      if (due[order[j]] && launcher->next_instant <= line.ends[e].next_instant) {
        launch_pending(launcher);
      }
    }
    take_sample(e);
  }

  /* phase steps registered at the edge */
  for (int e = 0; e < HEK_LINE_ENDS; e++) {
    struct line_end *end = &line.ends[e];
    if (end->drive_pi_step) {
      double step = symbol_ticks(end) / STEPS_PER_SYMBOL;
      end->next_instant += end->drive_pi_dir ? -step : step;
      end->pi_steps += end->drive_pi_dir ? -1 : 1;
    }
    end->drive_dac_strobe = 0;
    end->drive_pi_step = 0;
  }
  line.cycle++;
}

void hek_line_adc(int end_index, int *adc_strobe, int *adc_data) {
  check_end(end_index, "adc");
  *adc_strobe = line.ends[end_index].adc_strobe;
  *adc_data = line.ends[end_index].held_data;
}

/* accessors */
double hek_line_echo(int end) {
  check_end(end, "echo");
  return line.ends[end].last_echo;
}

double hek_line_far(int end) {
  check_end(end, "far");
  return line.ends[end].last_far;
}

double hek_line_noise(int end) {
  check_end(end, "noise");
  return line.ends[end].last_noise;
}

double hek_line_echo_tap(int end, int k, int latency) {
  check_end(end, "echo_tap");
  if (k < 0 || k >= NUM_TAPS) {
    return 0.0;
  }
  long index = (long)STEPS_PER_SYMBOL * (latency - line.ends[end].conv_latency) +
               (long)k * (STEPS_PER_SYMBOL / 2);
  if (index < 0 || index >= line.table.echo_length) {
    return 0.0;
  }
  return line.ends[end].echo_gain * line.table.echo[index];
}

int hek_line_pi_steps(int end) {
  check_end(end, "pi_steps");
  return line.ends[end].pi_steps;
}

long long hek_line_launches(int end) {
  check_end(end, "launches");
  return line.ends[end].launch_count;
}

double hek_line_far_phase(int end) {
  check_end(end, "far_phase");
  return line.ends[end].far_phase;
}

int hek_line_bad_symbols(int end) {
  check_end(end, "bad_symbols");
  return line.ends[end].bad_symbols;
}
