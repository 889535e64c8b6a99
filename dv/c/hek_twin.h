/* Double-precision twin of the Helike-EC DSP, driven like the reference model. */
#ifndef HEK_TWIN_H
#define HEK_TWIN_H

#ifdef __cplusplus
extern "C" {
#endif

void hek_twin_reset(void);
void hek_twin_cycle(int adc_strobe, int adc_data, int pcs_symbol);
void hek_twin_apb_write(int addr, unsigned data);

/* ERLE against the true echo: after each strobe cycle, pass the channel's
 * true echo of that sample (LSB); sums restart on hek_twin_measure_start. */
void hek_twin_truth(double echo);
void hek_twin_measure_start(void);
double hek_twin_erle_db(void);
/* the same window's error power below 1 LSB^2, the figure of a line with no echo */
double hek_twin_error_db(void);
double hek_twin_snr_db(void);

/* residual y - dc - est of the sample of the last strobe cycle (LSB) */
double hek_twin_residual(void);

/* Main tap in master mode: HEK_TWIN_MAIN_SPEC (the default) holds the FFE and
 * DFE for the master's equalizer hold (HEK_TWIN_MASTER_HOLD symbols), sums
 * abs(r) per phase over its last HEK_TWIN_MAIN_PAIRS pairs and, for
 * z[m_c + hold], moves the unit tap to FFE_MAIN + 1 when the other phase is
 * stronger. The master's FFE and DFE gears count from m_c + hold - 1,024, so
 * that they start where a slave's do after its own hold. HEK_TWIN_MAIN_EARLIER
 * moves the tap to FFE_MAIN - 1 instead, HEK_TWIN_MAIN_RESTART places it like
 * the specification and then, every HEK_TWIN_MAIN_RESTART_SYMBOLS symbols
 * while the MSE is at or above DATA_THR, moves the unit tap to the other of
 * FFE_MAIN and FFE_MAIN + 1 and starts the equalizer, its gears and hold
 * again. HEK_TWIN_MAIN_OFF keeps FFE_MAIN with no hold. hek_twin_main_tap gives
 * the unit tap's index after the move, and hek_twin_mse the twin's MSE in the
 * form of the specification (r^2 units). The rule and the tail settings below
 * keep their values through hek_twin_reset. */
enum { HEK_TWIN_MAIN_OFF = 0, HEK_TWIN_MAIN_SPEC = 1, HEK_TWIN_MAIN_EARLIER = 2, HEK_TWIN_MAIN_RESTART = 3 };
#define HEK_TWIN_MAIN_PAIRS 256
#define HEK_TWIN_MASTER_HOLD 8192
#define HEK_TWIN_MAIN_RESTART_SYMBOLS 16384
void hek_twin_main_rule(int rule);
/* window length of the rule, HEK_TWIN_MAIN_PAIRS unless set, and the
   master-mode equalizer hold, HEK_TWIN_MASTER_HOLD unless set (-1 holds for
   the window's length, so the window opens at m_c) */
void hek_twin_main_pairs(long long pairs);
void hek_twin_main_hold(long long symbols);
/* equalizer hold of the current role in symbols from m_c: no symbol inside
   it counts as good for DATA */
long long hek_twin_eq_hold(void);
int hek_twin_main_tap(void);
double hek_twin_mse(void);

/* Echo tail beyond the span, off unless configured. A unit state u with the
 * pole r = 1 - 2^-shift_a - 2^-shift_b (shift_b 0 for none) runs from the
 * first PROBE slot on the symbol that leaves the span; k_p is the
 * least-squares gain of the period's samples on u, with the offset's share
 * removed, and t_p = k_p * u joins the estimate of phase p in filter slots.
 * HEK_TWIN_TAIL_FIXED follows the specification's widths and rounding,
 * HEK_TWIN_TAIL_FLOAT uses exact products. Options: "step" (sign-sign LMS
 * step 2^-step LSB on k_p, 0 none), "ratio" (a float pole other than the
 * shifts), "lag" (first lag of the tail, 96), "warm" (0 starts u cold at
 * the window), "lms_load" (1 adapts during the residual check too),
 * "floor_decay" (1 truncates the decay's shifts instead of rounding them),
 * "frac" (fraction bits of the fixed form's k_p beyond 16, 0 to 8, 2 in the
 * specification; "step" may go to 16 + frac) and "state_frac" (fraction bits
 * of t_p beyond 16, at most frac, 0 in the specification). Set frac first.
 * hek_twin_tail_override fixes k_p (LSB) at later loads. */
enum { HEK_TWIN_TAIL_OFF = 0, HEK_TWIN_TAIL_FLOAT = 1, HEK_TWIN_TAIL_FIXED = 2 };
void hek_twin_tail_config(int mode, int shift_a, int shift_b);
void hek_twin_tail_option(const char *key, double value);
void hek_twin_tail_override(int p, double gain);
double hek_twin_tail_gain(int p);
/* fixed-form values: "p", "kc", "k" (Q7.16 + frac), "t" (Q11.16 +
   state_frac), "norm", "u", and "k_load_q16" (k_p as loaded, either form) */
long long hek_twin_tail_value(const char *key, int p);

/* k_p of the echo tail of the specification (LSB), which the twin runs like the
   block, without rounding, whenever the attempt's TAIL_EN is set */
double hek_twin_echo_tail_gain(int p);

/* accessors */
int hek_twin_phase(void);
long long hek_twin_slot(void);
double hek_twin_tap(int k);

/* slicer output of symbol n in q units while it is among the last 128 (1),
   else 0 */
int hek_twin_slicer(long long n, double *q, int *d);

/* FFE tap i (1.0 is the unit tap), DFE readback index i (b[i + 1], r units) */
double hek_twin_ffe_tap(int i);
double hek_twin_dfe_tap(int i);

/* Slave-mode timing loop of the twin. Call after hek_twin_reset. loop_on runs
 * the loop in CONVERGE and DATA when ROLE is 1 and TIMING_FREEZE is clear,
 * from hold_symbols after the first CONVERGE slot (HEK_TWIN_LOOP_FIRST in the
 * specification; loop_on < 0 inverts the detector, for the study), and a step
 * due from symbol n goes out in slot cycle 2 of slot n + 3. symmetric_pairs > 0
 * removes the antisymmetric part of each FFE update over that many tap pairs
 * around FFE_MAIN. Drive the twin with hek_twin_cycle_step, which also returns
 * its pi_step and pi_dir. Without options the loop is the specified one
 * (Mueller-Mueller on q, integ of 22 bits, pacc of 32 bits, a step per
 * 2^(14 + KI_SHIFT)). It acquires with u <<< KI_SHIFT in pacc and tracks with
 * u <<< (KI_SHIFT - KP_SHIFT) from the symbol after the 1,024th in a row whose
 * mse is below GATE_THR, the mse being the twin's own in the form of the
 * specification, and the integrator runs in both states. In slave mode the FFE
 * follows the specified rule whether or not the loop runs: the taps ahead of
 * FFE_MAIN take no update and f[FFE_MAIN - 2] starts at -3/32. */
#define HEK_TWIN_LOOP_FIRST 256
void hek_twin_timing_config(int loop_on, int symmetric_pairs, long long hold_symbols);
void hek_twin_cycle_step(int adc_strobe, int adc_data, int pcs_symbol, int *pi_step, int *pi_dir);
void hek_twin_timing_state(double *integ, double *pacc, long long *later, long long *earlier);

/* Study options of the loop and the slave's FFE: "detector" (Mueller-Muller
 * on 0 q, 1 q before the b[1] feedback, 2 the FFE output z, all in q units, or
 * 3 the precursor alone, -d[m] * err[m - 1]), "exact" (1, the specified loop;
 * 0 the older form with integ += u >> KI and pacc += (u >> KP) + integ, one
 * step per 2^step_bits), "integ_bits" (saturation width of the integral
 * register, 0 none), "pacc_bits" (of the phase accumulator), "step_bits" (a
 * step when the accumulator reaches +-2^(step_bits + KI_SHIFT), or
 * +-2^step_bits with exact 0), "pinned" (mask of the slave's FFE taps that take
 * no update, -1 for those ahead of FFE_MAIN), "pre_value" (the slave's
 * f[FFE_MAIN - 2] at m_c, 0 for none), "step_slots" (slots from a symbol to
 * its step, 1 to 3, 3 as specified) and "ffe_extra_shift" (every FFE update
 * scaled by a further 2^-shift). "pinned" and "pre_value" keep their values
 * through hek_twin_reset. Unknown keys abort. */
void hek_twin_timing_option(const char *key, double value);

/* mean of each detector's output over the symbols since the last restart
   (q, q before b[1], z, precursor); returns the symbol count */
long long hek_twin_detector_means(double mean[4], int restart);

/* Further loop options. Detector 4 is the precursor detector and 5 the
 * Mueller-Muller detector on q without the FFE taps ahead of FFE_MAIN, and
 * "target_shift" c adds (8192 >> c) * d^2 to both, so they lock where the
 * first precursor of that partial output is 2^-c of the slicer level.
 * Detector 6 is Gardner on the equalizer input of symbol n,
 * floor(r[n-1][1] * (r[n-1][0] - r[n][0]) / 16), which needs no decision;
 * "gardner_in_shift" s uses floor(r >> s) inputs and drops the /16,
 * "gardner_sign" 1 takes 16 * r[n-1][1] * sgn(r[n-1][0] - r[n][0]) and
 * "gardner_variant" 1 the samples half a symbol later. "offset" is added to
 * every detector output. The loop acquires until the twin's mse has stayed
 * below "close_mse" for "close_count" symbols (-1 and 1,024 as specified, -1
 * standing for GATE_THR; a close_mse of 0 tracks from m_c). While it acquires,
 * "kp_open" is the proportional shift (0 as specified), "integ_open" 0 holds the
 * integrator and "open_prop" 0 the proportional path, and "pinned_closed" is a
 * mask of FFE taps held once it tracks. */
long long hek_twin_detector_means_all(double *mean, int count, int restart);

/* first symbol at the tracking gain, -1 before */
long long hek_twin_timing_closed_at(void);

/* Slave-mode reload of the FFE, a study option: "reload_at" K (0 none), the
   first check at m_c + K, then at m_c + 2K and so on for up to "reload_count"
   reloads; "reload_test" 0 reloads when the mse after m_c + K - 4 is above
   LOSS_THR, 1 when it is at or above DATA_THR ("reload_limit" above 0 stands
   for either register), 2 when test 0 holds and the other phase's sum of
   abs(r) over pairs m_c + K - 256 to m_c + K - 1 is the larger, 3 on that sum
   alone; "reload_gears" 1 restarts the
   gear ages with the equalizer hold, "reload_dfe" 0 keeps the DFE taps. The
   unit tap moves to the other of FFE_MAIN and FFE_MAIN + 1 and the hold of
   1,024 symbols starts again. hek_twin_reload_at gives the symbol of the
   latest reload, -1 for none. */
long long hek_twin_reload_at(void);
/* the mse of the first check, -1 before it */
double hek_twin_reload_mse(void);

#ifdef __cplusplus
}
#endif

#endif
