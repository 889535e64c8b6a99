// Helike-EC receive DSP top level.
// The startup machine in hek_probe paces every unit by the ADC strobe pairs, the
// lanes and hek_ecctl share one coefficient store for correlation, filtering and
// LMS, and the residual runs through the FFE and DFE to the slicer. Each unit
// boundary is a packed struct from hek_pkg.
module hek_top
  import hek_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ADC
    input logic                adc_strobe_i,
    input logic [AdcWidth-1:0] adc_data_i,

    // DAC
    output logic       dac_strobe_o,
    output logic [1:0] dac_symbol_o,

    // PCS
    output logic       pcs_tx_req_o,
    input  logic [1:0] pcs_tx_symbol_i,
    output logic       pcs_rx_valid_o,
    output logic [1:0] pcs_rx_symbol_o,

    // phase interpolator
    output logic pi_step_o,
    output logic pi_dir_o,

    // APB3
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [ 7:0] paddr_i,
    input  logic [31:0] pwdata_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    output logic irq_o
);

  `include "hek_assert.svh"

hek_cfg_t cfg;
  hek_cmd_t cmd;
  hek_slot_t slot;
  hek_ctl_t ctl;
  hek_phase_e phase;
  hek_tx_t tx;
  hek_sample_t sample;
  hek_echo_t echo;
  hek_resid_t residual;
  hek_rsample_t eq_in;
  hek_energy_t energy;
  hek_dc_seed_t dc_seed;
  hek_ffe_out_t ffe_out;
  hek_measure_t measure;
  logic [GearAgeWidth-1:0] eq_age;
  hek_sym_t measure_sign;
  hek_slicer_t slicer;
  hek_eq_status_t eq_status;
  hek_ec_status_t ec_status;
  hek_train_status_t train_status;
  hek_irq_t probe_events;
  hek_coef_req_t coef_req;
  hek_coef_rsp_t ec_coef;
  hek_coef_rsp_t ffe_coef;
  hek_coef_rsp_t dfe_coef;
  hek_ec_pkg::hek_lane_cmd_t lane_cmd;
  hek_ec_pkg::hek_lane_rsp_t lane_rsp;
  hek_ec_pkg::hek_tail_ctl_t tail_ctl;
  hek_ec_pkg::hek_tail_start_t tail_start;
  hek_tail_gain_t tail_gain;
  hek_mul_req_t mul_req;
  logic signed [MulSumWidth-1:0] mul_sum;
  logic ec_loaded;
  logic [AgcCodeWidth-1:0] agc_code;
  logic signed [DcWidth-1:0] dc;
  logic [MseWidth-1:0] mse;
  logic mse_below;

  assign phase = ctl.phase;
  assign ec_loaded = ec_status.loaded;

  hek_probe u_probe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_strobe_i   (adc_strobe_i),
      .cfg_i          (cfg),
      .cmd_i          (cmd),
      .energy_i       (energy),
      .ec_status_i    (ec_status),
      .eq_status_i    (eq_status),
      .mse_i          (mse),
      .pcs_tx_symbol_i(pcs_tx_symbol_i),
      .slot_o         (slot),
      .ctl_o          (ctl),
      .tx_o           (tx),
      .dac_strobe_o   (dac_strobe_o),
      .dac_symbol_o   (dac_symbol_o),
      .pcs_tx_req_o   (pcs_tx_req_o),
      .status_o       (train_status),
      .events_o       (probe_events),
      .mse_below_o    (mse_below)
  );

  hek_rxfront u_rxfront (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .adc_strobe_i(adc_strobe_i),
      .adc_data_i  ($signed(adc_data_i)),
      .slot_i      (slot),
      .ctl_i       (ctl),
      .cfg_i       (cfg),
      .echo_i      (echo),
      .dc_seed_i   (dc_seed),
      .sample_o    (sample),
      .resid_o     (residual),
      .eq_o        (eq_in),
      .energy_o    (energy),
      .agc_code_o  (agc_code),
      .dc_o        (dc)
  );

  hek_ecctl u_ecctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_i    (slot),
      .ctl_i     (ctl),
      .cfg_i     (cfg),
      .tx_i      (tx),
      .sample_i  (sample),
      .resid_i   (residual),
      .coef_req_i(coef_req),
      .lane_rsp_i(lane_rsp),
      .lane_cmd_o(lane_cmd),
      .tail_ctl_o(tail_ctl),
      .status_o  (ec_status),
      .dc_seed_o (dc_seed),
      .coef_rsp_o(ec_coef)
  );

  hek_ectail u_ectail (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_i    (slot),
      .ctl_i     (ctl),
      .cfg_i     (cfg),
      .tail_ctl_i(tail_ctl),
      .resid_i   (residual),
      .loaded_i  (ec_loaded),
      .mul_sum_i (mul_sum),
      .mul_req_o (mul_req),
      .start_o   (tail_start),
      .gain_o    (tail_gain)
  );

  hek_lanes u_lanes (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lane_cmd_i(lane_cmd),
      .tail_i    (tail_start),
      .lane_rsp_o(lane_rsp),
      .echo_o    (echo)
  );

  hek_ffe u_ffe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctl_i         (ctl),
      .cfg_i         (cfg),
      .eq_i          (eq_in),
      .slicer_i      (slicer),
      .mse_i         (mse),
      .coef_req_i    (coef_req),
      .ffe_o         (ffe_out),
      .measure_o     (measure),
      .age_o         (eq_age),
      .measure_sign_i(measure_sign),
      .mul_req_i     (mul_req),
      .mul_sum_o     (mul_sum),
      .coef_rsp_o    (ffe_coef)
  );

  hek_dfe u_dfe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_i         (slot),
      .ctl_i          (ctl),
      .cfg_i          (cfg),
      .ffe_i          (ffe_out),
      .ffe_age_i      (eq_age),
      .coef_req_i     (coef_req),
      .slicer_o       (slicer),
      .eq_status_o    (eq_status),
      .mse_o          (mse),
      .pcs_rx_valid_o (pcs_rx_valid_o),
      .pcs_rx_symbol_o(pcs_rx_symbol_o),
      .coef_rsp_o     (dfe_coef)
  );

  hek_timing u_timing (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot),
      .ctl_i         (ctl),
      .cfg_i         (cfg),
      .cmd_i         (cmd),
      .slicer_i      (slicer),
      .age_i         (eq_age),
      .measure_i     (measure),
      .mse_below_i   (mse_below),
      .measure_sign_o(measure_sign),
      .pi_step_o     (pi_step_o),
      .pi_dir_o      (pi_dir_o)
  );

  hek_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .train_status_i(train_status),
      .probe_events_i(probe_events),
      .ec_status_i   (ec_status),
      .agc_code_i    (agc_code),
      .dc_i          (dc),
      .mse_i         (mse),
      .ec_coef_i     (ec_coef),
      .ffe_coef_i    (ffe_coef),
      .dfe_coef_i    (dfe_coef),
      .tail_gain_i   (tail_gain),
      .cfg_o         (cfg),
      .cmd_o         (cmd),
      .coef_req_o    (coef_req),
      .irq_o         (irq_o)
  );

  `HEK_ASSERT_KNOWN(a_dac_known, {dac_strobe_o, dac_symbol_o})
  `HEK_ASSERT_KNOWN(a_pcs_known, {pcs_tx_req_o, pcs_rx_valid_o})
  `HEK_ASSERT_KNOWN(a_apb_known, {pready_o, pslverr_o})
  `HEK_ASSERT(a_dac_pam3, dac_symbol_o != 2'b10)
  `HEK_ASSERT(a_rx_pam3, !pcs_rx_valid_o || pcs_rx_symbol_o != 2'b10)

endmodule
