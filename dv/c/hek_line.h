/* Two-ended line of the link testbench: two PHYs over one cable, called as DPI-C. */
#ifndef HEK_LINE_H
#define HEK_LINE_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * The line joins end 0 (the master) and end 1 (the slave) through one cable
 * table. Each end's DAC drives its own hybrid echo into its own ADC and the
 * cable's far-end response into the other end's ADC. Both ends use the
 * conventions of the single-ended channel (hek_channel.h): ticks of T/320 of
 * end 0's clock, a clock cycle of 32 ticks, a sample taken in cycle c returned
 * for cycle c + 1, the converter
 * latency in front of the echo table, Gaussian noise against the table's
 * ref_power, and rounding half up with clipping to -2048..2047.
 *
 * Converter clocks. End 0 samples every 160 ticks. An end with a ppm setting
 * runs its converter that much faster, so its instants are 160 / (1 + ppm
 * 1e-6) ticks apart and a phase step moves them by 1/64 of its own symbol.
 * The slave's DAC launches therefore follow its own steps and ppm.
 *
 * Far end. A symbol launched by the other end at time t adds symbol *
 * far[(s - t - delay) / 5] to the sample at time s, where delay is the extra
 * path delay set on the receiving end (0 by default). Every term is evaluated
 * at its true launch and sample instants, and the samples of both ends within
 * one cycle are taken in time order, so a launch is seen by every later sample.
 *
 * DAC launch. Unlike the single-ended channel, a DAC strobe in cycle c is
 * converted at the first phase-0 instant at or after the start of cycle c, so
 * a phase-0 sample taken in the strobe's own cycle (a 4-cycle strobe gap before
 * it, which a converter at a ppm offset brings every thousand slots or so)
 * still launches the symbol of its pair. Phase steps apply after the cycle as
 * in the channel.
 *
 * Each cycle: hek_line_drive() for both ends with their outputs of that cycle,
 * then hek_line_cycle(), then hek_line_adc() for each end's inputs of the next
 * cycle.
 */

#define HEK_LINE_ENDS 2

/* setup of both ends: 0 on success, non-zero on a missing or malformed table */
int hek_line_init(const char *table_path, int seed);

/*
 * Settings of one end (an unknown key or end prints a message and aborts):
 *   ppm           converter clock offset against end 0's, in ppm (0)
 *   noise_db      noise power against ref_power, in dB (-60)
 *   adc_offset    ADC offset in LSB (0)
 *   echo_gain_db  gain on this end's echo (0)
 *   far_gain_db   gain on the signal arriving from the other end (0)
 *   delay         extra delay of the signal arriving from the other end, in
 *                 symbols of end 0, at least 0 (0)
 *   conv_latency  converter latency in symbols, 0 to 7 (1)
 *   adc_skew      position of the next ADC instant inside its cycle, 0 to 31
 *                 ticks; moves that instant and all later ones (16)
 *   adc_enable    0 stops this ADC at once, 1 restarts it in the next cycle
 *                 with a phase-0 instant (1)
 *   pair_restart  the next instant becomes phase 0 (value ignored)
 */
void hek_line_config(int end, const char *key, double value);

/* outputs of one end's block in the current cycle (dac_symbol: 2-bit code) */
void hek_line_drive(int end, int dac_strobe, int dac_symbol, int pi_step, int pi_dir);

/* advance both ends by one clock cycle */
void hek_line_cycle(void);

/* ADC strobe and data of one end for the next cycle */
void hek_line_adc(int end, int *adc_strobe, int *adc_data);

/* components of the end's most recent sample, in LSB */
double hek_line_echo(int end);
double hek_line_far(int end);
double hek_line_noise(int end);

/* true echo canceller tap k (0 to 191) of an end at CONV_LATENCY latency, in LSB */
double hek_line_echo_tap(int end, int k, int latency);

/* net phase steps applied to an end (later positive) and its symbols launched */
int hek_line_pi_steps(int end);
long long hek_line_launches(int end);

/*
 * Sampling phase of the far end's signal at this end, in symbols from 0 to 1:
 * where the end's most recent phase-0 instant falls after the arrival (launch
 * time plus the extra delay) of the other end's most recent launch before it,
 * modulo one symbol of the other end. -1 before both have happened.
 */
double hek_line_far_phase(int end);

/* dac_strobe with the code 2'b10 at an end, counted since init */
int hek_line_bad_symbols(int end);

#ifdef __cplusplus
}
#endif

#endif
