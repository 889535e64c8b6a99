/* Bit-exact transaction-level reference model of Helike-EC, called as DPI-C. */
#ifndef HEK_MODEL_H
#define HEK_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* expected transaction streams */
enum hek_stream {
  HEK_S_PHASE = 0,    /* per slot: index = slot number, a = phase */
  HEK_S_DAC = 1,      /* per slot: index = slot number, a = symbol */
  HEK_S_TXREQ = 2,    /* per request: index = slot number */
  HEK_S_RESID = 3,    /* per sample: index = pair, a = phase, b = res, c = est */
  HEK_S_EQIN = 4,     /* per sample: index = pair, a = phase, b = r */
  HEK_S_FFE = 5,      /* per symbol: index = symbol, b = z */
  HEK_S_SLICER = 6,   /* per symbol: index = symbol, a = q, b = d, c = err */
  HEK_S_DECISION = 7, /* per pulse: index = symbol, b = d */
  HEK_S_STEP = 8,     /* per step: index = slot number, a = dir */
  HEK_S_EVENT = 9,    /* per status bit set: index = cycle, a = irq bit number */
  HEK_S_COUNT = 10
};

/* Instance 0 or 1 (0 until called). Every other call, queues and accessors
 * included, acts on the selected instance, so a testbench can run one model
 * per end of a link. */
void hek_model_select(int instance);

/* control */
void hek_model_reset(void);
void hek_model_cycle(int adc_strobe, int adc_data, int pcs_symbol);
void hek_model_apb_write(int addr, unsigned data);
int hek_model_apb_read(int addr, unsigned *data, unsigned *mask);
int hek_model_pop(int stream, long long *index, long long *a, long long *b,
                  long long *c);

/* accessors for the tests */
long long hek_model_slot(void);
int hek_model_phase(void);
int hek_model_tap(int k);
long long hek_model_loaded_slot(void);
int hek_model_mse(void);

/* added accessors */
long long hek_model_cycle_count(void);
int hek_model_dc(void);
int hek_model_agc(void);
int hek_model_cause(void);
int hek_model_retries_left(void);
int hek_model_irq_status(void);
int hek_model_irq(void);
int hek_model_ffe_tap(int i);
int hek_model_dfe_tap(int i);
int hek_model_tdr(void);
/* echo tail: k_p (Q7.18), u of the current slot's pair (Q8.16), t_p (Q11.16) */
int hek_model_tail_gain(int p);
int hek_model_tail_unit(void);
int hek_model_tail_state(int p);
/* 0 after a cut correlation, sum or load pass, until the next attempt's first
 * correlation pass: the EC words are then undefined */
int hek_model_ec_defined(void);
/* GATE_EXPIRED, and the symbol m0 that started the latest wait of the MSE gate
 * in this CONVERGE (-1 before one) */
int hek_model_gate_expired(void);
long long hek_model_gate_start(void);
/* timing loop: integ, pacc, and 1 once the loop tracks */
long long hek_model_timing_integ(void);
long long hek_model_timing_pacc(void);
int hek_model_timing_tracking(void);

/* Stream enable: a stream that is not enabled is not queued (all are enabled
 * after the first reset). */
void hek_model_stream_enable(int stream, int on);

/* ERLE against the true echo: after each strobe cycle, pass the channel's
 * true echo of that sample (LSB); the sums restart on hek_model_erle_start. */
void hek_model_truth(double echo);
void hek_model_erle_start(void);
double hek_model_erle_db(void);

#ifdef __cplusplus
}
#endif

#endif
