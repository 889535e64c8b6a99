// Corner-case tests of the top level

localparam int CornerLatency = 1;
localparam longint SlaveStartupCycles = 1_500_000;

// Slot bookkeeping, sampled at the falling edge where the monitor's view of the
// cycle before is settled
longint corner_slot;
int corner_slot_length;
bit corner_slot_step;
int slot_lengths[16][16];
int stepped_short_slots;
longint entry_slot[16];
longint entry_cycle[16];
int entries[16];
hek_phase_e corner_phase;

always @(negedge clk) begin : corner_slot_monitor
  if (!rst_n) begin
    corner_slot = slot_now;
    corner_slot_length = 0;
    corner_slot_step = 1'b0;
    corner_phase = PhIdle;
  end else if (slot_valid) begin
    if (slot_now != corner_slot) begin
      if (corner_slot_length > 0 && corner_slot_length < 16) begin
        slot_lengths[corner_phase][corner_slot_length]++;
        if (corner_slot_step && corner_slot_length == 9 &&
            (corner_phase == PhConverge || corner_phase == PhData)) begin
          stepped_short_slots++;
        end
      end
      if (slot_phase != corner_phase) begin
        entry_slot[slot_phase]  = attempt_now;
        entry_cycle[slot_phase] = cycle - 1;
        entries[slot_phase]++;
      end
      corner_slot = slot_now;
      corner_phase = slot_phase;
      corner_slot_length = 0;
      corner_slot_step = 1'b0;
    end
    corner_slot_length++;
    if (step_previous) corner_slot_step = 1'b1;
  end
end

// clipped samples of the correlation window, by the spec's pair numbers
int window_clips;

always @(posedge clk) begin : corner_clip_counter
  longint pair;
  pair = attempt_slot;
  if (rst_n && adc_strobe && pair >= longint'(CornerLatency + CorrFirstPair) &&
      pair <= longint'(CornerLatency + CorrFirstPair + PnPeriod - 1)) begin
    if ($signed(adc_data) == -2048 || $signed(adc_data) == 2047) window_clips++;
  end
end

// last decision, PCS requests and the symbols sent while they run
longint last_decision_cycle;
longint taken_in_link;
longint sent_in_link;

always @(posedge clk) begin : corner_pcs_monitor
  if (rst_n && pcs_rx_valid) last_decision_cycle = cycle;
  if (rst_n && pcs_tx_req) taken_in_link++;
  if (rst_n && dac_strobe && (slot_phase == PhConverge || slot_phase == PhData)) sent_in_link++;
end

// the phase that follows a passed residual check
function automatic hek_phase_e phase_after_check(bit role);
  return role ? PhConverge : PhHold;
endfunction

// settings that a reset clears
task automatic corner_settings(bit role);
  apb_write(addr_peer, TestPeer);
  ctrl_write(role, 1'b0, CornerLatency);
  apb_write(addr_irq_enable, 32'hFF);
endtask

task automatic corner_begin(longint budget, bit role);
  begin_test(budget, 1'b0);
  corner_settings(role);
  far_follows_link = 1'b1;
endtask

// wait until the block leaves LOAD, then check where it went
task automatic expect_after_check(input bit role, input longint max_cycles, output bit passed);
  bit reached;
  wait_phase(PhLoad, max_cycles, reached);
  tb_check(reached, "LOAD not reached");
  passed = 1'b0;
  if (!reached) return;
  while (dut.phase == PhLoad && cycle < cycle_budget) @(posedge clk);
  @(negedge clk);
  tb_check(dut.phase == phase_after_check(role), $sformatf(
           "LOAD ended in phase %0d, expected %0d after a passed residual check",
           dut.phase,
           phase_after_check(
               role
           )
           ));
  passed = dut.phase == phase_after_check(role);
endtask

task automatic slicer_snr(output real snr);
  snr = db10((2.0 / 3.0) * 8192.0 * 8192.0 * real'(snr_count) / snr_error_sum);
endtask

// A line with no far end (c1000_open) gets a broadband interferer 20 dB below
// the echo in its place, which fails the residual check just as well. At the
// echo's own power it would clip the ADC and fail the attempt with CLIP instead.
task automatic mid_probe_wake(bit silent);
  if (silent) hek_chan_config("noise_db", InterfererDb);
  else far_start_now();
endtask

task automatic mid_probe_quiet(bit silent);
  if (silent) hek_chan_config("noise_db", -60.0);
  else far_stop_now();
endtask

// 1. the far end wakes mid-probe, and the retry passes on a silent line
task automatic test_far_mid_probe();
  bit silent;
  int gain[2];
  string source;
  bit reached;
  bit passed;
  longint start_slot;
  longint fail_slot;
  longint expected_slot;
  logic [31:0] value;
  corner_begin(2 * StartupCycles, 1'b0);
  silent = hek_chan_far_peak() == 0.0;
  far_follows_link = 1'b0;
  train_start(3);
  wait_phase(PhProbe, 20_000, reached);
  tb_check(reached, "PROBE not reached");
  if (!reached) return;
  repeat (rng_range(100, 700)) @(posedge clk);
  tb_check(dut.phase == PhProbe, "PROBE ended before the far end started");
  mid_probe_wake(silent);
  start_slot = attempt_slot;
  wait_phase(PhBackoff, 500_000, reached);
  tb_check(reached, "the far end waking mid-probe did not fail the attempt");
  if (!reached) return;
  repeat (2) @(negedge clk);
  fail_slot = entry_slot[PhBackoff];
  expect_status("far end mid-probe", int'(PhBackoff), int'(CauseResidual), 2);
  expect_irq("far end mid-probe", IrqAttemptFailed, 1'b1);
  tb_check(entries[PhLoad] == 1, "the failure did not come from LOAD");
  // the first residual block is loud, and it fails the attempt two slots after its last pair
  apb_read(addr_resid, value);
  expected_slot = longint'(CornerLatency + FilterFirstSlot) + (longint'(1) << value[19:16]) +
      longint'(EnergyBlockPairs) + 1;
  tb_check(fail_slot == expected_slot, $sformatf(
           "RESIDUAL failure at slot %0d, expected %0d", fail_slot, expected_slot));
  source = silent ? "interferer" : "far end";
  $display("far_mid_probe %s: %s on at probe slot %0d, RESIDUAL failure at slot %0d", cable_name,
           source, start_slot, fail_slot);

  // silent line from here on
  mid_probe_quiet(silent);
  far_follows_link = 1'b1;
  clear_irqs();
  expect_after_check(1'b0, StartupCycles, passed);
  expect_status("retry", int'(phase_after_check(1'b0)), -1, 2);
  expect_irq("retry", IrqAttemptFailed, 1'b0);
  $display("far_mid_probe: retry reached phase %0d at probe slot %0d, %0d retries left",
           phase_after_check(1'b0), attempt_slot, 2);
  // the retry's gain comes from its own period alone
  read_tail_gain(gain);
  tail_truth_report(CornerLatency, gain);
  require_streams("far_mid_probe", '{SPhase, SDac, SResid});
endtask

// 2. the ADC clips in CORRELATE, the attempt fails with CLIP and retries follow
task automatic test_clip_probe();
  bit reached;
  bit passed;
  longint clip_slot;
  longint fail_slot;
  int clip_limit;
  logic [31:0] value;
  corner_begin(2 * StartupCycles + 200_000, 1'b0);
  apb_read(addr_clip, value);
  clip_limit = int'(value[15:0]);
  train_start(3);
  wait_phase(PhCorrelate, 20_000, reached);
  tb_check(reached, "CORRELATE not reached");
  if (!reached) return;
  wait_slots(longint'(rng_range(1000, 30_000)));
  clip_slot = attempt_slot;
  hek_chan_config("adc_offset", 4000.0);
  wait_slots(20);
  hek_chan_config("adc_offset", 0.0);
  wait_phase(PhBackoff, 400_000, reached);
  tb_check(reached, "the clipped probe did not fail");
  if (!reached) return;
  repeat (2) @(negedge clk);
  fail_slot = entry_slot[PhBackoff];
  expect_status("clipped probe", int'(PhBackoff), int'(CauseClip), 2);
  expect_irq("clipped probe", IrqAttemptFailed, 1'b1);
  tb_check(window_clips > clip_limit, $sformatf(
           "%0d clipped samples in the window, CLIP_LIMIT %0d", window_clips, clip_limit));
  tb_check(fail_slot == longint'(CornerLatency + FilterFirstSlot), $sformatf(
           "CLIP failure at slot %0d, expected the first filter slot %0d",
           fail_slot,
           CornerLatency + FilterFirstSlot
           ));
  $display(
      "clip_probe: offset at slot %0d for 20 slots, %0d clipped samples in the window (CLIP_LIMIT %0d), CLIP failure at slot %0d",
      clip_slot, window_clips, clip_limit, fail_slot);

  // the retry counts its own clips
  clear_irqs();
  window_clips = 0;
  expect_after_check(1'b0, StartupCycles, passed);
  expect_status("retry", int'(phase_after_check(1'b0)), -1, 2);
  tb_check(window_clips <= clip_limit, $sformatf(
           "%0d clipped samples in the retry's window", window_clips));
  $display("clip_probe: retry passed its checks with %0d clipped samples", window_clips);
  require_streams("clip_probe", '{SPhase, SDac, SResid});
endtask

// 3. a fractional ADC offset under an echo 20 dB below full scale
localparam real DcOffset = 0.37;
localparam real EchoRms = 204.8;

task automatic test_dc_fraction();
  bit reached;
  longint first;
  real power;
  real gain_db;
  real initial_db;
  real echo_rms;
  real dc;
  logic [31:0] value;
  corner_begin(StartupCycles, 1'b0);
  power = 0.0;
  for (int k = 0; k < NumEcTaps; k++) begin
    power += hek_chan_echo_tap(k, CornerLatency) * hek_chan_echo_tap(k, CornerLatency);
  end
  // the two phases share the span, so one sample sees half the taps
  gain_db = db10(EchoRms * EchoRms / (power / 2.0));
  hek_chan_config("echo_gain_db", gain_db);
  hek_chan_config("adc_offset", DcOffset);
  train_start();
  wait_phase(PhCorrelate, 20_000, reached);
  tb_check(reached, "CORRELATE not reached");
  if (!reached) return;
  ctrl_write(1'b0, 1'b1, CornerLatency);
  first = longint'(CornerLatency) + longint'(FilterFirstSlot);
  erle_arm(0, first, first + 255);
  while (!erle[0].done && cycle < cycle_budget) @(posedge clk);
  ctrl_write(1'b0, 1'b0, CornerLatency);
  tb_check(erle[0].done, "the initial ERLE window did not complete");
  initial_db = erle_db(0);
  echo_rms   = $sqrt(erle[0].echo_energy / real'(erle[0].samples));
  apb_read(addr_agc_dc, value);
  dc = real'($signed(value[31:12])) / 256.0;
  $display(
      "dc_fraction %s: echo %0.1f LSB rms (gain %0.2f dB), offset %0.2f LSB, loaded dc %0.3f LSB, initial ERLE %0.2f dB (model %0.2f, twin %0.2f) over pairs %0d..%0d",
      cable_name, echo_rms, gain_db, DcOffset, dc, initial_db, erle[0].model_db, erle[0].twin_db,
      erle[0].first, erle[0].last);
  tb_check(initial_db >= 45.0, "initial ERLE below 45 dB");
  tb_check(dc - DcOffset < 0.1 && DcOffset - dc < 0.1, $sformatf(
           "loaded dc %0.3f LSB for an offset of %0.2f LSB", dc, DcOffset));
  tb_check(echo_rms > 0.9 * EchoRms && echo_rms < 1.1 * EchoRms, $sformatf(
           "echo %0.1f LSB rms, expected about %0.1f", echo_rms, EchoRms));
  require_streams("dc_fraction", '{SPhase, SDac, SResid});
endtask

// 4. manual steps whose writes land in the update cycles, in bursts that cut
// CONVERGE slots to 9 cycles
int step_writes_at[16];

task automatic step_at_update(int direction, int update_cycle);
  longint start;
  // a transfer started at this falling edge completes three cycles later
  do @(negedge clk); while (slot_cycle != update_cycle - 3 || apb_busy);
  apb_max_gap = 0;
  apb_write(addr_step, 32'h1 | (32'(direction) << 1));
  apb_max_gap = 3;
  @(negedge clk);
  step_writes_at[slot_cycle]++;
  start = cycle;
  while (!pi_step && cycle - start < 40) @(posedge clk);
  tb_check(pi_step, "a manual step was not issued within 40 cycles");
  @(posedge clk);
endtask

task automatic test_step_in_lms();
  bit reached;
  int length;
  int nine_before;
  corner_begin(StartupCycles + 300_000, 1'b0);
  // CONVERGE lasts through every burst
  apb_write(addr_converge, 32'h0040_0FFF);
  train_start();
  startup_to(PhConverge, StartupCycles, reached);
  if (!reached) return;
  wait_slots(200);
  nine_before = stepped_short_slots;
  for (int burst = 0; burst < 12; burst++) begin
    length = rng_range(7, 11);
    for (int i = 0; i < length; i++) step_at_update(1, 8 + (i % 2));
    for (int i = 0; i < length; i++) step_at_update(0, 8 + (i % 2));
    wait_slots(longint'(rng_range(4, 40)));
  end
  wait_slots(100);
  expect_status("after the steps", int'(PhConverge));
  $display(
      "step_in_lms: step writes completed in slot cycle 8/9 %0d/%0d, stepped 9-cycle CONVERGE slots %0d, CONVERGE slots of 9/10/11 cycles %0d/%0d/%0d",
      step_writes_at[8], step_writes_at[9], stepped_short_slots - nine_before,
      slot_lengths[PhConverge][9], slot_lengths[PhConverge][10], slot_lengths[PhConverge][11]);
  tb_check(step_writes_at[8] >= 50 && step_writes_at[9] >= 50,
           "too few step writes completed in the update cycles");
  tb_check(stepped_short_slots - nine_before >= 10, "fewer than ten stepped 9-cycle slots");
  require_streams("step_in_lms", '{SPhase, SDac, SStep, SResid, SEqIn, SFfe, SSlicer});
endtask

// 5. START in DATA in slave mode: the stream stops at a slot boundary, and the
// far end then acts like a master that sees link loss and probes again
task automatic test_retrain_slave();
  bit reached;
  longint decisions_before;
  longint quiet_cycle;
  longint gap;
  int mark;
  string changes;
  corner_begin(3 * SlaveStartupCycles, 1'b1);
  far_check_on = 1'b1;
  train_start();
  startup_to(PhData, SlaveStartupCycles, reached);
  if (!reached) return;
  wait_slots(longint'(rng_range(2000, 4000)));
  decisions_before = decisions_total;
  repeat (rng_range(0, 11)) @(posedge clk);
  train_start();
  wait_phase(PhQuiet, 40, reached);
  tb_check(reached, "START in DATA did not enter QUIET");
  if (!reached) return;
  mark = phase_log.size() - 1;

  // The shared stand-in would keep the far end on from DATA into its probe, so
  // it is driven here: the master sends on for one activity window, waits out
  // its own quiet window after LINK_DOWN and probes for the stand-in's length.
  // one edge first, so that the shared stand-in has seen QUIET entry and will not start again later
  @(posedge clk);
  far_follows_link = 1'b0;
  wait_slots(300);
  quiet_cycle = entry_cycle[PhQuiet];
  gap = quiet_cycle - last_decision_cycle;
  if (ppm != 0.0) begin
    tb_check(slot_lengths[PhData][9] + slot_lengths[PhData][11] > 0,
             "no 9 or 11-cycle slot in DATA");
  end
  tb_check(decisions_total > decisions_before, "no decisions in DATA");
  tb_check(gap > 0 && gap <= 11, $sformatf(
           "the last decision came %0d cycles before QUIET, not in the last DATA slot", gap));
  tb_check(dut.phase == PhQuiet, "the slave left QUIET while the master still sent data");
  $display(
      "retrain_slave: %0d decisions checked against the far end, %0d errors, last decision %0d cycles before QUIET, DATA slots of 9/10/11 cycles %0d/%0d/%0d",
      far_decisions, far_errors, gap, slot_lengths[PhData][9], slot_lengths[PhData][10],
      slot_lengths[PhData][11]);
  far_stop_now();
  wait_slots(10 * EnergyBlockPairs);
  far_start_now();
  wait_slots(StandInBlocks * EnergyBlockPairs);
  far_stop_now();
  stand_in = StandInDone;
  far_follows_link = 1'b1;

  startup_to(PhData, SlaveStartupCycles, reached);
  changes = "";
  for (int i = mark; i < phase_log.size(); i++) begin
    changes = {changes, $sformatf(" %0d@%0d", phase_log[i], phase_log_cycle[i] - quiet_cycle)};
  end
  $display("retrain_slave: phase changes after the retrain (phase@cycles):%s", changes);
  if (!reached) return;
  wait_slots(5000);
  expect_status("after the retrain", int'(PhData));
  $display(
      "retrain_slave: PROBE again %0d cycles after QUIET entry, DATA at probe slot %0d, %0d decisions in all, %0d errors",
      entry_cycle[PhProbe] - quiet_cycle, entry_slot[PhData], far_decisions, far_errors);
  tb_check(far_syncs == 2, $sformatf("the decisions were aligned %0d times", far_syncs));
  tb_check(far_errors == 0, $sformatf("%0d decisions differ from the far end", far_errors));
  require_streams("retrain_slave", '{SPhase, SDac, STxReq, SStep, SDecision, SSlicer});
endtask

// 6. reset in the middle of every phase
int reset_outcomes;

// the block's registers must hold their reset values
task automatic check_reset_values(string where);
  logic [31:0] value;
  foreach (regs[i]) begin
    apb_read(regs[i].addr, value);
    tb_check((value & regs[i].reset_known) == (regs[i].reset_value & regs[i].reset_known),
             $sformatf("%s: %s is 0x%08x", where, regs[i].name, value));
  end
endtask

// Assert reset mid-cycle and release it at an edge. With straddle set, the
// setup phase of a write of START goes out before reset and its access phase
// after it, which must fail at once and leave the block in IDLE.
task automatic reset_with_access(input string where, input bit straddle);
  logic [31:0] value;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  if (straddle) begin
    apb_drive(1'b1, 1'b0, 1'b1, addr_train, TrainStart | (1 << TrainRetriesShift));
    @(posedge clk);
    apb_drive(1'b1, 1'b1, 1'b1, addr_train, TrainStart | (1 << TrainRetriesShift));
  end
  #(rng_range(1, LowPs + HighPs - 3));
  rst_n = 1'b0;
  repeat (rng_range(2, 6)) @(posedge clk);
  rst_n <= 1'b1;
  if (straddle) begin
    @(posedge clk);
    tb_check(pready && pslverr, $sformatf(
             "%s: the straddling access did not end in its first cycle with pslverr", where));
  end

  // a write in the first free cycle, then its one wait state
  apb_drive(1'b1, 1'b0, 1'b1, addr_tdr_start, 32'h0000_0055);
  @(posedge clk);
  apb_drive(1'b1, 1'b1, 1'b1, addr_tdr_start, 32'h0000_0055);
  @(posedge clk);
  tb_check(!pready, $sformatf("%s: pready in the first access cycle after reset", where));
  @(posedge clk);
  tb_check(pready && !pslverr, $sformatf("%s: the first write after reset did not complete", where
           ));
  apb_drive(1'b0, 1'b0, 1'b0, 0, '0);
  apb_busy = 1'b0;
  apb_read(addr_tdr_start, value);
  tb_check(value == 32'h55, $sformatf("%s: the first write after reset was lost", where));
  apb_write(addr_tdr_start, 32'h8);
  expect_status(where, int'(PhIdle), int'(CauseNone), 0);
  check_reset_values(where);
  reset_outcomes++;
endtask

task automatic test_reset_phases();
  hek_phase_e targets[$];
  bit reached;
  bit straddle;
  string access;
  targets = '{
      PhIdle,
      PhQuiet,
      PhProbe,
      PhCorrelate,
      PhBackoff,
      PhFail,
      PhLoad,
      PhHold,
      PhConverge,
      PhData
  };
  corner_begin(6 * StartupCycles, 1'b0);
  apb_write(addr_backoff, 32'hFF04_ACE1);
  foreach (targets[t]) begin
    straddle = t % 2 == 1;
    case (targets[t])
      PhIdle: wait_slots(30);
      PhBackoff, PhFail: begin
        enter_phase(targets[t], reached);
        if (!reached) continue;
      end
      PhHold: begin
        far_follows_link = 1'b0;
        train_start();
        wait_phase(PhLoad, StartupCycles, reached);
        if (reached) expect_after_check(1'b0, StartupCycles, reached);
        // a silent far end keeps HOLD going until the reset
        if (!reached) begin
          far_follows_link = 1'b1;
          continue;
        end
      end
      default: begin
        train_start();
        wait_phase(targets[t], StartupCycles, reached);
        tb_check(reached, $sformatf("phase %0d not reached", targets[t]));
        if (!reached) continue;
      end
    endcase
    // well inside the phase, short of its end
    case (targets[t])
      PhProbe: wait_slots(longint'(rng_range(10, 80)));
      PhBackoff, PhFail, PhIdle: repeat (rng_range(1, 5)) @(posedge clk);
      default: wait_slots(longint'(rng_range(10, 200)));
    endcase
    tb_check(dut.phase == targets[t], $sformatf("phase %0d ended before the reset", targets[t]));
    reset_with_access($sformatf("reset in phase %0d", targets[t]), straddle);
    tb_check(orphan_accesses == (t + 1) / 2, $sformatf(
             "%0d accesses without setup after %0d straddles", orphan_accesses, (t + 1) / 2));
    corner_settings(1'b0);
    apb_write(addr_backoff, 32'hFF04_ACE1);
    far_follows_link = 1'b1;
    access = straddle ? "a straddling write of START, then a write" : "a write";
    $display(
        "reset_phases: reset in phase %0d, %s from the first free cycle, IDLE and reset values after it",
        targets[t], access);
  end
  tb_check(reset_outcomes == targets.size(), $sformatf(
           "%0d of %0d resets checked", reset_outcomes, targets.size()));
  require_streams("reset_phases", '{SPhase, SDac, SResid, STxReq});
endtask

// 7. DATA on the suite's cable in both modes
task automatic link_one(input bit role, output bit reached);
  real snr;
  longint data_slot;
  string mode;
  mode = role ? "slave" : "master";
  train_start();
  startup_to(PhData, role ? SlaveStartupCycles : StartupCycles, reached);
  if (!reached) return;
  data_slot = entry_slot[PhData];
  snr_error_sum = 0.0;
  snr_count = 0;
  snr_on = 1'b1;
  wait_slots(20_000);
  snr_on = 1'b0;
  slicer_snr(snr);
  expect_status("after 20,000 DATA symbols", int'(PhData));
  $display(
      "link_all %s %s: DATA at probe slot %0d, slicer SNR %0.2f dB, %0d symbol errors in %0d decisions",
      cable_name, mode, data_slot, snr, far_errors, far_decisions);
  tb_check(far_decisions >= 19_900, $sformatf("only %0d decisions checked", far_decisions));
  tb_check(far_errors == 0, $sformatf("%0d symbol errors", far_errors));
endtask

task automatic test_link_all();
  bit reached;
  corner_begin(StartupCycles + SlaveStartupCycles + 500_000, 1'b0);
  far_check_on = 1'b1;
  link_one(1'b0, reached);
  train_stop();
  wait_phase(PhIdle, 200, reached);
  // The echo of our last DATA symbols must die out before QUIET, because the
  // stand-in probe starts at the third block and a slave arms only after a quiet one.
  wait_slots(400);
  far_errors = 0;
  far_decisions = 0;
  ctrl_write(1'b1, 1'b0, CornerLatency);
  link_one(1'b1, reached);
  tb_check(far_syncs == 2, $sformatf("the decisions were aligned %0d times", far_syncs));
  require_streams("link_all", '{SPhase, SDac, STxReq, SResid, SEqIn, SFfe, SSlicer, SDecision});
endtask

// 8. every PCS symbol reaches the DAC once and in order, slave mode with the loop stepping
task automatic test_pcs_order();
  bit reached;
  corner_begin(SlaveStartupCycles + 300_000, 1'b1);
  pcs_bad_permille = 10;
  train_start();
  startup_to(PhData, SlaveStartupCycles, reached);
  if (!reached) return;
  wait_slots(20_000);
  train_stop();
  repeat (100) @(posedge clk);
  $display(
      "pcs_order %0.1f ppm: %0d symbols taken, %0d sent in CONVERGE and DATA, %0d of them 2'b10, %0d loop steps, DATA slots of 9/10/11 cycles %0d/%0d/%0d",
      ppm, symbols_taken, sent_in_link, bad_codes_taken, matched[SStep], slot_lengths[PhData][9],
      slot_lengths[PhData][10], slot_lengths[PhData][11]);
  tb_check(symbols_taken >= 20_000, $sformatf("only %0d PCS symbols taken", symbols_taken));
  tb_check(taken_in_link == symbols_taken, "the request count and the taken count differ");
  tb_check(sent_in_link == symbols_taken, $sformatf(
           "%0d symbols taken, %0d sent in CONVERGE and DATA slots", symbols_taken, sent_in_link));
  tb_check(taken_q.size() == 0, "PCS symbols taken and never sent");
  tb_check(slot_lengths[PhData][9] + slot_lengths[PhData][11] > 0,
           "the timing loop made no 9 or 11-cycle slot");
  require_streams("pcs_order", '{STxReq, SDac, SStep});
endtask

// the phase changes logged since mark must be exactly these
function automatic void expect_phases(string where, int mark, hek_phase_e expected[$]);
  string seen;
  bit same;
  seen = "";
  for (int i = mark; i < phase_log.size(); i++) seen = {seen, $sformatf(" %0d", phase_log[i])};
  same = phase_log.size() - mark == expected.size();
  foreach (expected[i]) begin
    if (same && phase_log[mark+i] != int'(expected[i])) same = 1'b0;
  end
  tb_check(same, $sformatf("%s: phase changes%s, expected %p", where, seen, expected));
endfunction

// start cycles of the latest slots
longint slot_start_log  [$];
longint slot_start_seen;

always @(negedge clk) begin : slot_start_monitor
  if (rst_n && slot_valid && slot_now != slot_start_seen) begin
    slot_start_log.push_back(cycle - 1);
    if (slot_start_log.size() > 16) void'(slot_start_log.pop_front());
  end
  slot_start_seen = slot_now;
end

function automatic longint first_slot_start_from(longint earliest);
  foreach (slot_start_log[i]) begin
    if (slot_start_log[i] >= earliest) return slot_start_log[i];
  end
  return -1;
endfunction

// A command takes effect at the first slot start two or more cycles after its
// write, or 12 cycles after it when no slot starts before then.
task automatic expect_command_entry(string where, int mark, longint write_cycle);
  longint expected_cycle;
  if (phase_log.size() <= mark) return;
  expected_cycle = strobes_on ? first_slot_start_from(write_cycle + 2) : write_cycle + 12;
  tb_check(phase_log_cycle[mark] == expected_cycle, $sformatf(
           "%s: phase %0d from cycle %0d, expected from cycle %0d after the write in cycle %0d",
           where,
           phase_log[mark],
           phase_log_cycle[mark],
           expected_cycle,
           write_cycle
           ));
endtask

// Two HEK_TRAIN writes back to back, completing three cycles apart. With strobes
// running they complete in slot cycles 4 and 7 of one slot, so the first is still
// pending when the second lands.
task automatic train_pair(input logic [31:0] first, input logic [31:0] second,
                          output longint second_cycle);
  longint first_cycle;
  longint first_slot;
  if (strobes_on) begin
    do @(negedge clk); while (slot_cycle != 1 || apb_busy);
  end
  apb_max_gap = 0;
  apb_write(addr_train, first);
  first_cycle = last_write_cycle;
  first_slot  = slot_now;
  apb_write(addr_train, second);
  second_cycle = last_write_cycle;
  apb_max_gap  = 3;
  tb_check(second_cycle - first_cycle == 3, $sformatf(
           "the two writes completed %0d cycles apart", second_cycle - first_cycle));
  tb_check(slot_now == first_slot, "a slot started between the two writes");
endtask

// 9. START and STOP in one write, and a command written over a pending one
task automatic test_train_commands();
  int mark;
  longint write_cycle;
  logic [31:0] value;
  corner_begin(200_000, 1'b0);
  wait_slots(20);

  // START replaced by STOP never takes effect, so RETRIES_LEFT keeps its reset value
  mark = phase_log.size();
  train_pair(TrainStart | (2 << TrainRetriesShift), TrainStop | (1 << TrainRetriesShift),
             write_cycle);
  wait_slots(4);
  expect_phases("START replaced by STOP", mark, '{});
  expect_status("START replaced by STOP", int'(PhIdle), int'(CauseNone), 0);

  // STOP replaced by START
  mark = phase_log.size();
  train_pair(TrainStop | (1 << TrainRetriesShift), TrainStart | (2 << TrainRetriesShift),
             write_cycle);
  wait_slots(4);
  expect_phases("STOP replaced by START", mark, '{PhQuiet});
  expect_command_entry("STOP replaced by START", mark, write_cycle);
  expect_status("STOP replaced by START", int'(PhQuiet), int'(CauseNone), 2);

  // START and STOP together in QUIET: STOP wins and the retry count is not reloaded
  wait_slots(longint'(rng_range(5, 100)));
  repeat (rng_range(0, 9)) @(posedge clk);
  mark = phase_log.size();
  apb_write(addr_train, TrainStart | TrainStop | (1 << TrainRetriesShift));
  write_cycle = last_write_cycle;
  wait_slots(4);
  expect_phases("START and STOP in QUIET", mark, '{PhIdle});
  expect_command_entry("START and STOP in QUIET", mark, write_cycle);
  expect_status("START and STOP in QUIET", int'(PhIdle), int'(CauseNone), 2);
  apb_read(addr_train, value);
  tb_check(value == (1 << TrainRetriesShift), $sformatf(
           "HEK_TRAIN reads 0x%08x after START and STOP with RETRIES 1", value));

  // the same three cases with the strobes stopped, where no slot starts
  strobes_on = 1'b0;
  repeat (40) @(posedge clk);
  mark = phase_log.size();
  train_pair(TrainStart | (3 << TrainRetriesShift), TrainStop | (1 << TrainRetriesShift),
             write_cycle);
  repeat (40) @(posedge clk);
  expect_phases("START replaced by STOP without strobes", mark, '{});
  expect_status("START replaced by STOP without strobes", int'(PhIdle), int'(CauseNone), 2);

  // QUIET without strobes fails with STROBE_LOSS, then START and STOP leave FAIL for IDLE
  mark = phase_log.size();
  train_pair(TrainStop | (1 << TrainRetriesShift), TrainStart | (3 << TrainRetriesShift),
             write_cycle);
  repeat (60) @(posedge clk);
  expect_phases("STOP replaced by START without strobes", mark, '{PhQuiet, PhFail});
  expect_command_entry("STOP replaced by START without strobes", mark, write_cycle);
  expect_status("QUIET without strobes", int'(PhFail), int'(CauseStrobeLoss), 3);
  mark = phase_log.size();
  apb_write(addr_train, TrainStart | TrainStop | (3 << TrainRetriesShift));
  write_cycle = last_write_cycle;
  repeat (40) @(posedge clk);
  expect_phases("START and STOP in FAIL without strobes", mark, '{PhIdle});
  expect_command_entry("START and STOP in FAIL without strobes", mark, write_cycle);
  expect_status("START and STOP in FAIL without strobes", int'(PhIdle), int'(CauseStrobeLoss), 3);
  strobes_on = 1'b1;
  wait_slots(20);
  $display("train_commands: %0d phase changes, %0d APB reads compared with the model",
           phase_log.size(), read_checks);
  require_streams("train_commands", '{SPhase, SDac});
endtask

// An attempt that fails with TIMEOUT in HOLD or CONVERGE, its phase changes logged
// from mark on. The interrupts are cleared in HOLD, and mark moves past the failure.
task automatic expect_timeout(input string where, inout int mark, input hek_phase_e timed_out,
                              input longint timeout_slots, input hek_phase_e after,
                              input int retries_left, output bit reached);
  hek_phase_e phases[$];
  logic [31:0] value;
  int phase;
  int retries;
  int cause;
  longint slots;
  int unsigned events;
  wait_phase(PhHold, 500_000, reached);
  tb_check(reached, $sformatf("%s: HOLD not reached", where));
  if (!reached) return;
  clear_irqs();
  if (timed_out == PhConverge) begin
    wait_phase(PhConverge, 100_000, reached);
    tb_check(reached, $sformatf("%s: CONVERGE not reached", where));
    if (!reached) return;
  end
  wait_phase(after, 11 * timeout_slots + 100, reached);
  tb_check(reached, $sformatf("%s: phase %0d not reached", where, after));
  if (!reached) return;
  repeat (2) @(negedge clk);

  // phases, the length of the phase that timed out, status and interrupts
  phases = '{PhQuiet, PhProbe, PhCorrelate, PhLoad, PhHold};
  if (timed_out == PhConverge) phases.push_back(PhConverge);
  phases.push_back(after);
  expect_phases(where, mark, phases);
  slots = entry_slot[after] - entry_slot[timed_out];
  tb_check(slots == (timeout_slots > 0 ? timeout_slots : 1), $sformatf(
           "%s: phase %0d lasted %0d slots", where, timed_out, slots));
  read_status(phase, retries, cause);
  tb_check(cause == int'(CauseTimeout), $sformatf("%s: cause %0d", where, cause));
  tb_check(retries == retries_left, $sformatf(
           "%s: retries left %0d, expected %0d", where, retries, retries_left));
  if (after == PhFail) tb_check(phase == int'(PhFail), $sformatf("%s: phase %0d", where, phase));
  apb_read(addr_irq_status, value);
  events = 1 << IrqAttemptFailed;
  if (after == PhFail) events |= 1 << IrqFailed;
  tb_check(value[7:0] == events[7:0], $sformatf(
           "%s: interrupt status 0x%02x, expected 0x%02x", where, value[7:0], events[7:0]));
  tb_check(irq, $sformatf("%s: irq_o low", where));
  $display("%s: phase %0d timed out after %0d slots, then phase %0d, cause %0d, %0d retries left",
           where, timed_out, slots, after, cause, retries);
  mark += phases.size();
endtask

// 10. a master in HOLD whose slave never answers: BACKOFF without using a retry
localparam logic [31:0] PeerTimeoutOne = 32'h0002_1002;
localparam logic [31:0] PeerTimeoutZero = 32'h0002_0002;

task automatic test_hold_timeout();
  bit reached;
  int mark;
  corner_begin(1_100_000, 1'b0);
  far_follows_link = 1'b0;
  apb_write(addr_peer, PeerTimeoutOne);
  mark = phase_log.size();
  train_start(0);
  expect_timeout("hold_timeout PEER_TIMEOUT 1", mark, PhHold, 1024, PhBackoff, 0, reached);
  if (!reached) return;

  // the next attempt follows the backoff, and a timeout of 0 ends HOLD at its first slot start
  apb_write(addr_peer, PeerTimeoutZero);
  expect_timeout("hold_timeout PEER_TIMEOUT 0", mark, PhHold, 0, PhBackoff, 0, reached);
  if (!reached) return;
  train_stop();
  wait_phase(PhIdle, 200, reached);
  tb_check(reached, "STOP did not enter IDLE");
  require_streams("hold_timeout", '{SPhase, SDac, SResid});
endtask

// 11. CONVERGE times out when no symbol is good: BACKOFF with a retry, then FAIL
task automatic test_converge_timeout();
  bit reached;
  int mark;
  corner_begin(1_100_000, 1'b0);
  // DATA_THR 0, as mse is never below it
  apb_write(addr_mse_thr, 32'h4000_0000);
  apb_write(addr_converge, 32'h0040_0A01);
  mark = phase_log.size();
  train_start(1);
  expect_timeout("converge_timeout CONV_TIMEOUT 1", mark, PhConverge, 1024, PhBackoff, 0, reached);
  if (!reached) return;

  apb_write(addr_converge, 32'h0040_0A00);
  expect_timeout("converge_timeout CONV_TIMEOUT 0", mark, PhConverge, 0, PhFail, 0, reached);
  if (!reached) return;
  train_stop();
  wait_phase(PhIdle, 200, reached);
  tb_check(reached, "STOP did not enter IDLE");
  require_streams("converge_timeout", '{SPhase, SDac, STxReq, SResid, SEqIn, SFfe, SSlicer});
endtask

function automatic bit is_corner_test(string name);
  case (name)
    "far_mid_probe", "clip_probe", "dc_fraction", "step_in_lms", "retrain_slave", "reset_phases",
        "link_all", "pcs_order", "train_commands", "hold_timeout", "converge_timeout":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_corner_test(string name);
  case (name)
    "far_mid_probe": test_far_mid_probe();
    "clip_probe": test_clip_probe();
    "dc_fraction": test_dc_fraction();
    "step_in_lms": test_step_in_lms();
    "retrain_slave": test_retrain_slave();
    "reset_phases": test_reset_phases();
    "link_all": test_link_all();
    "pcs_order": test_pcs_order();
    "train_commands": test_train_commands();
    "hold_timeout": test_hold_timeout();
    "converge_timeout": test_converge_timeout();
    default: tb_error($sformatf("unknown corner test %s", name));
  endcase
endtask
