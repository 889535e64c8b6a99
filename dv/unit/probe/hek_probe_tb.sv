// Unit testbench of hek_probe
`timescale 1ns / 1ps

module hek_probe_tb;
  import hek_pkg::*;

  localparam longint BlockPairs = 64;
  localparam longint TimeoutUnit = 1024;
  localparam longint LossCycles = 32;
  // the command pulse comes one cycle after its write completes, and the 12 cycles count
  // from the write
  localparam longint CmdCycles = 11;
  localparam longint AttemptToLoad = 32863;
  localparam longint CheckBase = 32891;

  typedef struct {
    longint cycle;
    longint slot;
    int slot_cycle;
    hek_phase_e phase;
  } change_t;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic adc_strobe;
  hek_cfg_t cfg;
  hek_cmd_t cmd;
  hek_energy_t energy;
  hek_ec_status_t ec_status;
  hek_eq_status_t eq_status;
  logic [MseWidth-1:0] mse;
  logic [1:0] pcs_sym;
  hek_slot_t slot;
  hek_ctl_t ctl;
  hek_tx_t tx;
  logic dac_strobe;
  logic [1:0] dac_symbol;
  logic pcs_req;
  hek_train_status_t status;
  hek_irq_t events;
  logic mse_below;

  hek_probe dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_strobe_i   (adc_strobe),
      .cfg_i          (cfg),
      .cmd_i          (cmd),
      .energy_i       (energy),
      .ec_status_i    (ec_status),
      .eq_status_i    (eq_status),
      .mse_i          (mse),
      .pcs_tx_symbol_i(pcs_sym),
      .slot_o         (slot),
      .ctl_o          (ctl),
      .tx_o           (tx),
      .dac_strobe_o   (dac_strobe),
      .dac_symbol_o   (dac_symbol),
      .pcs_tx_req_o   (pcs_req),
      .status_o       (status),
      .events_o       (events),
      .mse_below_o    (mse_below)
  );

  // Checking and random numbers

  int errors = 0;
  longint checks = 0;
  int unsigned rng_state = 32'h1234_5678;
  string test_name;

  longint cyc;
  longint tb_slot;

  function automatic void report_error(string what);
    errors++;
    $display("ERROR %s: cycle %0d slot %0d: %s", test_name, cyc, tb_slot, what);
    if (errors >= 10) begin
      $fatal(1, "too many errors");
    end
  endfunction

  `define CHECK(ok, what) \
  begin \
    checks++; \
    if (!(ok)) report_error(what); \
  end

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Independent generators written from the specification

  function automatic int pn_feedback(int state);
    int top;
    top = ((state >> 14) & 1) ^ ((state >> 13) & 1);
    return (state == 0) ? 1 : top;
  endfunction

  function automatic int backoff_step(int state);
    int fb;
    fb = ((state >> 15) ^ (state >> 14) ^ (state >> 12) ^ (state >> 3)) & 1;
    if (state == 0) fb = 1;
    return ((state << 1) | fb) & 32'hFFFF;
  endfunction

  // Stimulus knobs

  bit strobes_on;
  bit random_gaps;
  int forced_gaps[$];
  int next_gap;
  int since_strobe;
  int last_gap;

  longint energy_loud_block;  // block number after the last restart that is over the threshold
  bit energy_all_loud;
  longint energy_shift;  // slots between an energy restart and the stand-in's first block
  bit quiet_pattern[$];  // loudness of the QUIET blocks after a restart, when not empty
  bit quiet_pattern_rest;  // loudness of the QUIET blocks past the pattern
  longint hold_first_loud;  // first loud block of HOLD, 0 for a silent peer
  longint hold_quiet_block;  // a quiet block among the loud ones of HOLD
  bit ec_clip;
  longint eq_bad_index;  // CONVERGE symbol index (from m_c) that is bad
  bit eq_all_bad;
  longint eq_loss_index;  // DATA symbol index (from the first DATA slot) that reports loss
  longint eq_gate_from;  // CONVERGE symbol index from which mse is below GATE_THR
  bit pair_reset_request;

  // Monitor state

  longint tb_scyc;
  bit tb_pair;
  bit tb_slot_end_prev;
  hek_phase_e phase_prev;
  hek_phase_e slot_phase[4];
  change_t changes[$];
  longint slot_start_cycles[$];

  // strobe spacing reference
  bit gap_armed;
  bit pair_armed;
  longint last_strobe_cycle;
  longint last_pair_cycle;
  longint silent_run;
  longint violations;
  longint last_violation_cycle;
  longint loss_cycle;

  // TX reference
  bit launch_prev;
  hek_phase_e launch_phase;
  logic [1:0] dac_symbol_prev;
  logic [1:0] pcs_taken[$];
  longint pn_state;
  longint pn_seed_sampled;
  longint attempt_slot;
  bit attempt_active;
  longint launch_slot;
  int lead_in[96];
  longint period_sum;
  longint period_checked;
  longint pcs_sent;
  longint pn_sent;

  // attempt settings sampled at QUIET entry
  hek_cfg_t cfg_prev;
  logic [LatencyWidth-1:0] latency_sampled;
  logic role_sampled;

  // backoff LFSR reference
  longint tb_backoff;
  longint backoff_prev_cycle;
  longint backoff_end_slot;

  // energy and equalizer stand-ins
  longint energy_base;
  bit energy_due;
  longint energy_block;
  longint energy_cycle;
  longint energy_reports;
  longint restart_slots[$];
  bit eq_due;
  longint eq_cycle;
  hek_eq_status_t eq_next;
  bit eq_gate_next;
  longint converge_slot;
  longint data_slot;

  // events
  longint event_count[8];

  // scenario hooks
  event monitor_done;
  // flops held in reset from time zero see no edge before the first clock
  bit first_edge_done = 1'b0;
  change_t last_change;
  bit strobe_now;
  bit strobe_phase_now;
  longint last_cmd_cycle;
  longint spacing_fail_slot;
  bit spacing_wait_end;

  task automatic clear_monitor();
    cyc = 0;
    tb_slot = 0;
    tb_scyc = 15;
    tb_pair = 1'b0;
    tb_slot_end_prev = 1'b0;
    phase_prev = PhIdle;
    foreach (slot_phase[i]) slot_phase[i] = PhIdle;
    changes.delete();
    slot_start_cycles.delete();
    gap_armed = 1'b0;
    pair_armed = 1'b0;
    silent_run = 0;
    violations = 0;
    last_violation_cycle = -1;
    loss_cycle = -1;
    launch_prev = 1'b0;
    launch_phase = PhIdle;
    dac_symbol_prev = 2'b00;
    pcs_taken.delete();
    attempt_active = 1'b0;
    period_checked = 0;
    latency_sampled = CfgReset.conv_latency;
    role_sampled = CfgReset.role;
    pn_seed_sampled = CfgReset.pn_seed;
    tb_backoff = CfgReset.backoff_seed;
    backoff_prev_cycle = tb_backoff;
    backoff_end_slot = -1;
    energy_base = 0;
    energy_due = 1'b0;
    restart_slots.delete();
    eq_due = 1'b0;
    converge_slot = -1;
    data_slot = -1;
    foreach (event_count[i]) event_count[i] = 0;
    strobe_now = 1'b0;
    last_cmd_cycle = -1;
    spacing_fail_slot = -1;
    spacing_wait_end = 1'b0;
  endtask

  // Strobe engine, energy and equalizer stand-ins, PCS source

  function automatic int draw_gap();
    int gap;
    if (forced_gaps.size() > 0) begin
      return forced_gaps.pop_front();
    end
    if (!random_gaps) begin
      return 5;
    end
    // every two consecutive gaps stay within 9 to 11 cycles
    do begin
      gap = 4 + int'(rnd() % 3);
    end while ((last_gap >= 4) && (last_gap <= 6) &&
               ((gap + last_gap < 9) || (gap + last_gap > 11)));
    return gap;
  endfunction

  // a separate generator, so that the other stand-ins draw as before
  function automatic logic [MseWidth-1:0] mse_for_gate(bit below);
    longint thr = longint'(cfg.gate_thr);
    if (below && thr > 0) return MseWidth'(longint'($urandom()) % thr);
    return MseWidth'(thr + longint'($urandom()) % ((longint'(1) << MseWidth) - thr));
  endfunction

  function automatic logic [1:0] draw_pcs();
    int pick;
    pick = int'(rnd() % 8);
    if (pick == 0) return 2'b10;
    if (pick < 3) return 2'b00;
    if (pick < 6) return 2'b01;
    return 2'b11;
  endfunction

  function automatic hek_energy_t energy_value(int block);
    hek_energy_t result;
    logic [15:0] limit;
    bit loud;
    limit = (ctl.phase == PhQuiet) ? cfg.quiet_thr : cfg.resid_thr;
    if (ctl.phase == PhHold) begin
      loud = hold_loud(block);
    end else if ((ctl.phase == PhQuiet) && (quiet_pattern.size() > 0)) begin
      loud = quiet_loud(block);
    end else begin
      loud = energy_all_loud || (block == energy_loud_block);
    end
    result.valid = 1'b1;
    result.value = EnergyWidth'(limit);
    if (loud) begin
      result.value = EnergyWidth'(limit) + 1;
    end
    return result;
  endfunction

  function automatic bit hold_loud(longint block);
    return (hold_first_loud > 0) && (block >= hold_first_loud) && (block != hold_quiet_block);
  endfunction

  function automatic bit quiet_loud(longint block);
    return (block <= quiet_pattern.size()) ? quiet_pattern[block-1] : quiet_pattern_rest;
  endfunction

  // Monitor: samples the cycle that ends at this edge, then drives the next one.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (first_edge_done) begin
        `CHECK(!dac_strobe && dac_symbol == 2'b00 && !pcs_req, "TX outputs low in reset");
        `CHECK(ctl.phase == PhIdle && status.cause == CauseNone && status.retries_left == 0,
               "status at reset values");
        `CHECK(!slot.slot_start && !ctl.attempt_start && !ctl.energy_restart, "no pulses in reset");
      end
    end else begin
      monitor_cycle();
    end
    first_edge_done = 1'b1;
    ->monitor_done;
  end

  task automatic monitor_cycle();
    hek_phase_e ph;
    bit slot_start_now;
    bit slot_end_now;
    bit checked;
    bit violation;
    bit exp_req;
    logic [1:0] exp_symbol;
    int fb;
    int next_scyc;
    longint attempt_index;

    cyc++;
    ph = ctl.phase;

    // pairing restarts at QUIET entry
    if ((ph == PhQuiet) && (phase_prev != PhQuiet)) begin
      tb_pair = 1'b0;
      latency_sampled = cfg_prev.conv_latency;
      role_sampled = cfg_prev.role;
      pn_seed_sampled = cfg_prev.pn_seed;
    end
    if (pair_reset_request) begin
      tb_pair = 1'b0;
      pair_reset_request = 1'b0;
    end

    // slot timing
    slot_start_now = tb_slot_end_prev;
    if (slot_start_now) begin
      tb_slot++;
      tb_scyc = 0;
      slot_start_cycles.push_back(cyc);
      if (slot_start_cycles.size() > 8) void'(slot_start_cycles.pop_front());
      slot_phase[tb_slot%4] = ph;
    end else if (tb_scyc < 15) begin
      tb_scyc++;
    end
    `CHECK(slot.strobe == adc_strobe, "slot strobe follows the ADC strobe");
    `CHECK(slot.slot_start == slot_start_now, $sformatf(
           "slot_start %0d, expected %0d", slot.slot_start, slot_start_now));
    `CHECK(slot.slot_cycle == 4'(tb_scyc), $sformatf(
           "slot_cycle %0d, expected %0d", slot.slot_cycle, tb_scyc));
    if (adc_strobe) begin
      `CHECK(slot.phase == tb_pair, $sformatf("strobe phase %0d, expected %0d", slot.phase, tb_pair
             ));
    end
    slot_end_now = adc_strobe && tb_pair;

    // phase log
    if (ph != phase_prev) begin
      changes.push_back('{cyc, tb_slot, tb_scyc, ph});
    end
    if (ph == PhConverge && phase_prev != PhConverge) converge_slot = tb_slot;
    if (ph == PhData && phase_prev != PhData) data_slot = tb_slot;

    // strobe spacing reference
    checked   = (ph != PhIdle) && (ph != PhFail);
    violation = 1'b0;
    if (!checked) begin
      gap_armed  = 1'b0;
      pair_armed = 1'b0;
      silent_run = 0;
    end else if (adc_strobe) begin
      if (gap_armed && ((cyc - last_strobe_cycle < 4) || (cyc - last_strobe_cycle > 6))) begin
        violation = 1'b1;
      end
      if (tb_pair && pair_armed
          && ((cyc - last_pair_cycle < 9) || (cyc - last_pair_cycle > 11))) begin
        violation = 1'b1;
      end
      gap_armed = 1'b1;
      last_strobe_cycle = cyc;
      if (tb_pair) begin
        pair_armed = 1'b1;
        last_pair_cycle = cyc;
      end
      silent_run = 0;
    end else begin
      silent_run++;
      if (silent_run == LossCycles) loss_cycle = cyc + 1;
    end
    `CHECK(events.strobe_err == violation, $sformatf(
           "strobe_err %0d, expected %0d", events.strobe_err, violation));
    if (violation) begin
      violations++;
      last_violation_cycle = cyc;
      if (spacing_fail_slot < 0 && !spacing_wait_end) spacing_wait_end = 1'b1;
    end
    // a violation acts at the next slot start
    if (spacing_wait_end && slot_end_now) begin
      spacing_fail_slot = tb_slot + 1;
      spacing_wait_end  = 1'b0;
    end
    strobe_now = adc_strobe;
    strobe_phase_now = tb_pair;
    if (cmd.start || cmd.stop) last_cmd_cycle = cyc;

    // control pulses and the slot index
    `CHECK(ctl.attempt_start == (slot_start_now && ph == PhProbe && phase_prev != PhProbe),
           "attempt_start at the first PROBE slot");
    `CHECK(ctl.converge_start == (slot_start_now && ph == PhConverge && phase_prev != PhConverge),
           "converge_start at the first CONVERGE slot");
    if (ctl.energy_restart) begin
      `CHECK(slot_start_now && (ph inside {PhQuiet, PhLoad, PhHold}),
             "energy_restart in slot cycle 0");
      restart_slots.push_back(tb_slot);
    end
    if (ctl.attempt_start) begin
      attempt_active = 1'b1;
      attempt_slot = tb_slot;
      pn_state = pn_seed_sampled;
      period_sum = 0;
    end
    if (attempt_active) begin
      attempt_index = tb_slot - attempt_slot;
      if (attempt_index > 65535) attempt_index = 65535;
      `CHECK(ctl.slot_index == 16'(attempt_index), $sformatf(
             "slot_index %0d, expected %0d", ctl.slot_index, attempt_index));
    end
    `CHECK(ctl.conv_latency == latency_sampled && ctl.role == role_sampled,
           "latency and role sampled at QUIET entry");
    `CHECK(status.phase == ph, "status phase");

    // PCS request, DAC strobe and symbol
    exp_req = (tb_scyc == 1) && (ph == PhConverge || ph == PhData);
    `CHECK(pcs_req == exp_req, $sformatf("pcs_tx_req %0d, expected %0d", pcs_req, exp_req));
    `CHECK(events.tx_code == (pcs_req && pcs_sym == 2'b10), "TX_CODE with a taken 2'b10");
    `CHECK(dac_strobe == launch_prev, $sformatf(
           "dac_strobe %0d, expected %0d", dac_strobe, launch_prev));
    `CHECK(tx.valid == dac_strobe && tx.symbol == dac_symbol, "tx_o mirrors the DAC port");
    if (dac_strobe) begin
      case (launch_phase)
        PhProbe, PhCorrelate, PhLoad: begin
          fb = pn_feedback(pn_state);
          exp_symbol = (fb != 0) ? 2'b01 : 2'b11;
          pn_state = ((pn_state << 1) | fb) & 32'h7FFF;
          attempt_index = launch_slot - attempt_slot;
          if (attempt_index < 96) begin
            lead_in[attempt_index] = fb;
          end else if (attempt_index >= 32767 && attempt_index <= 32862) begin
            `CHECK(lead_in[attempt_index-32767] == fb, "PN repeats after 32,767 symbols");
          end
          if (attempt_index >= 96 && attempt_index <= 32862) begin
            period_sum += (fb != 0) ? 1 : -1;
          end
          if (attempt_index == 32862) begin
            `CHECK(period_sum == 1, $sformatf("PN period sums to %0d, expected +1", period_sum));
            period_checked++;
          end
          pn_sent++;
        end
        PhConverge, PhData: begin
          if (pcs_taken.size() == 0) begin
            `CHECK(1'b0, "DAC strobe in a PCS slot without a taken symbol");
            exp_symbol = 2'b00;
          end else begin
            exp_symbol = pcs_taken.pop_front();
            if (exp_symbol == 2'b10) exp_symbol = 2'b00;
          end
          pcs_sent++;
        end
        default: exp_symbol = 2'b00;
      endcase
      `CHECK(dac_symbol == exp_symbol, $sformatf(
             "DAC symbol %b, expected %b in phase %s", dac_symbol, exp_symbol, launch_phase.name()
             ));
    end else begin
      `CHECK(dac_symbol == dac_symbol_prev, "DAC symbol held between strobes");
    end
    if (pcs_req) begin
      pcs_taken.push_back(pcs_sym);
      pcs_sym <= draw_pcs();
    end
    launch_prev = (tb_scyc == 1);
    launch_phase = ph;
    launch_slot = tb_slot;
    dac_symbol_prev = dac_symbol;

    // backoff LFSR reference, a slave's BACKOFF lasts one slot
    if ((ph == PhBackoff) && (phase_prev != PhBackoff)) begin
      backoff_end_slot = tb_slot
          + longint'(backoff_prev_cycle & ((1 << cfg_prev.backoff_width) - 1))
          * longint'(cfg_prev.backoff_unit) + 1;
      if (role_sampled) backoff_end_slot = tb_slot + 1;
    end
    backoff_prev_cycle = tb_backoff;
    if (cmd.seed_load) begin
      tb_backoff = cfg.backoff_seed;
    end else if (slot_end_now) begin
      tb_backoff = backoff_step(tb_backoff);
    end

    // events
    for (int i = 0; i < 8; i++) begin
      if (events[i]) event_count[i]++;
    end
    `CHECK(!events.tdr_done && !events.coef_ready, "TDR_DONE and COEF_READY belong elsewhere");

    // energy stand-in: a block that ends with pair n reports in slot n + 1
    if (slot_start_now) begin
      if ((tb_slot > energy_base) && ((tb_slot - energy_base) % BlockPairs == 0)) begin
        energy_due   = 1'b1;
        energy_block = int'((tb_slot - energy_base) / BlockPairs);
        energy_cycle = 1 + int'(energy_reports % 8);
        energy_reports++;
      end
      if (ctl.energy_restart) energy_base = tb_slot + energy_shift;
    end

    // equalizer stand-in: symbol m reports in slot m + 2
    if (slot_start_now) begin
      hek_phase_e pair_phase;
      longint m;
      m = tb_slot - 2;
      pair_phase = slot_phase[m%4];
      eq_due = 1'b0;
      if ((converge_slot >= 0) && (m >= converge_slot)
          && (pair_phase == PhConverge || pair_phase == PhData)) begin
        eq_due = 1'b1;
        eq_cycle = 1 + int'(tb_slot % 8);
        eq_next.valid = 1'b1;
        eq_next.data = (pair_phase == PhData);
        eq_gate_next = (m - converge_slot) >= eq_gate_from;
        eq_next.window_end = ((m - converge_slot) % 256) == 255;
        if (pair_phase == PhConverge) begin
          eq_next.good = !eq_all_bad && (m - converge_slot != eq_bad_index);
          eq_next.loss = rnd() % 2;
        end else begin
          eq_next.good = rnd() % 2;
          eq_next.loss = (data_slot >= 0) && (m - data_slot == eq_loss_index);
        end
      end
    end

    // drive the next cycle
    next_scyc = slot_end_now ? 0 : ((tb_scyc < 15) ? tb_scyc + 1 : 15);
    energy <= '0;
    if (energy_due && !slot_end_now && (next_scyc == energy_cycle)) begin
      energy <= energy_value(energy_block);
      energy_due = 1'b0;
    end
    // the estimate is random outside the status cycle, and on the right side of GATE_THR in it
    eq_status <= '0;
    mse <= MseWidth'($urandom());
    if (eq_due && !slot_end_now && (next_scyc == eq_cycle)) begin
      eq_status <= eq_next;
      mse <= mse_for_gate(eq_gate_next);
      eq_due = 1'b0;
    end
    ec_status <= '0;
    ec_status.clip_over <= ec_clip;

    tb_slot_end_prev = slot_end_now;
    if (adc_strobe) tb_pair = !tb_pair;
    phase_prev = ph;
    cfg_prev   = cfg;
  endtask

  // the timing loop's judgment of each symbol against GATE_THR
  always @(negedge clk) begin
    if (rst_n) `CHECK(mse_below == (longint'(mse) < longint'(cfg.gate_thr)),
                      $sformatf("mse %0d against GATE_THR %0d: below %0b", mse, cfg.gate_thr, mse_below))
  end

  // strobe engine
  always @(posedge clk) begin
    if (!strobes_on) begin
      adc_strobe   <= 1'b0;
      since_strobe <= 0;
    end else if (since_strobe + 1 >= next_gap) begin
      adc_strobe   <= 1'b1;
      since_strobe <= 0;
      last_gap = next_gap;
      next_gap = draw_gap();
    end else begin
      adc_strobe   <= 1'b0;
      since_strobe <= since_strobe + 1;
    end
  end

  // Scenario helpers

  task automatic tick(longint n = 1);
    repeat (n) @(monitor_done);
  endtask

  task automatic command(bit start, bit stop);
    cmd.start <= start;
    cmd.stop  <= stop;
    tick();
    cmd.start <= 1'b0;
    cmd.stop  <= 1'b0;
    tick();
  endtask

  task automatic seed_load(logic [15:0] seed);
    cfg.backoff_seed <= seed;
    cmd.seed_load <= 1'b1;
    tick();
    cmd.seed_load <= 1'b0;
  endtask

  task automatic wait_slot(longint target);
    while (tb_slot < target) tick();
  endtask

  // returns after the monitor saw slot cycle "scyc" of slot "target", so a write lands one later
  task automatic wait_slot_cycle(longint target, int scyc);
    while ((tb_slot < target) || (tb_scyc != scyc)) tick();
  endtask

  task automatic wait_strobe(bit pair_phase);
    do tick(); while (!(strobe_now && strobe_phase_now == pair_phase));
  endtask

  task automatic next_change(output change_t change, input longint limit);
    longint waited;
    waited = 0;
    while (changes.size() == 0) begin
      tick();
      waited++;
      if (waited > limit) begin
        $fatal(1, "%s: no phase change within %0d cycles (phase %s)", test_name, limit,
               ctl.phase.name());
      end
    end
    change = changes.pop_front();
    last_change = change;
  endtask

  // first slot of a phase entered at the last change; a change between slot starts waits
  function automatic longint first_slot_of_last_change();
    return (last_change.slot_cycle == 0) ? last_change.slot : last_change.slot + 1;
  endfunction

  task automatic expect_change(hek_phase_e to, longint at_slot, string what);
    change_t change;
    next_change(change, (at_slot - tb_slot + 4) * 12 + 64);
    `CHECK(change.phase == to && change.slot == at_slot && change.slot_cycle == 0, $sformatf(
           "%s: phase %s at slot %0d cycle %0d, expected %s at slot %0d cycle 0",
           what,
           change.phase.name(),
           change.slot,
           change.slot_cycle,
           to.name(),
           at_slot));
  endtask

  task automatic expect_change_at_cycle(hek_phase_e to, longint at_cycle, string what);
    change_t change;
    next_change(change, at_cycle - cyc + 64);
    `CHECK(change.phase == to && change.cycle == at_cycle, $sformatf(
           "%s: phase %s at cycle %0d, expected %s at cycle %0d",
           what,
           change.phase.name(),
           change.cycle,
           to.name(),
           at_cycle));
  endtask

  // a command takes effect at the next slot start, or 12 cycles after it when none comes
  task automatic expect_command(hek_phase_e to, string what);
    change_t change;
    longint  due;
    next_change(change, 64);
    due = last_cmd_cycle + CmdCycles;
    foreach (slot_start_cycles[i]) begin
      if ((slot_start_cycles[i] > last_cmd_cycle) && (slot_start_cycles[i] < due)) begin
        due = slot_start_cycles[i];
      end
    end
    `CHECK(change.phase == to && change.cycle == due, $sformatf(
           "%s: phase %s at cycle %0d, expected %s at cycle %0d",
           what,
           change.phase.name(),
           change.cycle,
           to.name(),
           due));
  endtask

  task automatic expect_steady(longint cycles, string what);
    repeat (cycles) begin
      tick();
      if (changes.size() != 0) begin
        `CHECK(1'b0, $sformatf("%s: unexpected phase %s", what, changes[0].phase.name()));
        changes.delete();
      end
    end
  endtask

  task automatic expect_status(hek_phase_e ph, int retries, hek_cause_e cause, string what);
    `CHECK(status.phase == ph && status.retries_left == 2'(retries) && status.cause == cause,
           $sformatf(
           "%s: status %s/%0d/%s, expected %s/%0d/%s",
           what,
           status.phase.name(),
           status.retries_left,
           status.cause.name(),
           ph.name(),
           retries,
           cause.name()));
  endtask

  task automatic expect_events(longint snap[8], int link_up, int link_down, int attempt_failed,
                               int failed, string what);
    `CHECK(
        event_count[0] - snap[0] == link_up && event_count[1] - snap[1] == link_down
           && event_count[2] - snap[2] == attempt_failed && event_count[3] - snap[3] == failed,
        $sformatf(
        "%s: events up %0d down %0d attempt %0d failed %0d",
        what,
        event_count[0] - snap[0],
        event_count[1] - snap[1],
        event_count[2] - snap[2],
        event_count[3] - snap[3]));
  endtask

  // wait for the slot start at which a violation injected now must act
  task automatic wait_spacing(output longint fail_slot);
    longint waited;
    waited = 0;
    while (spacing_fail_slot < 0) begin
      tick();
      waited++;
      if (waited > 200) $fatal(1, "%s: injected spacing violation not seen", test_name);
    end
    fail_slot = spacing_fail_slot;
  endtask

  task automatic arm_spacing();
    spacing_fail_slot = -1;
    spacing_wait_end  = 1'b0;
  endtask

  task automatic stop_strobes_after(bit pair_phase);
    wait_strobe(pair_phase);
    strobes_on = 1'b0;
  endtask

  task automatic restart_strobes();
    last_gap   = 5;
    next_gap   = 5;
    strobes_on = 1'b1;
  endtask

  task automatic expect_strobe_loss(string what);
    while (loss_cycle < 0) tick();
    expect_change_at_cycle(PhFail, loss_cycle, what);
    `CHECK(status.cause == CauseStrobeLoss, {what, ": cause STROBE_LOSS"});
    loss_cycle = -1;
  endtask

  // Reference outcomes of HOLD and the slave's QUIET, stepped block by block from the
  // stand-in's last restart. A block that ends with pair n is decided at slot n + 2. The
  // predictors return PhFail for a failed attempt, which the test maps to BACKOFF or FAIL.

  function automatic longint timeout_slot(longint entry, longint timeout);
    return entry + ((timeout == 0) ? 1 : timeout * TimeoutUnit);
  endfunction

  function automatic void predict_hold(longint hold, output hek_phase_e to, output longint at);
    longint timeout;
    longint limit;
    longint count;
    longint decided;
    timeout = timeout_slot(hold, cfg.peer_timeout);
    limit   = (cfg.peer_blocks == 0) ? 1 : cfg.peer_blocks;
    count   = 0;
    for (longint block = 1;; block++) begin
      decided = energy_base + BlockPairs * block + 1;
      if ((count == 0) && (decided > timeout)) begin
        to = PhFail;
        at = timeout;
        return;
      end
      if (hold_loud(block)) begin
        count++;
        if (count >= limit) begin
          to = PhConverge;
          at = decided;
          return;
        end
      end else if ((count > 0) || (decided == timeout)) begin
        to = PhFail;
        at = decided;
        return;
      end
    end
  endfunction

  typedef enum int {
    SeekQuiet,
    SeekLoud,
    Run,
    Armed
  } slave_state_e;

  // The timer restarts when RUN is entered and the timeout is off in SEEK_LOUD. With no
  // change by slot "horizon" the result is PhQuiet.
  function automatic void predict_slave_quiet(longint quiet, longint horizon, output hek_phase_e to,
                                              output longint at, output slave_state_e state);
    longint timer_start;
    longint timeout;
    longint limit;
    longint count;
    longint decided;
    bit loud;
    timer_start = quiet;
    limit = (cfg.slave_quiet == 0) ? 1 : cfg.slave_quiet;
    state = SeekQuiet;
    count = 0;
    for (longint block = 1;; block++) begin
      decided = energy_base + BlockPairs * block + 1;
      timeout = timeout_slot(timer_start, cfg.quiet_timeout);
      if ((state != SeekLoud) && (timeout < decided) && (timeout <= horizon)) begin
        to = PhFail;
        at = timeout;
        return;
      end
      if (decided > horizon) begin
        to = PhQuiet;
        at = horizon;
        return;
      end
      loud = quiet_loud(block);
      if ((state == Armed) && !loud && (count + 1 >= limit)) begin
        to = PhProbe;
        at = decided;
        return;
      end
      if ((state != SeekLoud) && (decided == timeout)) begin
        to = PhFail;
        at = decided;
        return;
      end
      case (state)
        SeekQuiet: if (!loud) state = SeekLoud;
        SeekLoud:
        if (loud) begin
          state = Run;
          count = 1;
          timer_start = decided;
        end
        Run:
        if (!loud) begin
          state = SeekLoud;
        end else begin
          count++;
          if (count == ArmBlocks) begin
            state = Armed;
            count = 0;
          end
        end
        Armed:
        if (!loud) begin
          count++;
        end else if (count > 0) begin
          state = Run;
          count = 1;
          timer_start = decided;
        end
        default:   ;
      endcase
    end
  endfunction

  // Attempt building blocks

  task automatic quiet_to_probe(longint quiet_slot, output longint probe_slot);
    `CHECK(restart_slots.size() > 0 && restart_slots[$] == quiet_slot, $sformatf(
           "energy restart at slot %0d, expected the first QUIET slot %0d",
           restart_slots[$],
           quiet_slot));
    probe_slot = quiet_slot + BlockPairs * cfg.quiet_blocks + 1;
    if (energy_loud_block > 0) begin
      probe_slot = quiet_slot + BlockPairs * (energy_loud_block + cfg.quiet_blocks) + 1;
    end
    expect_change(PhProbe, probe_slot, "QUIET to PROBE");
  endtask

  task automatic start_to_probe(output longint probe_slot);
    longint quiet_slot;
    quiet_slot = tb_slot + 2;
    wait_slot_cycle(quiet_slot - 1, 3);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet_slot, "START to QUIET");
    quiet_to_probe(quiet_slot, probe_slot);
  endtask

  task automatic probe_to_load(longint probe_slot);
    expect_change(PhCorrelate, probe_slot + 96, "PROBE to CORRELATE");
    expect_change(PhLoad, probe_slot + AttemptToLoad, "CORRELATE to LOAD");
  endtask

  function automatic longint restart_slot_of(longint probe_slot);
    return probe_slot + CheckBase + latency_sampled + (longint'(1) << cfg.settle_exp);
  endfunction

  // a master goes on to HOLD, a slave to CONVERGE
  task automatic load_to_check_end(longint probe_slot, output longint next_slot);
    longint restart;
    hek_phase_e to;
    int last;
    restart = restart_slot_of(probe_slot);
    next_slot = restart + BlockPairs * ResidBlocks + 1;
    to = role_sampled ? PhConverge : PhHold;
    expect_change(to, next_slot, {"LOAD to ", to.name()});
    last = restart_slots.size() - 1;
    if (!role_sampled) begin
      `CHECK(last >= 1 && restart_slots[last] == next_slot, $sformatf(
             "energy restart at slot %0d, expected the first HOLD slot %0d",
             restart_slots[last],
             next_slot
             ));
      last--;
    end
    `CHECK(last >= 0 && restart_slots[last] == restart, $sformatf(
           "residual check restart at slot %0d, expected %0d", restart_slots[last], restart));
  endtask

  task automatic hold_to_converge(longint hold, output longint converge);
    hek_phase_e to;
    predict_hold(hold, to, converge);
    `CHECK(to == PhConverge, "the HOLD settings of the test reach CONVERGE");
    expect_change(PhConverge, converge, "HOLD to CONVERGE");
  endtask

  task automatic load_to_converge(longint probe_slot, output longint converge);
    longint next_slot;
    load_to_check_end(probe_slot, next_slot);
    converge = next_slot;
    if (!role_sampled) hold_to_converge(next_slot, converge);
  endtask

  task automatic converge_to_data(longint converge, output longint data);
    data = converge + (longint'(1) << cfg.hold_exp) + 2;
    if (eq_bad_index >= 0) data = converge + eq_bad_index + (longint'(1) << cfg.hold_exp) + 3;
    expect_change(PhData, data, "CONVERGE to DATA");
  endtask

  task automatic probe_to_data(longint probe, output longint data);
    longint converge;
    probe_to_load(probe);
    load_to_converge(probe, converge);
    converge_to_data(converge, data);
  endtask

  task automatic default_knobs();
    cfg = CfgReset;
    cfg.quiet_blocks = 8'd2;
    cfg.quiet_timeout = 8'd1;
    cfg.settle_exp = 4'd2;
    cfg.conv_timeout = 8'd1;
    cfg.hold_exp = 4'd4;
    cfg.backoff_width = 3'd2;
    cfg.backoff_unit = 8'd3;
    cfg.conv_latency = 3'd3;
    cfg.pn_seed = 15'h0000;
    cmd = '0;
    cfg.peer_blocks = 10'd3;
    cfg.peer_timeout = 4'd1;
    cfg.slave_quiet = 8'd2;
    energy_loud_block = 0;
    energy_all_loud = 1'b0;
    energy_shift = 0;
    quiet_pattern.delete();
    quiet_pattern_rest = 1'b0;
    hold_first_loud = 2;
    hold_quiet_block = -1;
    ec_clip = 1'b0;
    eq_bad_index = -1;
    eq_all_bad = 1'b0;
    eq_loss_index = -1;
    eq_gate_from = 0;
    random_gaps = 1'b1;
    forced_gaps.delete();
    pair_reset_request = 1'b0;
    restart_strobes();
  endtask

  // Tests

  // slot timing in IDLE, no checks there, reset in mid-traffic and START right after it
  task automatic test_slots();
    longint snap[8];
    tick(2000);
    forced_gaps = '{2, 3, 7, 12};
    tick(200);
    `CHECK(violations == 0, "no strobe checks in IDLE");
    stop_strobes_after(1'b1);
    expect_steady(100, "no strobe loss in IDLE");
    restart_strobes();
    tick(500);

    wait_strobe(1'b0);
    rst_n <= 1'b0;
    tick(3);
    cmd.start <= 1'b1;
    rst_n <= 1'b1;
    clear_monitor();
    tick();
    cmd.start <= 1'b0;
    snap = event_count;
    expect_command(PhQuiet, "START in the first cycle after reset");
    expect_status(PhQuiet, 3, CauseNone, "after START");
    expect_events(snap, 0, 0, 0, 0, "START");
    tick(3000);
  endtask

  // QUIET timeout, BACKOFF, retries running out, FAIL, STOP and START from FAIL
  task automatic test_busy();
    longint snap  [8];
    longint quiet;
    longint probe;
    cfg.retries <= 2'd1;
    energy_all_loud = 1'b1;
    tick(100);
    snap  = event_count;
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 4);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "START");
    expect_status(PhQuiet, 1, CauseNone, "QUIET");
    expect_change(PhBackoff, quiet + TimeoutUnit * cfg.quiet_timeout, "BUSY with a retry left");
    expect_status(PhBackoff, 0, CauseBusy, "BACKOFF");
    expect_events(snap, 0, 0, 1, 0, "first BUSY");

    // a spacing violation in BACKOFF only raises STROBE_ERR
    forced_gaps = '{3};
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    `CHECK(violations == 1, "violation in BACKOFF seen");
    quiet = backoff_end_slot;
    expect_change(PhFail, quiet + TimeoutUnit * cfg.quiet_timeout, "BUSY without retries");
    expect_status(PhFail, 0, CauseBusy, "FAIL");
    expect_events(snap, 0, 0, 2, 1, "second BUSY");

    // STOP from FAIL keeps the cause, START from FAIL reloads the retries and clears it
    tick(33);
    wait_slot_cycle(tb_slot + 1, 5);
    command(1'b0, 1'b1);
    expect_change(PhIdle, tb_slot + 1, "STOP from FAIL");
    expect_status(PhIdle, 0, CauseBusy, "STOP keeps the cause");
    cfg.retries <= 2'd2;
    energy_all_loud   = 1'b0;
    energy_loud_block = 1;
    cfg.quiet_blocks <= 8'd3;
    start_to_probe(probe);
    expect_status(PhProbe, 2, CauseNone, "START reloads retries");
    tick(40);
    command(1'b0, 1'b1);
    expect_command(PhIdle, "STOP from PROBE");
    expect_events(snap, 0, 0, 2, 1, "after STOP");
  endtask

  // a full attempt to DATA with the PN and PCS checks, then link loss
  task automatic test_nominal();
    longint snap  [8];
    longint probe;
    longint data;
    // the block from reset ends with pair 127 and reports in the first QUIET slot, and with
    // latency 0 and SETTLE_EXP 2 the residual restart also lands on an old block boundary
    cfg.conv_latency <= 3'd0;
    eq_bad_index = 5;
    eq_loss_index = 300;
    snap = event_count;
    wait_slot_cycle(127, 4);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, 128, "START to QUIET");
    cfg.conv_latency <= 3'd5;
    cfg.pn_seed <= 15'h2A5C;
    quiet_to_probe(128, probe);
    probe_to_data(probe, data);
    `CHECK(period_checked == 1, "PN period checked");
    expect_events(snap, 1, 0, 0, 0, "link up");
    expect_change(PhIdle, data + eq_loss_index + 3, "link loss");
    expect_status(PhIdle, 3, CauseLinkLoss, "link loss");
    expect_events(snap, 1, 1, 0, 0, "link down");
    tick(40);
    `CHECK(pcs_sent > 300 && pcs_taken.size() == 0, "every PCS symbol sent once");
  endtask

  // CLIP, RESIDUAL and CONVERGE timeout, each with a retry, then a spacing violation in DATA
  task automatic test_failures();
    longint snap[8];
    longint probe;
    longint converge;
    longint data;
    longint fail_slot;
    cfg.retries <= 2'd3;
    cfg.pn_seed <= 15'h4000;
    snap = event_count;

    ec_clip = 1'b1;
    start_to_probe(probe);
    probe_to_load(probe);
    expect_change(PhBackoff, probe + CheckBase + latency_sampled, "clip check");
    expect_status(PhBackoff, 2, CauseClip, "CLIP");
    ec_clip = 1'b0;
    cfg.conv_latency <= 3'd7;
    cfg.pn_seed <= 15'h7FFF;

    // the fifth measured block is loud
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    energy_loud_block = 5;
    probe_to_load(probe);
    expect_change(PhBackoff, restart_slot_of(probe) + 5 * BlockPairs + 1, "RESIDUAL");
    expect_status(PhBackoff, 1, CauseResidual, "RESIDUAL");
    energy_loud_block = 0;

    // no good symbol before the CONVERGE timeout
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    eq_all_bad = 1'b1;
    probe_to_load(probe);
    load_to_converge(probe, converge);
    expect_change(PhBackoff, converge + TimeoutUnit * cfg.conv_timeout, "CONVERGE timeout");
    expect_status(PhBackoff, 0, CauseTimeout, "TIMEOUT");
    eq_all_bad = 1'b0;

    // an extra strobe in DATA
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_data(probe, data);
    tick(200);
    arm_spacing();
    forced_gaps = '{2, 3};
    wait_spacing(fail_slot);
    expect_change(PhIdle, fail_slot, "spacing violation in DATA");
    expect_status(PhIdle, 0, CauseSpacing, "SPACING in DATA");
    expect_events(snap, 1, 1, 3, 0, "failures");
    tick(40);
    `CHECK(pcs_taken.size() == 0, "every PCS symbol sent once");
  endtask

  // spacing violations in QUIET, PROBE and CORRELATE, pairs of 8 and 12 with legal gaps
  task automatic test_spacing();
    longint snap[8];
    longint probe;
    longint fail_slot;
    cfg.retries <= 2'd3;
    snap = event_count;

    // early strobe in QUIET
    begin
      longint quiet;
      quiet = tb_slot + 2;
      wait_slot_cycle(quiet - 1, 6);
      command(1'b1, 1'b0);
      expect_change(PhQuiet, quiet, "START");
    end
    tick(300);
    arm_spacing();
    forced_gaps = '{3};
    wait_spacing(fail_slot);
    expect_change(PhBackoff, fail_slot, "early strobe in QUIET");
    expect_status(PhBackoff, 2, CauseSpacing, "SPACING in QUIET");

    // missing strobe in PROBE
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    tick(200);
    arm_spacing();
    forced_gaps = '{10};
    wait_spacing(fail_slot);
    expect_change(PhBackoff, fail_slot, "missing strobe in PROBE");
    expect_status(PhBackoff, 1, CauseSpacing, "SPACING in PROBE");

    // a pair of 8 cycles from two legal gaps of 4 in CORRELATE
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    expect_change(PhCorrelate, probe + 96, "PROBE to CORRELATE");
    tick(500);
    wait_strobe(1'b0);
    arm_spacing();
    forced_gaps = '{4, 4};
    wait_spacing(fail_slot);
    expect_change(PhBackoff, fail_slot, "pair of 8 in CORRELATE");
    expect_status(PhBackoff, 0, CauseSpacing, "SPACING in CORRELATE");

    // a gap of 7 ending on a phase-0 strobe in QUIET, the pair stays at 11
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    tick(100);
    wait_strobe(1'b0);
    arm_spacing();
    forced_gaps = '{7, 4};
    wait_spacing(fail_slot);
    expect_change(PhFail, fail_slot, "gap of 7 in QUIET");
    expect_status(PhFail, 0, CauseSpacing, "SPACING without retries");
    expect_events(snap, 0, 0, 4, 1, "spacing");
    forced_gaps = '{2, 3, 9};
    expect_steady(300, "no strobe checks in FAIL");

    // START in QUIET restarts it at the next slot start without a phase change
    begin
      longint quiet;
      quiet = tb_slot + 2;
      wait_slot_cycle(quiet - 1, 3);
      command(1'b1, 1'b0);
      expect_change(PhQuiet, quiet, "START from FAIL");
      tick(300);
      quiet = tb_slot + 2;
      wait_slot_cycle(quiet - 1, 4);
      command(1'b1, 1'b0);
      tick(20);
      `CHECK(
          restart_slots[$] == quiet, $sformatf(
          "START in QUIET restarts the energy blocks at %0d, expected %0d", restart_slots[$], quiet
          ));
    end

    // a pair of 12 cycles from two legal gaps of 6 in QUIET
    tick(100);
    wait_strobe(1'b0);
    arm_spacing();
    forced_gaps = '{6, 6};
    wait_spacing(fail_slot);
    expect_change(PhBackoff, fail_slot, "pair of 12 in QUIET");
    expect_status(PhBackoff, 2, CauseSpacing, "SPACING from a long pair");
    expect_events(snap, 0, 0, 5, 1, "spacing");
  endtask

  // spacing violations in LOAD and CONVERGE
  task automatic test_spacing_late();
    longint snap[8];
    longint probe;
    longint converge;
    longint fail_slot;
    cfg.retries <= 2'd1;
    snap = event_count;
    start_to_probe(probe);
    probe_to_load(probe);
    wait_slot(restart_slot_of(probe) + 100);
    arm_spacing();
    forced_gaps = '{3};
    wait_spacing(fail_slot);
    expect_change(PhBackoff, fail_slot, "early strobe in LOAD");
    expect_status(PhBackoff, 0, CauseSpacing, "SPACING in LOAD");

    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_load(probe);
    load_to_converge(probe, converge);
    wait_slot(converge + 7);
    arm_spacing();
    forced_gaps = '{7};
    wait_spacing(fail_slot);
    expect_change(PhFail, fail_slot, "late strobe in CONVERGE");
    expect_status(PhFail, 0, CauseSpacing, "SPACING in CONVERGE");
    expect_events(snap, 0, 0, 2, 1, "spacing late");
  endtask

  // strobe loss in QUIET, PROBE, CORRELATE and BACKOFF, commands while strobes are stopped
  task automatic test_loss();
    longint snap[8];
    longint probe;
    longint quiet_cycle;
    cfg.retries <= 2'd2;
    snap = event_count;

    begin
      longint quiet;
      quiet = tb_slot + 2;
      wait_slot_cycle(quiet - 1, 2);
      command(1'b1, 1'b0);
      expect_change(PhQuiet, quiet, "START");
    end
    tick(100);
    stop_strobes_after(1'b0);
    expect_strobe_loss("loss in QUIET after half a pair");
    expect_status(PhFail, 2, CauseStrobeLoss, "no retry used");
    expect_events(snap, 0, 0, 0, 1, "strobe loss");
    expect_steady(100, "no loss check in FAIL");

    // START without strobes enters QUIET after 12 cycles, pairing restarts there
    command(1'b1, 1'b0);
    expect_command(PhQuiet, "START from FAIL without strobes");
    energy_all_loud = 1'b1;
    cfg.backoff_unit  <= 8'd255;
    cfg.backoff_width <= 3'd7;
    tick(5);
    restart_strobes();
    expect_steady(100, "strobes back in QUIET");
    `CHECK(violations == 0, "the first strobe after FAIL only arms the checks");

    // the QUIET timeout counts from the first QUIET slot, then strobes stop in BACKOFF
    `CHECK(restart_slots.size() > 0 && restart_slots[$] == first_slot_of_last_change(),
           "energy restart at the first slot after a QUIET entry between slots");
    expect_change(PhBackoff, first_slot_of_last_change() + TimeoutUnit * cfg.quiet_timeout, "BUSY");
    `CHECK(backoff_end_slot > tb_slot + 20, "a BACKOFF long enough for the test");
    tick(20);
    stop_strobes_after(1'b1);
    expect_strobe_loss("loss in BACKOFF");
    expect_status(PhFail, 1, CauseStrobeLoss, "BACKOFF to FAIL");
    energy_all_loud = 1'b0;

    // STOP without strobes, then START with strobes
    command(1'b0, 1'b1);
    expect_command(PhIdle, "STOP from FAIL without strobes");
    restart_strobes();
    tick(50);
    start_to_probe(probe);
    tick(30);
    stop_strobes_after(1'b1);
    expect_strobe_loss("loss in PROBE");
    restart_strobes();
    tick(50);
    start_to_probe(probe);
    expect_change(PhCorrelate, probe + 96, "PROBE to CORRELATE");
    tick(3000);
    stop_strobes_after(1'b0);
    expect_strobe_loss("loss in CORRELATE");
    expect_events(snap, 0, 0, 1, 4, "losses");
  endtask

  // strobe loss in LOAD, CONVERGE and DATA, and a retrain from DATA
  task automatic test_loss_late();
    longint snap[8];
    longint probe;
    longint converge;
    longint data;
    cfg.retries <= 2'd1;
    snap = event_count;
    start_to_probe(probe);
    probe_to_load(probe);
    tick(200);
    stop_strobes_after(1'b1);
    expect_strobe_loss("loss in LOAD");
    restart_strobes();
    tick(30);

    start_to_probe(probe);
    probe_to_load(probe);
    load_to_converge(probe, converge);
    tick(100);
    stop_strobes_after(1'b0);
    expect_strobe_loss("loss in CONVERGE");
    restart_strobes();
    tick(30);

    start_to_probe(probe);
    probe_to_data(probe, data);
    tick(500);
    begin
      longint quiet;
      quiet = tb_slot + 2;
      wait_slot_cycle(quiet - 1, 1);
      command(1'b1, 1'b0);
      expect_change(PhQuiet, quiet, "retrain from DATA");
      expect_status(PhQuiet, 1, CauseNone, "retrain");
      quiet_to_probe(quiet, probe);
    end
    probe_to_data(probe, data);
    tick(100);
    stop_strobes_after(1'b1);
    expect_strobe_loss("loss in DATA");
    tick(40);
    `CHECK(pcs_taken.size() == 0, "every PCS symbol sent once");
    expect_events(snap, 2, 0, 0, 3, "late losses");
  endtask

  // command collisions, commands at the slot edge, and the backoff seed
  task automatic test_commands();
    longint snap[8];
    int draws;
    random_gaps = 1'b0;
    snap = event_count;

    // START then STOP while no slot starts: STOP replaces START
    command(1'b1, 1'b0);
    expect_command(PhQuiet, "START");
    tick(30);
    stop_strobes_after(1'b1);
    command(1'b1, 1'b0);
    tick(2);
    command(1'b0, 1'b1);
    expect_command(PhIdle, "STOP replaces a pending START");
    expect_steady(40, "nothing else pending");

    // STOP then START: START replaces STOP, then both together: STOP wins
    command(1'b0, 1'b1);
    tick(3);
    command(1'b1, 1'b0);
    expect_command(PhQuiet, "START replaces a pending STOP");
    command(1'b1, 1'b1);
    expect_command(PhIdle, "STOP wins over START");
    restart_strobes();
    tick(40);

    // START in the cycle of a phase-1 strobe acts at the very next slot start
    wait_strobe(1'b1);
    tick(9);
    command(1'b1, 1'b0);
    expect_command(PhQuiet, "START with the phase-1 strobe");
    `CHECK(slot_start_cycles[$] == last_cmd_cycle + 1, "START acted in the next cycle");

    // START in slot cycle 0 waits for the next slot
    wait_strobe(1'b1);
    command(1'b0, 1'b1);
    expect_command(PhIdle, "STOP from slot cycle 0");

    // a seed load in the cycle the LFSR advances wins, and each draw sets a BACKOFF
    cfg.backoff_width <= 3'd7;
    cfg.backoff_unit <= 8'd1;
    cfg.retries <= 2'd3;
    energy_all_loud = 1'b1;
    tick(20);
    wait_strobe(1'b1);
    tick(9);
    seed_load(16'h1D0F);
    tick(3);
    command(1'b1, 1'b0);
    expect_command(PhQuiet, "START");
    draws = 0;
    repeat (3) begin
      if (draws == 2) seed_load(16'h0000);
      expect_change(PhBackoff, first_slot_of_last_change() + TimeoutUnit, "BUSY");
      expect_change(PhQuiet, backoff_end_slot, "BACKOFF length from the LFSR");
      draws++;
    end
    expect_change(PhFail, first_slot_of_last_change() + TimeoutUnit, "BUSY without retries");
    expect_events(snap, 0, 0, 4, 1, "commands");
  endtask

  // HOLD of a master: the slave's probe after two quiet blocks, a quiet block among the loud
  // ones, no slave at all, the block decided in the timeout slot, and PEER_BLOCKS of 0
  task automatic test_hold();
    longint snap[8];
    longint quiet;
    longint probe;
    longint hold;
    longint converge;
    longint data;
    longint at;
    hek_phase_e to;
    cfg.retries <= 2'd3;
    cfg.peer_blocks <= 10'd4;
    hold_first_loud = 3;
    snap = event_count;
    start_to_probe(probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    expect_status(PhHold, 3, CauseNone, "HOLD");
    hold_to_converge(hold, converge);
    `CHECK(converge == hold + BlockPairs * 6 + 1, "CONVERGE after the fourth loud block");
    converge_to_data(converge, data);

    // the slave stops after two loud blocks
    hold_first_loud  = 1;
    hold_quiet_block = 3;
    cfg.peer_blocks <= 10'd5;
    tick(100);
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 2);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "retrain");
    quiet_to_probe(quiet, probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    predict_hold(hold, to, at);
    `CHECK(to == PhFail && at == hold + BlockPairs * 3 + 1, "reference: fail at the quiet block");
    expect_change(PhBackoff, at, "quiet block in HOLD");
    expect_status(PhBackoff, 2, CauseTimeout, "quiet block in HOLD");

    // no slave, PEER_TIMEOUT 2
    hold_first_loud  = 0;
    hold_quiet_block = -1;
    cfg.peer_timeout <= 4'd2;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    predict_hold(hold, to, at);
    `CHECK(to == PhFail && at == hold + 2 * TimeoutUnit, "reference: HOLD timeout");
    expect_change(PhBackoff, at, "HOLD timeout");
    expect_status(PhBackoff, 2, CauseTimeout, "HOLD timeout keeps the retry");

    // The stand-in's blocks are moved by 63 slots, so block 15 is decided in the timeout
    // slot. A loud one there wins.
    hold_first_loud = 15;
    cfg.peer_blocks  <= 10'd2;
    cfg.peer_timeout <= 4'd1;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_load(probe);
    wait_slot(restart_slot_of(probe) + 1);
    energy_shift = 63;
    load_to_check_end(probe, hold);
    predict_hold(hold, to, at);
    `CHECK(to == PhConverge && at == hold + TimeoutUnit + BlockPairs, "reference: loud wins");
    expect_change(PhConverge, at, "loud block in the timeout slot");
    energy_shift = 0;
    converge_to_data(at, data);
    expect_status(PhData, 2, CauseTimeout, "DATA keeps the cause");

    // a quiet block in the timeout slot does not save the attempt
    hold_first_loud = 16;
    tick(100);
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 2);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "retrain");
    quiet_to_probe(quiet, probe);
    probe_to_load(probe);
    wait_slot(restart_slot_of(probe) + 1);
    energy_shift = 63;
    load_to_check_end(probe, hold);
    predict_hold(hold, to, at);
    `CHECK(to == PhFail && at == hold + TimeoutUnit, "reference: timeout with a quiet block");
    expect_change(PhBackoff, at, "quiet block in the timeout slot");
    expect_status(PhBackoff, 3, CauseTimeout, "timeout with a quiet block");
    energy_shift = 0;

    // PEER_BLOCKS 0 acts as 1
    hold_first_loud = 2;
    cfg.peer_blocks <= 10'd0;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    hold_to_converge(hold, converge);
    `CHECK(converge == hold + BlockPairs * 2 + 1, "CONVERGE at the first loud block");
    converge_to_data(converge, data);
    expect_events(snap, 3, 0, 3, 0, "HOLD");
    tick(40);
    `CHECK(pcs_taken.size() == 0, "every PCS symbol sent once");
  endtask

  // START, STOP, strobe loss and a spacing violation in HOLD, and a PEER_TIMEOUT of 0
  task automatic test_hold_commands();
    longint snap[8];
    longint quiet;
    longint probe;
    longint hold;
    longint fail_slot;
    longint at;
    hek_phase_e to;
    cfg.retries <= 2'd2;
    cfg.peer_timeout <= 4'd4;
    hold_first_loud = 0;
    snap = event_count;
    start_to_probe(probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    tick(300);
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 3);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "START in HOLD");
    expect_status(PhQuiet, 2, CauseNone, "START in HOLD");

    quiet_to_probe(quiet, probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    tick(500);
    command(1'b0, 1'b1);
    expect_command(PhIdle, "STOP in HOLD");

    tick(50);
    start_to_probe(probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    tick(700);
    stop_strobes_after(1'b0);
    expect_strobe_loss("loss in HOLD");
    expect_status(PhFail, 2, CauseStrobeLoss, "loss in HOLD");
    restart_strobes();
    tick(50);

    cfg.retries <= 2'd1;
    start_to_probe(probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    tick(900);
    arm_spacing();
    forced_gaps = '{3};
    wait_spacing(fail_slot);
    expect_change(PhBackoff, fail_slot, "early strobe in HOLD");
    expect_status(PhBackoff, 0, CauseSpacing, "SPACING in HOLD");

    // PEER_TIMEOUT 0 fails at the first slot start after entry, and goes to BACKOFF
    // without retries left
    cfg.peer_timeout <= 4'd0;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_load(probe);
    load_to_check_end(probe, hold);
    predict_hold(hold, to, at);
    `CHECK(to == PhFail && at == hold + 1, "reference: PEER_TIMEOUT 0");
    expect_change(PhBackoff, at, "PEER_TIMEOUT 0");
    expect_status(PhBackoff, 0, CauseTimeout, "PEER_TIMEOUT 0");
    expect_events(snap, 0, 0, 2, 1, "HOLD commands");
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
  endtask

  // MSE gate: with HOLD_EXP 4 the good-symbol count is met at m_c + 15, and window ends
  // fall on m_c + 255 + 256k
  task automatic test_gate();
    longint snap[8];
    longint probe;
    longint converge;
    longint never;
    never = longint'(1) << 40;
    cfg.retries <= 2'd3;
    snap = event_count;

    // the mse passes the gate during the wait
    eq_gate_from = 200;
    start_to_probe(probe);
    probe_to_load(probe);
    load_to_converge(probe, converge);
    expect_change(PhData, converge + 203, "gate passes during the wait");
    `CHECK(!status.gate_expired, "GATE_EXPIRED clear after the gate passed");

    // A bad symbol after the first window end restarts the count, which is met again
    // at 316 and starts a fresh bound of two window ends (511 and 767).
    eq_gate_from = never;
    eq_bad_index = 300;
    cfg.gate_windows <= 8'd2;
    start_to_probe(probe);
    `CHECK(!status.gate_expired, "GATE_EXPIRED clear after START");
    probe_to_load(probe);
    load_to_converge(probe, converge);
    expect_change(PhData, converge + 770, "bound runs out after a broken wait");
    `CHECK(status.gate_expired, "GATE_EXPIRED set when the bound ran out");
    tick(30);
    command(1'b0, 1'b1);
    expect_command(PhIdle, "STOP in DATA");
    `CHECK(status.gate_expired, "STOP keeps GATE_EXPIRED");

    // the wait holds off the CONVERGE timeout of 1,024 slots until its bound at 2,047
    eq_bad_index = -1;
    cfg.gate_windows <= 8'd8;
    tick(30);
    start_to_probe(probe);
    `CHECK(!status.gate_expired, "START clears GATE_EXPIRED");
    probe_to_load(probe);
    load_to_converge(probe, converge);
    expect_change(PhData, converge + 2050, "the wait outlasts the CONVERGE timeout");
    `CHECK(status.gate_expired, "GATE_EXPIRED after the long wait");

    // a bad symbol after the timeout fell due ends the wait, and the timeout follows
    eq_bad_index = 1100;
    start_to_probe(probe);
    probe_to_load(probe);
    load_to_converge(probe, converge);
    expect_change(PhBackoff, converge + 1104, "timeout once a bad symbol ends the wait");
    expect_status(PhBackoff, 2, CauseTimeout, "timeout after the wait");

    // a bound of 0 runs out on the symbol that meets the count
    eq_bad_index = -1;
    cfg.gate_windows <= 8'd0;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet_to_probe(backoff_end_slot, probe);
    probe_to_load(probe);
    load_to_converge(probe, converge);
    expect_change(PhData, converge + 18, "bound of 0");
    `CHECK(status.gate_expired, "GATE_EXPIRED with a bound of 0");
    expect_events(snap, 4, 0, 1, 0, "gate");

    // a retrain from DATA clears it
    tick(30);
    start_to_probe(probe);
    `CHECK(!status.gate_expired, "retrain clears GATE_EXPIRED");
  endtask

  function automatic void push_blocks(bit loud, int count);
    repeat (count) quiet_pattern.push_back(loud);
  endfunction

  // A slave's QUIET through every arc of its table, then its attempt on to DATA. START
  // part way through restarts the table, and ROLE written during QUIET changes nothing.
  task automatic test_slave();
    longint snap[8];
    longint quiet;
    longint probe;
    longint converge;
    longint data;
    longint at;
    hek_phase_e to;
    slave_state_e state;
    cfg.role <= 1'b1;
    cfg.retries <= 2'd1;
    cfg.slave_quiet <= 8'd3;
    cfg.quiet_timeout <= 8'd66;
    quiet_pattern = '{1, 1, 0, 0, 1, 1, 0};
    push_blocks(1, 512);
    quiet_pattern.push_back(1);
    quiet_pattern.push_back(0);
    quiet_pattern.push_back(1);
    push_blocks(0, 3);
    push_blocks(1, 512);
    quiet_pattern.push_back(1);
    push_blocks(0, 3);
    quiet_pattern_rest = 1'b1;
    snap = event_count;

    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 5);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "START");
    wait_slot(quiet + BlockPairs * 6 + 10);
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 5);
    command(1'b1, 1'b0);
    wait_slot(quiet);
    `CHECK(restart_slots[$] == quiet, "START in QUIET restarts the blocks");
    cfg.role <= 1'b0;
    predict_slave_quiet(quiet, quiet + 70_000, to, at, state);
    `CHECK(to == PhProbe && state == Armed, "reference: the pattern ends in PROBE");
    expect_change(PhProbe, at, "slave QUIET to PROBE");
    `CHECK(at == quiet + BlockPairs * 1041 + 1, "reference: PROBE after block 1041");
    probe = at;
    quiet_pattern.delete();
    probe_to_load(probe);
    load_to_converge(probe, converge);
    converge_to_data(converge, data);
    expect_events(snap, 1, 0, 0, 0, "slave");
    tick(40);
    `CHECK(pcs_taken.size() == 0, "every PCS symbol sent once");
  endtask

  // The slave's QUIET timeout in SEEK_QUIET, RUN and ARMED, none in SEEK_LOUD, the timer
  // restart at RUN entry, PROBE winning in the timeout slot, and lines that must not arm
  task automatic test_slave_timeouts();
    longint snap[8];
    longint quiet;
    longint at;
    hek_phase_e to;
    slave_state_e state;
    cfg.role <= 1'b1;
    cfg.retries <= 2'd3;
    cfg.quiet_timeout <= 8'd1;
    snap = event_count;

    // loud from the start
    quiet_pattern = '{1};
    quiet_pattern_rest = 1'b1;
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 5);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "START");
    predict_slave_quiet(quiet, quiet + 2 * TimeoutUnit, to, at, state);
    `CHECK(to == PhFail && state == SeekQuiet && at == quiet + TimeoutUnit,
           "reference: timeout in SEEK_QUIET");
    expect_change(PhBackoff, at, "BUSY in SEEK_QUIET");
    expect_status(PhBackoff, 2, CauseBusy, "BUSY in SEEK_QUIET");

    // Quiet for three timeouts, then loud for good. The run ends at the timeout counted
    // from its first block.
    quiet_pattern.delete();
    push_blocks(0, 53);
    quiet_pattern_rest = 1'b1;
    expect_change(PhQuiet, backoff_end_slot, "a slave's BACKOFF of one slot");
    quiet = backoff_end_slot;
    predict_slave_quiet(quiet, quiet + 8 * TimeoutUnit, to, at, state);
    `CHECK(to == PhFail && state == Run && at == quiet + BlockPairs * 54 + 1 + TimeoutUnit,
           "reference: timeout in RUN");
    expect_change(PhBackoff, at, "BUSY in RUN");
    expect_status(PhBackoff, 1, CauseBusy, "BUSY in RUN");

    // armed, then one quiet block short of SLAVE_QUIET in the timeout slot
    quiet_pattern = '{0};
    push_blocks(1, 512);
    quiet_pattern_rest = 1'b0;
    cfg.slave_quiet   <= 8'd34;
    cfg.quiet_timeout <= 8'd34;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet = backoff_end_slot;
    predict_slave_quiet(quiet, quiet + 40 * TimeoutUnit, to, at, state);
    `CHECK(to == PhFail && state == Armed && at == quiet + BlockPairs * 2 + 1 + 34 * TimeoutUnit,
           "reference: timeout in ARMED");
    expect_change(PhBackoff, at, "BUSY in ARMED");
    expect_status(PhBackoff, 0, CauseBusy, "BUSY in ARMED");

    // the same with SLAVE_QUIET met in the timeout slot
    cfg.slave_quiet <= 8'd33;
    expect_change(PhQuiet, backoff_end_slot, "BACKOFF ends");
    quiet = backoff_end_slot;
    predict_slave_quiet(quiet, quiet + 40 * TimeoutUnit, to, at, state);
    `CHECK(to == PhProbe && at == quiet + BlockPairs * 2 + 1 + 34 * TimeoutUnit,
           "reference: PROBE in the timeout slot");
    expect_change(PhProbe, at, "PROBE wins over the timeout");

    // A line already loud at entry never arms, however long it stays loud.
    quiet_pattern.delete();
    push_blocks(1, 520);
    quiet_pattern_rest = 1'b0;
    cfg.slave_quiet <= 8'd2;
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 5);
    command(1'b1, 1'b0);
    expect_change(PhQuiet, quiet, "START from PROBE");
    predict_slave_quiet(quiet, quiet + 36 * TimeoutUnit, to, at, state);
    `CHECK(to == PhQuiet && state == SeekLoud, "reference: no arming on a loud start");
    while (tb_slot < at) expect_steady(100, "waiting in SEEK_LOUD after a loud start");

    // Two runs of 300 with a quiet block between them do not arm either. The second run
    // outlasts a timeout counted from the first.
    quiet_pattern = '{0};
    push_blocks(1, 300);
    quiet_pattern.push_back(0);
    push_blocks(1, 300);
    cfg.quiet_timeout <= 8'd19;
    quiet = tb_slot + 2;
    wait_slot_cycle(quiet - 1, 5);
    command(1'b1, 1'b0);
    wait_slot(quiet);
    `CHECK(restart_slots[$] == quiet, "START in QUIET restarts the blocks");
    predict_slave_quiet(quiet, quiet + BlockPairs * 640, to, at, state);
    `CHECK(to == PhQuiet && state == SeekLoud, "reference: no arming on broken runs");
    while (tb_slot < at) expect_steady(100, "waiting in SEEK_LOUD after broken runs");
    expect_events(snap, 0, 0, 3, 0, "slave timeouts");
  endtask

  // reset in mid-traffic in CORRELATE and in DATA, with a command in the first cycle after
  task automatic test_reset();
    longint probe;
    longint data;
    start_to_probe(probe);
    expect_change(PhCorrelate, probe + 96, "PROBE to CORRELATE");
    tick(777);
    wait_strobe(1'b0);
    rst_n <= 1'b0;
    tick(2);
    cmd.start <= 1'b1;
    rst_n <= 1'b1;
    clear_monitor();
    tick();
    cmd.start <= 1'b0;
    expect_command(PhQuiet, "START right after reset");
    wait_slot(first_slot_of_last_change());
    quiet_to_probe(first_slot_of_last_change(), probe);
    probe_to_data(probe, data);
    tick(100);
    wait_slot_cycle(tb_slot + 1, 1);
    rst_n <= 1'b0;
    tick(4);
    cmd.stop <= 1'b1;
    rst_n <= 1'b1;
    clear_monitor();
    tick();
    cmd.stop <= 1'b0;
    expect_steady(60, "STOP right after reset leaves IDLE alone");
    command(1'b1, 1'b0);
    expect_command(PhQuiet, "START after the second reset");
    tick(500);
  endtask

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ seed;
    if (!$value$plusargs("test=%s", name)) name = "all";
    rst_n = 1'b0;
    strobes_on = 1'b0;
    adc_strobe = 1'b0;
    pcs_sym = 2'b01;
    energy = '0;
    eq_status = '0;
    ec_status = '0;
    pcs_sent = 0;
    pn_sent = 0;
    energy_reports = 0;
    since_strobe = 0;
    default_knobs();
    clear_monitor();
    tick(5);
    run_test(name);
    $display("hek_probe_tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "hek_probe_tb failed");
    $finish;
  end

  task automatic run_test(string name);
    string list[$];
    if (name == "all") begin
      list = '{
          "slots",
          "busy",
          "commands",
          "spacing",
          "loss",
          "nominal",
          "failures",
          "spacing_late",
          "loss_late",
          "reset",
          "hold",
          "hold_commands",
          "slave",
          "slave_timeouts",
          "gate"
      };
    end else begin
      list.push_back(name);
    end
    foreach (list[i]) begin
      test_name = list[i];
      $display("test %s", test_name);
      rst_n <= 1'b0;
      default_knobs();
      tick(7);
      rst_n <= 1'b1;
      clear_monitor();
      tick();
      case (test_name)
        "slots": test_slots();
        "busy": test_busy();
        "nominal": test_nominal();
        "failures": test_failures();
        "spacing": test_spacing();
        "spacing_late": test_spacing_late();
        "loss": test_loss();
        "loss_late": test_loss_late();
        "commands": test_commands();
        "reset": test_reset();
        "hold": test_hold();
        "hold_commands": test_hold_commands();
        "slave": test_slave();
        "slave_timeouts": test_slave_timeouts();
        "gate": test_gate();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    end
  endtask

endmodule
