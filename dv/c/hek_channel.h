/* Line channel of the testbench: DAC, hybrid, cable, far end and ADC, called as DPI-C. */
#ifndef HEK_CHANNEL_H
#define HEK_CHANNEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Time base. Call c of hek_chan_cycle() is clock cycle c, counted from the
 * first call after hek_chan_init(). We keep time in ticks of T/320 (0.4167 ns),
 * so a clock cycle is 32 ticks, a phase interpolator step (T/64) is 5 ticks,
 * an ADC period (T/2) is 160 ticks and a symbol T is 320 ticks.
 *
 * ADC instants. The ADC samples at instants 160 ticks apart plus the net
 * phase steps. Instant i has phase i mod 2, where instant 0 is the first one
 * after init or after the last "adc_enable" 1 or "pair_restart". A sample taken
 * in cycle c (32c <= t < 32c + 32) is returned by call c, so the testbench
 * drives it with adc_strobe in cycle c + 1. With no steps every instant sits at
 * the same place in its cycle ("adc_skew"), so the strobes are exactly 5 cycles
 * apart.
 *
 * Phase steps. A pi_step seen in call c moves every instant after the edge
 * that ends cycle c by 5 ticks, later for pi_dir 0 and earlier for pi_dir 1.
 * The strobe moves to the next or previous cycle only when the instant
 * crosses a clock edge, so a later step gives one gap of 6 or none, an earlier
 * step one gap of 4 or none, and 32 steps in one direction move the strobes by
 * exactly 5 cycles. An earlier step can move the next instant behind that
 * edge. That sample is then returned by call c + 1.
 *
 * DAC launch. A dac_strobe seen in call c (slot cycle 2 of slot n) is
 * converted at the first phase-0 instant not yet sampled when call c ends,
 * after the step of the same cycle is applied. In regular operation
 * this is the phase-0 instant of pair n. A second strobe before that instant
 * replaces the pending symbol. The converter latency ("conv_latency", default
 * 1, matching CONV_LATENCY) then delays the line response so that echo table
 * index 0 falls (conv_latency + 1) * T after the launch, which is the phase-0
 * instant of pair n + 2 at the default. Tap k of the echo canceller at
 * CONV_LATENCY L therefore sees table index 64 * (L - conv_latency) + 32 * k.
 *
 * Echo and far end. Every echo term is evaluated at its true launch and
 * sample instants, so after a step the echo of symbols launched before it is
 * sampled 5 ticks (2.083 ns) off. The far end sends uniform random PAM3
 * symbols; symbol j is launched at far_phase * T + sum of its own periods
 * T / (1 + ppm * 1e-6), and is nonzero only while far_start * T <= launch
 * time < far_stop * T. Off-grid delays use linear interpolation of the table.
 *
 * Sample. adc_data = clip(round(echo + far + offset + noise)) to -2048..2047,
 * rounding half up. Noise is Gaussian with power ref_power * 10^(noise_db/10),
 * where ref_power is the table's echo power on the T/2 grid for +/-1 symbols
 * (the far-end power for an echo-free table). noise_db <= -200 gives exactly
 * no noise.
 *
 * Table file: text, '#' lines are comments, then "key value" lines (name,
 * steps_per_symbol, ref_power, echo_length, far_length), then "echo" and
 * echo_length values, then "far" and far_length values, in ADC LSB per unit
 * symbol on a T/64 grid. Echo index 0 is the time origin described above;
 * far index 0 is the far-end launch instant.
 */

/* setup: 0 on success, non-zero on a missing or malformed table */
int hek_chan_init(const char *table_path, int seed);

/*
 * Named settings (an unknown key prints a message and aborts):
 *   ppm           far-end clock offset against ours, in ppm (0)
 *   noise_db      noise power against ref_power, in dB (-60)
 *   noise_lsb     noise rms in ADC LSB, kept as the equivalent noise_db; 0 or
 *                 less turns the noise off
 *   adc_offset    ADC offset in LSB, may be fractional (0)
 *   far_start     first far-end launch time in our symbols, -1 never (-1)
 *   far_stop      end of far-end transmission in our symbols, -1 never (-1)
 *   far_gain_db   gain on the far-end signal (0)
 *   echo_gain_db  gain on the echo (0)
 *   far_phase     launch time of far-end symbol 0 in our symbols (0); a later
 *                 change shifts every later far-end launch by the difference
 *   grid          1: echo delays rounded to the nearest T/2, so taps are exact (0)
 *   conv_latency  converter latency in symbols, 0 to 7 (1)
 *   adc_skew      position of the ADC instants inside their cycle in ticks,
 *                 0 to 31; moves the next instant and all later ones (16)
 *   adc_enable    0 stops the ADC at once, 1 restarts it with the next
 *                 instant in the next cycle as phase 0 (1)
 *   pair_restart  the next instant becomes phase 0 (value ignored)
 */
void hek_chan_config(const char *key, double value);

/* once per clock cycle with the block's outputs in that cycle; returns the
   ADC strobe and data for the next cycle (dac_symbol: 2-bit code or -1/0/1) */
void hek_chan_cycle(int dac_strobe, int dac_symbol, int pi_step, int pi_dir,
                    int *adc_strobe, int *adc_data);

/* components of the sample returned most recently with adc_strobe = 1, in LSB */
double hek_chan_echo(void);
double hek_chan_far(void);
double hek_chan_offset(void);
double hek_chan_noise(void);

/* Sampling phase of the far end's signal at that sample, in symbols from 0 to
   1: how long after the far end's most recent launch the sample instant falls,
   in symbols of the far end. It counts launches while the far end is silent
   too. -1 before the first sample. */
double hek_chan_far_phase(void);

/* far-end symbol k as sent (0 while silent or for k < 0), or 2 when k is not
   launched yet or lies more than 2^20 symbols back */
int hek_chan_far_symbol(long long k);

/* index of the most recent instant returned (its phase is the index mod 2),
   -1 before the first */
long long hek_chan_instant(void);

/* net phase steps applied so far (later positive) */
int hek_chan_pi_steps(void);

/* true echo canceller tap k at CONV_LATENCY latency, in LSB, from the table
   with echo_gain_db applied. Taps 0 to 191 are the span, and k past 191
   continues on the same T/2 grid into the echo beyond it (0 past the table). */
double hek_chan_echo_tap(int k, int latency);

/* largest magnitude of the far-end response with far_gain_db applied, 0 for
   a line with no far end (c1000_open) */
double hek_chan_far_peak(void);

/* far-end launch grid against our next phase-0 instant, in symbols from 0 to 1:
   a far-end symbol is launched this far after one of our phase-0 instants */
double hek_chan_far_offset(void);

/* delay from a far-end launch to the largest magnitude of its response, in
   symbols on the table's T/64 grid */
double hek_chan_far_peak_delay(void);

/* dac_strobe with the code 2'b10, counted since init */
int hek_chan_bad_symbols(void);

/* A cable table as read from its file, for the two-ended line as well */
struct hek_chan_table {
  double *echo;
  long echo_length;
  double *far;
  long far_length;
  double ref_power;
};

/* 0 on success; on failure the table holds nothing */
int hek_chan_table_read(const char *path, struct hek_chan_table *table);
void hek_chan_table_free(struct hek_chan_table *table);

/* linear interpolation at a fractional index, 0 outside the table */
double hek_chan_table_value(const double *table, long length, double position);

#ifdef __cplusplus
}
#endif

#endif
