# M29 (Booth step also in the update cycle of hek_timing) matches the original hek_timing at its ports, from reset
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
!python3 dv/mutants/mutate.py apply M29 mutant
read_slang -D SYNTHESIS -I rtl rtl/hek_pkg.sv rtl/hek_timing.sv --top hek_timing
rename hek_timing hek_timing_gold
expose hek_timing_gold/w:early_q hek_timing_gold/w:middle_q hek_timing_gold/w:count_q hek_timing_gold/w:multiplicand_q hek_timing_gold/w:high_q hek_timing_gold/w:low_q hek_timing_gold/w:booth_prev_q hek_timing_gold/w:run_q hek_timing_gold/w:gain_q hek_timing_gold/w:ki_shift_q hek_timing_gold/w:integ_q hek_timing_gold/w:pacc_q hek_timing_gold/w:loop_wait_q hek_timing_gold/w:loop_armed_q hek_timing_gold/w:loop_dir_q hek_timing_gold/w:request_q hek_timing_gold/w:request_dir_q hek_timing_gold/w:armed_q hek_timing_gold/w:dir_q
read_slang -D SYNTHESIS -I mutant mutant/hek_pkg.sv mutant/hek_timing.sv --top hek_timing
rename hek_timing hek_timing_gate
expose hek_timing_gate/w:early_q hek_timing_gate/w:middle_q hek_timing_gate/w:count_q hek_timing_gate/w:multiplicand_q hek_timing_gate/w:high_q hek_timing_gate/w:low_q hek_timing_gate/w:booth_prev_q hek_timing_gate/w:run_q hek_timing_gate/w:gain_q hek_timing_gate/w:ki_shift_q hek_timing_gate/w:integ_q hek_timing_gate/w:pacc_q hek_timing_gate/w:loop_wait_q hek_timing_gate/w:loop_armed_q hek_timing_gate/w:loop_dir_q hek_timing_gate/w:request_q hek_timing_gate/w:request_dir_q hek_timing_gate/w:armed_q hek_timing_gate/w:dir_q
read_slang -D SYNTHESIS -I rtl rtl/hek_pkg.sv hek_timing_equiv.sv --top hek_timing_equiv
prep -flatten -top hek_timing_equiv
memory_map
opt_clean
setundef -undriven -init -zero

[files]
rtl rtl
dv/mutants/mutate.py dv/mutants/mutate.py
dv/mutants/mutants.tsv dv/mutants/mutants.tsv
dv/mutants/operators.txt dv/mutants/operators.txt

[file hek_timing_equiv.sv]
// Original and mutated hek_timing side by side, reset together
module hek_timing_equiv
  import hek_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input hek_slot_t    slot_i,
    input hek_ctl_t     ctl_i,
    input hek_cfg_t     cfg_i,
    input hek_cmd_t     cmd_i,
    input hek_rsample_t eq_i
);

  // registers the Booth step leaves alone
  typedef struct packed {
    logic [EqWidth-1:0] early;
    logic [EqWidth-1:0] middle;
    logic [2:0]         count;
    logic [EqWidth:0]   multiplicand;
    logic               run;
    logic [3:0]         gain;
    logic [3:0]         ki_shift;
    logic [21:0]        integ;
    logic [31:0]        pacc;
    logic               loop_wait;
    logic               loop_armed;
    logic               loop_dir;
    logic               request;
    logic               request_dir;
    logic               armed;
    logic               dir;
  } loop_state_t;

  // registers the Booth step writes
  typedef struct packed {
    logic [EqWidth:0]   high;
    logic [EqWidth-1:0] low;
    logic               booth_prev;
  } booth_state_t;

  typedef struct packed {
    logic step;
    logic dir;
  } outputs_t;

  outputs_t     gold;
  outputs_t     gate;
  loop_state_t  gold_loop;
  loop_state_t  gate_loop;
  booth_state_t gold_booth;
  booth_state_t gate_booth;
  logic         started_q = 1'b0;

  hek_timing_gold u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_i),
      .ctl_i         (ctl_i),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .eq_i          (eq_i),
      .pi_step_o     (gold.step),
      .pi_dir_o      (gold.dir),
      .early_q       (gold_loop.early),
      .middle_q      (gold_loop.middle),
      .count_q       (gold_loop.count),
      .multiplicand_q(gold_loop.multiplicand),
      .high_q        (gold_booth.high),
      .low_q         (gold_booth.low),
      .booth_prev_q  (gold_booth.booth_prev),
      .run_q         (gold_loop.run),
      .gain_q        (gold_loop.gain),
      .ki_shift_q    (gold_loop.ki_shift),
      .integ_q       (gold_loop.integ),
      .pacc_q        (gold_loop.pacc),
      .loop_wait_q   (gold_loop.loop_wait),
      .loop_armed_q  (gold_loop.loop_armed),
      .loop_dir_q    (gold_loop.loop_dir),
      .request_q     (gold_loop.request),
      .request_dir_q (gold_loop.request_dir),
      .armed_q       (gold_loop.armed),
      .dir_q         (gold_loop.dir)
  );

  hek_timing_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_i),
      .ctl_i         (ctl_i),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .eq_i          (eq_i),
      .pi_step_o     (gate.step),
      .pi_dir_o      (gate.dir),
      .early_q       (gate_loop.early),
      .middle_q      (gate_loop.middle),
      .count_q       (gate_loop.count),
      .multiplicand_q(gate_loop.multiplicand),
      .high_q        (gate_booth.high),
      .low_q         (gate_booth.low),
      .booth_prev_q  (gate_booth.booth_prev),
      .run_q         (gate_loop.run),
      .gain_q        (gate_loop.gain),
      .ki_shift_q    (gate_loop.ki_shift),
      .integ_q       (gate_loop.integ),
      .pacc_q        (gate_loop.pacc),
      .loop_wait_q   (gate_loop.loop_wait),
      .loop_armed_q  (gate_loop.loop_armed),
      .loop_dir_q    (gate_loop.loop_dir),
      .request_q     (gate_loop.request),
      .request_dir_q (gate_loop.request_dir),
      .armed_q       (gate_loop.armed),
      .dir_q         (gate_loop.dir)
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

  // The extra step only writes the product registers in the cycle that reads them, and the
  // next symbol loads them again before any read, so they match whenever a product is running.
  a_same_loop_state :
  assert property (@(posedge clk_i) gold_loop == gate_loop);

  a_same_product :
  assert property (@(posedge clk_i) gold_loop.count == '0 || gold_booth == gate_booth);

endmodule
