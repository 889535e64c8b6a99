# M22 (eq_flag_q resets to 1 in hek_probe) matches the original hek_probe at its ports, from reset
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
!python3 dv/mutants/mutate.py apply M22 mutant
read_slang -D SYNTHESIS -I rtl rtl/hek_pkg.sv rtl/hek_probe.sv --top hek_probe
rename hek_probe hek_probe_gold
expose hek_probe_gold/w:strobe_phase_q hek_probe_gold/w:slot_start_q hek_probe_gold/w:slot_cycle_q hek_probe_gold/w:quiet_cycles_q hek_probe_gold/w:gap_armed_q hek_probe_gold/w:pair_armed_q hek_probe_gold/w:spacing_pending_q hek_probe_gold/w:cmd_pending_q hek_probe_gold/w:cmd_stop_q hek_probe_gold/w:cmd_wait_q hek_probe_gold/w:phase_q hek_probe_gold/w:cause_q hek_probe_gold/w:retries_q hek_probe_gold/w:slot_index_q hek_probe_gold/w:timer_q hek_probe_gold/w:count_q hek_probe_gold/w:quiet_fresh_q hek_probe_gold/w:settling_q hek_probe_gold/w:measuring_q hek_probe_gold/w:restart_slot_q hek_probe_gold/w:conv_latency_q hek_probe_gold/w:role_q hek_probe_gold/w:energy_pending_q hek_probe_gold/w:energy_over_q hek_probe_gold/w:eq_pending_q hek_probe_gold/w:eq_flag_q hek_probe_gold/w:eq_gate_q hek_probe_gold/w:eq_window_q hek_probe_gold/w:gate_wait_q hek_probe_gold/w:gate_expired_q hek_probe_gold/w:attempt_start_q hek_probe_gold/w:converge_start_q hek_probe_gold/w:energy_restart_q hek_probe_gold/w:events_q hek_probe_gold/w:pn_q hek_probe_gold/w:backoff_q hek_probe_gold/w:pcs_tx_req_q hek_probe_gold/w:dac_strobe_q hek_probe_gold/w:dac_symbol_q
read_slang -D SYNTHESIS -I mutant mutant/hek_pkg.sv mutant/hek_probe.sv --top hek_probe
rename hek_probe hek_probe_gate
expose hek_probe_gate/w:strobe_phase_q hek_probe_gate/w:slot_start_q hek_probe_gate/w:slot_cycle_q hek_probe_gate/w:quiet_cycles_q hek_probe_gate/w:gap_armed_q hek_probe_gate/w:pair_armed_q hek_probe_gate/w:spacing_pending_q hek_probe_gate/w:cmd_pending_q hek_probe_gate/w:cmd_stop_q hek_probe_gate/w:cmd_wait_q hek_probe_gate/w:phase_q hek_probe_gate/w:cause_q hek_probe_gate/w:retries_q hek_probe_gate/w:slot_index_q hek_probe_gate/w:timer_q hek_probe_gate/w:count_q hek_probe_gate/w:quiet_fresh_q hek_probe_gate/w:settling_q hek_probe_gate/w:measuring_q hek_probe_gate/w:restart_slot_q hek_probe_gate/w:conv_latency_q hek_probe_gate/w:role_q hek_probe_gate/w:energy_pending_q hek_probe_gate/w:energy_over_q hek_probe_gate/w:eq_pending_q hek_probe_gate/w:eq_flag_q hek_probe_gate/w:eq_gate_q hek_probe_gate/w:eq_window_q hek_probe_gate/w:gate_wait_q hek_probe_gate/w:gate_expired_q hek_probe_gate/w:attempt_start_q hek_probe_gate/w:converge_start_q hek_probe_gate/w:energy_restart_q hek_probe_gate/w:events_q hek_probe_gate/w:pn_q hek_probe_gate/w:backoff_q hek_probe_gate/w:pcs_tx_req_q hek_probe_gate/w:dac_strobe_q hek_probe_gate/w:dac_symbol_q
read_slang -D SYNTHESIS -I rtl rtl/hek_pkg.sv hek_probe_equiv.sv --top hek_probe_equiv
prep -flatten -top hek_probe_equiv
memory_map
opt_clean
setundef -undriven -init -zero

[files]
rtl rtl
dv/mutants/mutate.py dv/mutants/mutate.py
dv/mutants/mutants.tsv dv/mutants/mutants.tsv
dv/mutants/operators.txt dv/mutants/operators.txt

[file hek_probe_equiv.sv]
// Original and mutated hek_probe side by side, reset together
module hek_probe_equiv
  import hek_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic adc_strobe_i,
    input hek_cfg_t cfg_i,
    input hek_cmd_t cmd_i,
    input hek_energy_t energy_i,
    input hek_ec_status_t ec_status_i,
    input hek_eq_status_t eq_status_i,
    input logic [MseWidth-1:0] mse_i,
    input logic [1:0] pcs_tx_symbol_i
);

  // registers the reset value of eq_flag_q leaves alone
  typedef struct packed {
    logic strobe_phase;
    logic slot_start;
    logic [3:0] slot_cycle;
    logic [4:0] quiet_cycles;
    logic gap_armed;
    logic pair_armed;
    logic spacing_pending;
    logic cmd_pending;
    logic cmd_stop;
    logic [3:0] cmd_wait;
    logic [3:0] phase;
    logic [2:0] cause;
    logic [1:0] retries;
    logic [15:0] slot_index;
    logic [17:0] timer;
    logic [15:0] count;
    logic quiet_fresh;
    logic settling;
    logic measuring;
    logic restart_slot;
    logic [2:0] conv_latency;
    logic role;
    logic energy_pending;
    logic energy_over;
    logic eq_pending;
    logic eq_gate;
    logic eq_window;
    logic gate_wait;
    logic gate_expired;
    logic attempt_start;
    logic converge_start;
    logic energy_restart;
    logic [7:0] events;
    logic [14:0] pn;
    logic [15:0] backoff;
    logic pcs_tx_req;
    logic dac_strobe;
    logic [1:0] dac_symbol;
  } probe_state_t;

  typedef struct packed {
    hek_slot_t slot;
    hek_ctl_t ctl;
    hek_tx_t tx;
    logic dac_strobe;
    logic [1:0] dac_symbol;
    logic pcs_tx_req;
    hek_train_status_t status;
    hek_irq_t events;
    logic mse_below;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  probe_state_t gold_state;
  probe_state_t gate_state;
  logic gold_flag;
  logic gate_flag;
  logic started_q = 1'b0;

  hek_probe_gold u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .adc_strobe_i(adc_strobe_i),
      .cfg_i(cfg_i),
      .cmd_i(cmd_i),
      .energy_i(energy_i),
      .ec_status_i(ec_status_i),
      .eq_status_i(eq_status_i),
      .mse_i(mse_i),
      .pcs_tx_symbol_i(pcs_tx_symbol_i),
      .slot_o(gold.slot),
      .ctl_o(gold.ctl),
      .tx_o(gold.tx),
      .dac_strobe_o(gold.dac_strobe),
      .dac_symbol_o(gold.dac_symbol),
      .pcs_tx_req_o(gold.pcs_tx_req),
      .status_o(gold.status),
      .events_o(gold.events),
      .mse_below_o(gold.mse_below),
      .strobe_phase_q(gold_state.strobe_phase),
      .slot_start_q(gold_state.slot_start),
      .slot_cycle_q(gold_state.slot_cycle),
      .quiet_cycles_q(gold_state.quiet_cycles),
      .gap_armed_q(gold_state.gap_armed),
      .pair_armed_q(gold_state.pair_armed),
      .spacing_pending_q(gold_state.spacing_pending),
      .cmd_pending_q(gold_state.cmd_pending),
      .cmd_stop_q(gold_state.cmd_stop),
      .cmd_wait_q(gold_state.cmd_wait),
      .phase_q(gold_state.phase),
      .cause_q(gold_state.cause),
      .retries_q(gold_state.retries),
      .slot_index_q(gold_state.slot_index),
      .timer_q(gold_state.timer),
      .count_q(gold_state.count),
      .quiet_fresh_q(gold_state.quiet_fresh),
      .settling_q(gold_state.settling),
      .measuring_q(gold_state.measuring),
      .restart_slot_q(gold_state.restart_slot),
      .conv_latency_q(gold_state.conv_latency),
      .role_q(gold_state.role),
      .energy_pending_q(gold_state.energy_pending),
      .energy_over_q(gold_state.energy_over),
      .eq_pending_q(gold_state.eq_pending),
      .eq_flag_q(gold_flag),
      .eq_gate_q(gold_state.eq_gate),
      .eq_window_q(gold_state.eq_window),
      .gate_wait_q(gold_state.gate_wait),
      .gate_expired_q(gold_state.gate_expired),
      .attempt_start_q(gold_state.attempt_start),
      .converge_start_q(gold_state.converge_start),
      .energy_restart_q(gold_state.energy_restart),
      .events_q(gold_state.events),
      .pn_q(gold_state.pn),
      .backoff_q(gold_state.backoff),
      .pcs_tx_req_q(gold_state.pcs_tx_req),
      .dac_strobe_q(gold_state.dac_strobe),
      .dac_symbol_q(gold_state.dac_symbol)
  );

  hek_probe_gate u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .adc_strobe_i(adc_strobe_i),
      .cfg_i(cfg_i),
      .cmd_i(cmd_i),
      .energy_i(energy_i),
      .ec_status_i(ec_status_i),
      .eq_status_i(eq_status_i),
      .mse_i(mse_i),
      .pcs_tx_symbol_i(pcs_tx_symbol_i),
      .slot_o(gate.slot),
      .ctl_o(gate.ctl),
      .tx_o(gate.tx),
      .dac_strobe_o(gate.dac_strobe),
      .dac_symbol_o(gate.dac_symbol),
      .pcs_tx_req_o(gate.pcs_tx_req),
      .status_o(gate.status),
      .events_o(gate.events),
      .mse_below_o(gate.mse_below),
      .strobe_phase_q(gate_state.strobe_phase),
      .slot_start_q(gate_state.slot_start),
      .slot_cycle_q(gate_state.slot_cycle),
      .quiet_cycles_q(gate_state.quiet_cycles),
      .gap_armed_q(gate_state.gap_armed),
      .pair_armed_q(gate_state.pair_armed),
      .spacing_pending_q(gate_state.spacing_pending),
      .cmd_pending_q(gate_state.cmd_pending),
      .cmd_stop_q(gate_state.cmd_stop),
      .cmd_wait_q(gate_state.cmd_wait),
      .phase_q(gate_state.phase),
      .cause_q(gate_state.cause),
      .retries_q(gate_state.retries),
      .slot_index_q(gate_state.slot_index),
      .timer_q(gate_state.timer),
      .count_q(gate_state.count),
      .quiet_fresh_q(gate_state.quiet_fresh),
      .settling_q(gate_state.settling),
      .measuring_q(gate_state.measuring),
      .restart_slot_q(gate_state.restart_slot),
      .conv_latency_q(gate_state.conv_latency),
      .role_q(gate_state.role),
      .energy_pending_q(gate_state.energy_pending),
      .energy_over_q(gate_state.energy_over),
      .eq_pending_q(gate_state.eq_pending),
      .eq_flag_q(gate_flag),
      .eq_gate_q(gate_state.eq_gate),
      .eq_window_q(gate_state.eq_window),
      .gate_wait_q(gate_state.gate_wait),
      .gate_expired_q(gate_state.gate_expired),
      .attempt_start_q(gate_state.attempt_start),
      .converge_start_q(gate_state.converge_start),
      .energy_restart_q(gate_state.energy_restart),
      .events_q(gate_state.events),
      .pn_q(gate_state.pn),
      .backoff_q(gate_state.backoff),
      .pcs_tx_req_q(gate_state.pcs_tx_req),
      .dac_strobe_q(gate_state.dac_strobe),
      .dac_symbol_q(gate_state.dac_symbol)
  );

  // reset in the first cycle
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  a_same_outputs :
  assert property (@(posedge clk_i) gold == gate);

  a_same_state :
  assert property (@(posedge clk_i) gold_state == gate_state);

  // The flag register loads every cycle out of reset and is read only while a report is
  // pending, so the two copies can differ only where nothing reads them.
  a_same_flag :
  assert property (@(posedge clk_i) !gold_state.eq_pending || gold_flag == gate_flag);

endmodule
