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
double hek_twin_snr_db(void);

/* accessors */
int hek_twin_phase(void);
long long hek_twin_slot(void);
double hek_twin_tap(int k);

#ifdef __cplusplus
}
#endif

#endif
