/* Testbench glue: register offsets and model stream codes by name, from the C headers. */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hek_model.h"
#include "hek_regs.h"

struct hek_dpi_entry {
  const char *name;
  int value;
};

#define HEK_DPI_ENTRY(name) {#name, (int)(name)}

static const struct hek_dpi_entry hek_dpi_table[] = {
    HEK_DPI_ENTRY(HEK_ID),          HEK_DPI_ENTRY(HEK_CTRL),
    HEK_DPI_ENTRY(HEK_TRAIN),       HEK_DPI_ENTRY(HEK_STATUS),
    HEK_DPI_ENTRY(HEK_IRQ_STATUS),  HEK_DPI_ENTRY(HEK_IRQ_ENABLE),
    HEK_DPI_ENTRY(HEK_TDR),         HEK_DPI_ENTRY(HEK_TDR_START),
    HEK_DPI_ENTRY(HEK_QUIET),       HEK_DPI_ENTRY(HEK_RESID),
    HEK_DPI_ENTRY(HEK_CLIP),        HEK_DPI_ENTRY(HEK_CONVERGE),
    HEK_DPI_ENTRY(HEK_MSE_THR),     HEK_DPI_ENTRY(HEK_BACKOFF),
    HEK_DPI_ENTRY(HEK_EC_GEAR),     HEK_DPI_ENTRY(HEK_FFE_GEAR),
    HEK_DPI_ENTRY(HEK_DFE_GEAR),    HEK_DPI_ENTRY(HEK_TIMING),
    HEK_DPI_ENTRY(HEK_STEP),        HEK_DPI_ENTRY(HEK_AGC),
    HEK_DPI_ENTRY(HEK_AGC_DC),      HEK_DPI_ENTRY(HEK_MSE),
    HEK_DPI_ENTRY(HEK_PN_SEED),     HEK_DPI_ENTRY(HEK_COEF_SEL),
    HEK_DPI_ENTRY(HEK_COEF_DATA),   HEK_DPI_ENTRY(HEK_DC_CFG),
    HEK_DPI_ENTRY(HEK_REG_COUNT),   HEK_DPI_ENTRY(HEK_S_PHASE),
    HEK_DPI_ENTRY(HEK_S_DAC),       HEK_DPI_ENTRY(HEK_S_TXREQ),
    HEK_DPI_ENTRY(HEK_S_RESID),     HEK_DPI_ENTRY(HEK_S_EQIN),
    HEK_DPI_ENTRY(HEK_S_FFE),       HEK_DPI_ENTRY(HEK_S_SLICER),
    HEK_DPI_ENTRY(HEK_S_DECISION),  HEK_DPI_ENTRY(HEK_S_STEP),
    HEK_DPI_ENTRY(HEK_S_EVENT),     HEK_DPI_ENTRY(HEK_CTRL_RESET),
    HEK_DPI_ENTRY(HEK_TRAIN_RESET), HEK_DPI_ENTRY(HEK_IRQ_STATUS_RESET),
    HEK_DPI_ENTRY(HEK_IRQ_ENABLE_RESET), HEK_DPI_ENTRY(HEK_TDR_RESET),
    HEK_DPI_ENTRY(HEK_TDR_START_RESET), HEK_DPI_ENTRY(HEK_QUIET_RESET),
    HEK_DPI_ENTRY(HEK_RESID_RESET), HEK_DPI_ENTRY(HEK_CLIP_RESET),
    HEK_DPI_ENTRY(HEK_CONVERGE_RESET), HEK_DPI_ENTRY(HEK_MSE_THR_RESET),
    HEK_DPI_ENTRY(HEK_BACKOFF_RESET), HEK_DPI_ENTRY(HEK_EC_GEAR_RESET),
    HEK_DPI_ENTRY(HEK_FFE_GEAR_RESET), HEK_DPI_ENTRY(HEK_DFE_GEAR_RESET),
    HEK_DPI_ENTRY(HEK_TIMING_RESET), HEK_DPI_ENTRY(HEK_STEP_RESET),
    HEK_DPI_ENTRY(HEK_AGC_RESET), HEK_DPI_ENTRY(HEK_PN_SEED_RESET),
    HEK_DPI_ENTRY(HEK_COEF_SEL_RESET), HEK_DPI_ENTRY(HEK_COEF_DATA_RESET),
    HEK_DPI_ENTRY(HEK_DC_CFG_RESET), HEK_DPI_ENTRY(HEK_ID_VALUE),
    HEK_DPI_ENTRY(HEK_PEER),        HEK_DPI_ENTRY(HEK_PEER_RESET),
    HEK_DPI_ENTRY(HEK_DATA_GATE),   HEK_DPI_ENTRY(HEK_DATA_GATE_RESET),
    HEK_DPI_ENTRY(HEK_TAIL),        HEK_DPI_ENTRY(HEK_TAIL_RESET),
    HEK_DPI_ENTRY(HEK_TAIL_GAIN),   HEK_DPI_ENTRY(HEK_TAIL_GAIN_RESET),
};

/* 1 and the value when the headers define the name, else 0 */
int hek_dpi_find(const char *name, int *value) {
  size_t i;
  for (i = 0; i < sizeof hek_dpi_table / sizeof hek_dpi_table[0]; i++) {
    if (strcmp(hek_dpi_table[i].name, name) == 0) {
      *value = hek_dpi_table[i].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}

/* An unknown name stops the run, so a renamed constant cannot pass silently. */
int hek_dpi_const(const char *name) {
  int value;
  if (hek_dpi_find(name, &value)) return value;
  fprintf(stderr, "hek_dpi_const: no constant %s in the headers\n", name);
  exit(2);
}
