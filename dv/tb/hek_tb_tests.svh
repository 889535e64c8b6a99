// Tests of the top level, selected by +TEST

localparam longint StartupCycles = 1_200_000;
localparam int PollCycles = 400;

// The far end is a C source with no probe of its own. A master listens for it
// in HOLD, so it starts when the master enters HOLD. A slave waits in QUIET for
// a master's probe, so there the far end stands in for one: it sends for
// StandInBlocks energy blocks from the third block of QUIET on, a little more
// than the slave's run of 512, and then stays silent until the slave reaches
// CONVERGE. Its own probe and residual check see a quiet line.
localparam longint StandInBlocks = 520;

typedef enum int {
  StandInWaiting,
  StandInSending,
  StandInDone
} tb_stand_in_e;

bit far_follows_link;
bit far_running;
bit attempt_slave;
tb_stand_in_e stand_in;
longint stand_in_slot;
hek_phase_e manager_phase;

function automatic void far_start_now();
  hek_chan_config("far_stop", -1.0);
  hek_chan_config("far_start", real'((cycle - chan_epoch) / 10 + 1));
  far_running = 1'b1;
endfunction

function automatic void far_stop_now();
  hek_chan_config("far_stop", real'((cycle - chan_epoch) / 10 + 1));
  far_running = 1'b0;
endfunction

always @(posedge clk) begin : far_end_manager
  hek_phase_e phase;
  phase = hek_phase_e'(dut.phase);
  if (!rst_n) begin
    tb_slave = 1'b0;
    manager_phase = PhIdle;
  end else if (far_follows_link) begin
    // ROLE is taken at QUIET entry
    if (phase == PhQuiet && manager_phase != PhQuiet) begin
      attempt_slave = tb_slave;
      stand_in = StandInWaiting;
      stand_in_slot = slot_now;
    end
    manager_phase = phase;
    if (phase == PhQuiet && attempt_slave) begin
      if (stand_in == StandInWaiting && slot_now - stand_in_slot >= 2 * EnergyBlockPairs) begin
        far_start_now();
        stand_in = StandInSending;
        stand_in_slot = slot_now;
      end else if (stand_in == StandInSending &&
                   slot_now - stand_in_slot >= StandInBlocks * EnergyBlockPairs) begin
        far_stop_now();
        stand_in = StandInDone;
      end
    end else begin
      if (!far_running && (phase == PhHold || phase == PhConverge)) far_start_now();
      if (far_running && phase != PhHold && phase != PhConverge && phase != PhData) far_stop_now();
    end
  end
end

// HEK_PEER for a far end that starts at HOLD entry: no slave probes here, so
// the default window of 548 blocks, sized for a slave's whole probe and
// residual check, would only add some 35,000 slots to every master startup.
// Two loud blocks end HOLD, and a slave needs two quiet blocks after the stand-in.
localparam logic [31:0] TestPeer = 32'h0002_4002;

task automatic begin_test(longint budget, bit link_settings = 1'b1);
  cycle_budget = budget;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  if (link_settings) apb_write(addr_peer, TestPeer);
endtask

task automatic expect_status(string where, int phase, int cause = -1, int retries_left = -1);
  int got_phase;
  int got_retries;
  int got_cause;
  read_status(got_phase, got_retries, got_cause);
  tb_check(got_phase == phase, $sformatf("%s: phase %0d, expected %0d", where, got_phase, phase));
  if (cause >= 0) begin
    tb_check(got_cause == cause, $sformatf("%s: cause %0d, expected %0d", where, got_cause, cause));
  end
  if (retries_left >= 0) begin
    tb_check(got_retries == retries_left, $sformatf(
             "%s: retries left %0d, expected %0d", where, got_retries, retries_left));
  end
endtask

task automatic expect_irq(string where, int bit_number, bit value);
  logic [31:0] status;
  apb_read(addr_irq_status, status);
  tb_check(status[bit_number] == value, $sformatf(
           "%s: interrupt status bit %0d is %0d", where, bit_number, status[bit_number]));
endtask

task automatic clear_irqs();
  apb_write(addr_irq_status, 32'hFF);
endtask

// the model must have been compared on these streams
function automatic void require_streams(string where, tb_stream_e streams[$]);
  foreach (streams[i]) begin
    tb_check(matched[streams[i]] > 0, $sformatf(
             "%s: no %s transaction was compared", where, stream_name(streams[i])));
  end
endfunction

task automatic startup_to(input hek_phase_e target, input longint max_cycles, output bit reached);
  int seen[$];
  poll_phase(target, max_cycles, PollCycles, reached, seen);
  if (!reached) begin
    tb_error($sformatf("phase %0d not reached, phases seen %p", target, seen));
  end
endtask

// 1. reset values, access types, errors, W1C and reset straddling
task automatic test_reset_apb();
  logic [31:0] value;
  logic [31:0] data;
  logic [31:0] kept[$];
  int collisions;
  bit expect_set;
  longint event_cycle;
  begin_test(400_000, 1'b0);

  // reset values
  foreach (regs[i]) begin
    apb_read(regs[i].addr, value);
    tb_check((value & regs[i].reset_known) == (regs[i].reset_value & regs[i].reset_known),
             $sformatf(
             "%s resets to 0x%08x, expected 0x%08x", regs[i].name, value, regs[i].reset_value));
  end

  // the two low address bits are ignored
  for (int low = 1; low < 4; low++) begin
    apb_read(addr_id + low, value);
    tb_check(value == 32'h4845_4B01, $sformatf("HEK_ID at offset +%0d reads 0x%08x", low, value));
  end

  // read-write fields keep what is written, unused bits read 0
  foreach (regs[i]) begin
    if (regs[i].access != AccRw || regs[i].addr == addr_train) continue;
    data = 32'(rng_next());
    apb_write(regs[i].addr, data);
    apb_read(regs[i].addr, value);
    tb_check(value == (data & regs[i].write_mask & regs[i].read_mask), $sformatf(
             "%s wrote 0x%08x, read 0x%08x", regs[i].name, data, value));
    apb_write(regs[i].addr, regs[i].reset_value);
  end

  // START and STOP read 0, RETRIES holds
  apb_write(addr_train, TrainStop | (2 << TrainRetriesShift));
  apb_read(addr_train, value);
  tb_check(value == (2 << TrainRetriesShift), $sformatf("HEK_TRAIN reads 0x%08x", value));
  expect_status("after STOP in IDLE", int'(PhIdle));
  apb_write(addr_train, 3 << TrainRetriesShift);

  // write-only HEK_STEP reads 0
  apb_write(addr_step, 32'h2);
  apb_read(addr_step, value);
  tb_check(value == 0, $sformatf("HEK_STEP reads 0x%08x", value));

  // read-only registers refuse writes and keep their value
  foreach (regs[i]) begin
    if (regs[i].access != AccRo) continue;
    apb_read(regs[i].addr, value);
    kept.push_back(value);
    apb_write(regs[i].addr, 32'(rng_next()), 1'b1);
    apb_read(regs[i].addr, data);
    if (regs[i].addr != addr_status && regs[i].addr != addr_coef_data) begin
      tb_check(data == value, $sformatf("%s changed by a refused write", regs[i].name));
    end
  end

  // unmapped offsets
  for (int addr = 0; addr < 'h100; addr += 4) begin
    if (reg_index(addr) >= 0) continue;
    apb_read(addr, value, 1'b1);
    apb_write(addr, 32'hFFFF_FFFF, 1'b1);
  end
  foreach (regs[i]) begin
    if (regs[i].access != AccRw) continue;
    apb_read(regs[i].addr, value);
    tb_check(value == (regs[i].reset_value & regs[i].read_mask), $sformatf(
             "%s changed after writes to unmapped offsets", regs[i].name));
  end

  // W1C on COEF_READY, raised by an FFE readback while the equalizer is idle
  apb_write(addr_irq_enable, 32'h1 << IrqCoefReady);
  apb_write(addr_coef_sel, 32'h1 << CoefBankShift);
  repeat (24) @(posedge clk);
  tb_check(irq, "no interrupt after an FFE readback in IDLE");
  expect_irq("readback", IrqCoefReady, 1'b1);
  apb_read(addr_coef_data, value);
  tb_check(value[CoefValid], "COEF_DATA not valid 24 cycles after the select in IDLE");
  apb_write(addr_irq_status, 32'h0);
  expect_irq("write of 0", IrqCoefReady, 1'b1);
  apb_write(addr_irq_status, 32'h1 << IrqCoefReady);
  expect_irq("W1C", IrqCoefReady, 1'b0);
  @(posedge clk);
  tb_check(!irq, "interrupt still high after the W1C");

  // event and W1C in one cycle: sweep the clear across the capture. An FFE word in
  // IDLE is captured sooner than a second write can complete, so the DFE bank, whose
  // idle capture waits for its read rotation, is used here.
  apb_max_gap = 0;
  collisions  = 0;
  for (int delay = 0; delay < 24; delay++) begin
    apb_write(addr_coef_sel, (32'h2 << CoefBankShift) | 32'(delay % 16));
    irq_rise_cycle = -1;
    repeat (delay) @(posedge clk);
    apb_write(addr_irq_status, 32'h1 << IrqCoefReady);
    repeat (24) @(posedge clk);
    if (irq_rise_cycle < 0) begin
      event_cycle = -1;
      expect_set  = 1'b0;
    end else begin
      event_cycle = irq_rise_cycle - 1;
      expect_set  = last_write_cycle <= event_cycle;
      if (last_write_cycle == event_cycle) collisions++;
    end
    tb_check(event_cycle >= 0, $sformatf("sweep %0d: COEF_READY never rose", delay));
    expect_irq($sformatf("sweep %0d", delay), IrqCoefReady, expect_set);
    apb_write(addr_irq_status, 32'h1 << IrqCoefReady);
  end
  tb_check(collisions > 0, "no W1C met the COEF_READY event in one cycle");
  $display("reset_apb: %0d W1C clears met the event in their cycle", collisions);
  apb_max_gap = 3;

  // an access straddling reset: setup before, access after, completes at once with an error
  for (int kind = 0; kind < 2; kind++) begin
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    @(posedge clk);
    apb_drive(1'b1, 1'b0, kind == 0, kind == 0 ? addr_ctrl : addr_id, 32'h0000_F71F);
    @(posedge clk);
    apb_drive(1'b1, 1'b1, kind == 0, kind == 0 ? addr_ctrl : addr_id, 32'h0000_F71F);
    #(rng_range(1, LowPs + HighPs - 3));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    tb_check(pready && pslverr,
             "the straddling access did not end in its first cycle with pslverr");
    tb_check(prdata == 0, "the straddling read returned data");
    apb_drive(1'b0, 1'b0, 1'b0, 0, '0);
    apb_busy = 1'b0;
    apb_read(addr_ctrl, value);
    tb_check(value == (regs[reg_index(addr_ctrl)].reset_value), $sformatf(
             "the straddling write changed HEK_CTRL to 0x%08x", value));
  end
  tb_check(orphan_accesses == 2, $sformatf("%0d accesses without setup seen", orphan_accesses));

  // the first cycle after reset accepts a setup phase
  for (int kind = 0; kind < 2; kind++) begin
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    @(posedge clk);
    #(rng_range(1, LowPs + HighPs - 3));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb_drive(1'b1, 1'b0, kind == 0, kind == 0 ? addr_tdr_start : addr_id, 32'h0000_0042);
    @(posedge clk);
    apb_drive(1'b1, 1'b1, kind == 0, kind == 0 ? addr_tdr_start : addr_id, 32'h0000_0042);
    @(posedge clk);
    tb_check(!pready, "pready in the first access cycle after reset");
    @(posedge clk);
    tb_check(pready && !pslverr, "the first transfer after reset did not complete cleanly");
    if (kind == 1) tb_check(prdata == 32'h4845_4B01, "HEK_ID wrong in the first read after reset");
    apb_drive(1'b0, 1'b0, 1'b0, 0, '0);
    apb_busy = 1'b0;
    if (kind == 0) begin
      apb_read(addr_tdr_start, value);
      tb_check(value == 32'h42, "the first write after reset was lost");
    end
  end

  // reset in mid-training, then an access in the first cycle after it
  far_follows_link = 1'b1;
  train_start();
  wait_phase(PhCorrelate, 20_000, expect_set);
  tb_check(expect_set, "CORRELATE not reached before the mid-training reset");
  repeat (rng_range(10, 500)) @(posedge clk);
  reset_pulse(rng_range(2, 8));
  apb_read(addr_status, value);
  tb_check(value[3:0] == PhIdle, "the phase is not IDLE after a reset in CORRELATE");
  foreach (regs[i]) begin
    apb_read(regs[i].addr, value);
    tb_check((value & regs[i].reset_known) == (regs[i].reset_value & regs[i].reset_known),
             $sformatf("%s is 0x%08x after the mid-training reset", regs[i].name, value));
  end
  repeat (200) @(posedge clk);
  tb_check(symbols_taken == 0, "PCS symbols taken outside CONVERGE and DATA");
  train_start();
  wait_phase(PhProbe, 20_000, expect_set);
  tb_check(expect_set, "no new attempt after the mid-training reset");
  require_streams("reset_apb", '{SPhase, SDac});
  tb_check(read_checks > 100, "too few reads compared with the model");
endtask

// 2. master startup to DATA, decisions against the far end
task automatic test_startup_master();
  int seen[$];
  bit reached;
  begin_test(StartupCycles + 300_000);
  far_follows_link = 1'b1;
  far_check_on = 1'b1;
  snr_on = 1'b1;
  apb_write(addr_irq_enable, 32'hFF);
  train_start();
  poll_phase(PhData, StartupCycles, PollCycles, reached, seen);
  tb_check(reached, $sformatf("DATA not reached, phases seen %p", seen));
  tb_check(
      seen.size() >= 7 && seen[$-6] == int'(PhQuiet) && seen[$-5] == int'(PhProbe) &&
               seen[$-4] == int'(PhCorrelate) && seen[$-3] == int'(PhLoad) &&
               seen[$-2] == int'(PhHold) && seen[$-1] == int'(PhConverge),
      $sformatf("phases seen %p", seen));
  expect_irq("DATA", IrqLinkUp, 1'b1);
  expect_irq("DATA", IrqTdrDone, 1'b1);
  expect_irq("DATA", IrqAttemptFailed, 1'b0);
  wait_slots(20_000);
  expect_status("after 20,000 DATA symbols", int'(PhData));
  $display("startup_master: %0d decisions against the far end, %0d errors, SNR %0.1f dB",
           far_decisions, far_errors, db10(
           (2.0 / 3.0) * 8192.0 * 8192.0 * real'(snr_count) / snr_error_sum));
  tb_check(far_decisions > 19_000, "too few decisions checked");
  tb_check(far_errors == 0, $sformatf("%0d symbol errors", far_errors));
  require_streams("startup_master",
                  '{SPhase, SDac, STxReq, SResid, SEqIn, SFfe, SSlicer, SDecision});
endtask

// 3. 9, 10 and 11-cycle slots from manual phase steps
bit steps_on;
int bursts_done;

// one manual step, then wait until it is issued so that the next one is not merged
task automatic step_once(int direction);
  longint start;
  apb_write(addr_step, 32'h1 | (32'(direction) << 1));
  start = cycle;
  while (!pi_step && cycle - start < 40) @(posedge clk);
  tb_check(pi_step, "a manual step was not issued within 40 cycles");
  @(posedge clk);
endtask

// A strobe moves to another cycle only when its instant crosses a clock edge,
// about once in 6.4 steps, so single steps back and forth rarely change a slot.
// Where the echo canceller is not loading, bursts of 7 to 13 steps one way and as
// many back cross at least one edge each way, giving 9 and 11-cycle slots and
// 4 and 6-cycle gaps while the net phase returns to zero.
task automatic step_driver();
  int direction;
  int length;
  direction = 0;
  while (steps_on) begin
    repeat (rng_range(40, 400)) @(posedge clk);
    if (!steps_on) break;
    if (dut.phase == PhQuiet || dut.phase == PhConverge || dut.phase == PhData) begin
      length = rng_range(7, 13);
      for (int leg = 0; leg < 2; leg++) begin
        for (int i = 0; i < length; i++) step_once(leg == 0 ? direction : 1 - direction);
      end
      bursts_done++;
    end else begin
      step_once(direction);
    end
    direction = 1 - direction;
  end
endtask

task automatic test_slots();
  bit reached;
  begin_test(StartupCycles + 200_000);
  far_follows_link = 1'b1;
  ctrl_write(1'b0, 1'b0, 1, 1'b1);
  steps_on = 1'b1;
  fork
    step_driver();
  join_none
  train_start();
  startup_to(PhConverge, StartupCycles, reached);
  wait_slots(4000);
  steps_on = 1'b0;
  repeat (500) @(posedge clk);
  for (int length = 9; length <= 11; length++) begin
    tb_check(pair_gap_filter[length] > 0, $sformatf("no %0d-cycle filter slot seen", length));
  end
  for (int gap = 4; gap <= 6; gap++) begin
    tb_check(gap_seen[gap] > 0, $sformatf("no %0d-cycle strobe gap seen", gap));
  end
  $display(
      "slots: %0d step bursts, filter slots of 9/10/11 cycles %0d/%0d/%0d, strobe gaps of 4/5/6 %0d/%0d/%0d",
      bursts_done, pair_gap_filter[9], pair_gap_filter[10], pair_gap_filter[11], gap_seen[4],
      gap_seen[5], gap_seen[6]);
  require_streams("slots", '{SPhase, SDac, SStep, SResid, SEqIn, SFfe, SSlicer});
endtask

// reach a phase from IDLE or a stopped attempt
task automatic enter_phase(hek_phase_e target, output bit reached);
  if (target == PhBackoff) begin
    train_start();
    wait_phase(PhQuiet, 2000, reached);
    repeat (50) @(posedge clk);
    // The failure comes one to three slot starts after this seed is loaded, so
    // the draw is 14, 12 or 8 units and BACKOFF lasts long enough for a fault.
    apb_write(addr_backoff, 32'hFF04_FFFF);
    glitch_request = GlitchMissing;
    wait_phase(PhBackoff, 2000, reached);
  end else if (target == PhFail) begin
    train_start();
    wait_phase(PhQuiet, 2000, reached);
    strobes_on = 1'b0;
    wait_phase(PhFail, 200, reached);
    strobes_on = 1'b1;
  end else if (target == PhIdle) begin
    train_stop();
    wait_phase(PhIdle, 2000, reached);
  end else begin
    train_start();
    wait_phase(target, StartupCycles, reached);
  end
  if (!reached) tb_error($sformatf("phase %0d not reached", target));
endtask

// 4. a missing, an extra and an early strobe in each checked phase
task automatic test_strobe_glitch();
  hek_phase_e targets[$];
  bit reached;
  int phase;
  int retries_left;
  int cause;
  logic [31:0] value;
  int mark;
  int next_phase;
  targets = '{PhQuiet, PhBackoff, PhProbe, PhCorrelate, PhLoad, PhHold, PhConverge, PhData};
  // three faults in each of eight phases, most of them after a full startup
  begin_test(4 * 1_300_000);
  far_follows_link = 1'b1;
  apb_write(addr_backoff, 32'hFF04_ACE1);
  for (int kind = int'(GlitchMissing); kind <= int'(GlitchEarly); kind++) begin
    foreach (targets[t]) begin
      enter_phase(targets[t], reached);
      if (!reached) continue;
      repeat (rng_range(2, 40)) @(posedge clk);
      if (dut.phase != targets[t]) begin
        tb_error($sformatf(
                 "phase %0d ended before the %s strobe", targets[t], glitch_name(tb_glitch_e'(kind))
                 ));
        continue;
      end
      clear_irqs();
      mark = phase_log.size();
      glitch_request = tb_glitch_e'(kind);
      repeat (40) @(posedge clk);
      tb_check(glitch_request == GlitchNone, "the strobe fault was never applied");
      next_phase = phase_log.size() > mark ? phase_log[mark] : -1;
      apb_read(addr_irq_status, value);
      tb_check(value[IrqStrobeErr], $sformatf(
               "%s strobe in phase %0d: no STROBE_ERR", glitch_name(tb_glitch_e'(kind)), targets[t]
               ));
      read_status(phase, retries_left, cause);
      if (targets[t] == PhBackoff) begin
        tb_check(next_phase == -1 || next_phase == int'(PhQuiet), $sformatf(
                 "a spacing violation in BACKOFF moved to phase %0d", next_phase));
        tb_check(!value[IrqAttemptFailed], "a spacing violation in BACKOFF failed an attempt");
      end else if (targets[t] == PhData) begin
        tb_check(next_phase == int'(PhIdle) && cause == int'(CauseSpacing), $sformatf(
                 "a spacing violation in DATA gave phase %0d cause %0d", next_phase, cause));
        tb_check(value[IrqLinkDown], "a spacing violation in DATA did not set LINK_DOWN");
      end else begin
        tb_check(next_phase == int'(PhBackoff) && cause == int'(CauseSpacing), $sformatf(
                 "%s strobe in phase %0d gave phase %0d cause %0d",
                 glitch_name(
                     tb_glitch_e'(kind)
                 ),
                 targets[t],
                 next_phase,
                 cause
                 ));
        tb_check(value[IrqAttemptFailed], "a spacing violation did not set ATTEMPT_FAILED");
      end
      $display("strobe_glitch: %s strobe in phase %0d: next phase %0d cause %0d status 0x%02x",
               glitch_name(tb_glitch_e'(kind)), targets[t], next_phase, cause, value[7:0]);
    end
  end
  tb_check(glitches_done >= 24, $sformatf("only %0d strobe faults applied", glitches_done));
  require_streams("strobe_glitch", '{SPhase, SDac, SResid});
endtask

// 5. strobes stop in each phase, then START, then STOP
task automatic test_strobe_loss();
  hek_phase_e targets[$];
  bit reached;
  int phase;
  int retries_left;
  int cause;
  logic [31:0] value;
  targets = '{
      PhIdle,
      PhQuiet,
      PhBackoff,
      PhFail,
      PhProbe,
      PhCorrelate,
      PhLoad,
      PhHold,
      PhConverge,
      PhData
  };
  begin_test(1_600_000);
  far_follows_link = 1'b1;
  apb_write(addr_backoff, 32'hFF04_ACE1);
  foreach (targets[t]) begin
    enter_phase(targets[t], reached);
    if (!reached) continue;
    repeat (rng_range(2, 40)) @(posedge clk);
    clear_irqs();
    strobes_on = 1'b0;
    repeat (60) @(posedge clk);
    read_status(phase, retries_left, cause);
    apb_read(addr_irq_status, value);
    if (targets[t] == PhIdle || targets[t] == PhFail) begin
      tb_check(phase == int'(targets[t]), $sformatf(
               "strobe loss in unchecked phase %0d moved to %0d", targets[t], phase));
    end else begin
      tb_check(phase == int'(PhFail) && cause == int'(CauseStrobeLoss), $sformatf(
               "strobe loss in phase %0d gave phase %0d cause %0d", targets[t], phase, cause));
      tb_check(value[IrqFailed], "strobe loss did not set FAILED");
    end

    // START without strobes enters QUIET after 12 cycles and fails there again
    train_start();
    wait_phase(PhQuiet, 40, reached);
    tb_check(reached, "START without strobes did not enter QUIET");
    wait_phase(PhFail, 60, reached);
    tb_check(reached, "QUIET without strobes did not fail");
    train_stop();
    wait_phase(PhIdle, 40, reached);
    tb_check(reached, "STOP without strobes did not enter IDLE");
    expect_status("STOP without strobes", int'(PhIdle));
    strobes_on = 1'b1;
    $display("strobe_loss: phase %0d: phase %0d cause %0d status 0x%02x", targets[t], phase, cause,
             value[7:0]);
  end
  require_streams("strobe_loss", '{SPhase, SDac, SResid});
endtask

// 6. START in DATA: the streams stop cleanly and the link trains again
task automatic test_retrain();
  bit reached;
  longint decisions_before;
  begin_test(2 * StartupCycles + 200_000);
  far_follows_link = 1'b1;
  far_check_on = 1'b1;
  for (int round = 0; round < 2; round++) begin
    train_start();
    startup_to(PhData, StartupCycles, reached);
    if (!reached) return;
    wait_slots(longint'(rng_range(2000, 4000)));
    decisions_before = decisions_total;
    repeat (rng_range(0, 9)) @(posedge clk);
    train_start();
    wait_phase(PhQuiet, 40, reached);
    tb_check(reached, "START in DATA did not enter QUIET");
    repeat (100) @(posedge clk);
    tb_check(decisions_total > decisions_before, "no decisions in DATA");
    $display("retrain: round %0d, %0d decisions checked against the far end, %0d errors", round,
             far_decisions, far_errors);
  end
  tb_check(far_syncs == 2, $sformatf("the decisions were aligned %0d times", far_syncs));
  tb_check(far_errors == 0, $sformatf("%0d decisions differ from the far end", far_errors));
  require_streams("retrain", '{SPhase, SDac, STxReq, SDecision, SSlicer});
endtask

// 7. every PCS symbol taken is sent exactly once and in order
task automatic test_pcs_once();
  bit reached;
  begin_test(StartupCycles + 100_000);
  far_follows_link = 1'b1;
  pcs_bad_permille = 20;
  train_start();
  startup_to(PhData, StartupCycles, reached);
  wait_slots(5000);
  train_stop();
  repeat (100) @(posedge clk);
  tb_check(symbols_taken > 5000, $sformatf("only %0d PCS symbols taken", symbols_taken));
  tb_check(taken_q.size() == 0, "PCS symbols taken and never sent");
  tb_check(bad_codes_taken > 0, "the code 2'b10 was never taken");
  tb_check(model_events[IrqTxCode] > 0, "the model saw no TX_CODE event");
  expect_irq("after 2'b10", IrqTxCode, 1'b1);
  $display("pcs_once: %0d symbols taken, %0d of them 2'b10", symbols_taken, bad_codes_taken);
  require_streams("pcs_once", '{STxReq, SDac});
endtask

// 8. failed attempts until FAIL, then a new attempt
task automatic test_retries();
  bit reached;
  begin_test(1_200_000);
  // a loud line in QUIET times out every attempt
  hek_chan_config("far_start", 0.0);
  apb_write(addr_quiet, 32'h0108_0010);
  apb_write(addr_irq_enable, 32'hFF);
  train_start(3);
  wait_phase(PhFail, 200_000, reached);
  tb_check(reached, "FAIL not reached with a loud line");
  expect_status("loud line", int'(PhFail), int'(CauseBusy), 0);
  expect_irq("loud line", IrqFailed, 1'b1);
  tb_check(model_events[IrqAttemptFailed] == 4, $sformatf(
           "%0d failed attempts in the model", model_events[IrqAttemptFailed]));
  tb_check(slots_in_phase[PhBackoff] > 0, "no BACKOFF slot seen");

  // START trains again on a quiet line, the far end wakes mid-probe and fails the residual check
  far_stop_now();
  clear_irqs();
  apb_write(addr_quiet, 32'h4008_0010);
  train_start(3);
  wait_phase(PhCorrelate, 100_000, reached);
  tb_check(reached, "START after FAIL did not train again");
  far_start_now();
  wait_phase(PhBackoff, 400_000, reached);
  tb_check(reached, "the far end waking mid-probe did not fail the attempt");
  expect_status("far end mid-probe", int'(PhBackoff), int'(CauseResidual), 2);
  expect_irq("far end mid-probe", IrqAttemptFailed, 1'b1);
  train_stop();
  wait_phase(PhIdle, 200, reached);
  tb_check(reached, "STOP after the failed attempt did not enter IDLE");
  require_streams("retries", '{SPhase, SDac, SResid});
endtask

// 9. ERLE after the load and after LMS, the load slot and the TDR result

// the scan's pick from the channel's true taps: largest magnitude from start on, lowest tap on a tie
function automatic int true_tdr_lag(int start, int latency);
  int  best;
  real best_value;
  real value;
  best = -1;
  best_value = 0.0;
  for (int k = start; k < NumEcTaps; k++) begin
    value = hek_chan_echo_tap(k, latency);
    if (best < 0 || (value < 0.0 ? -value : value) > (best_value < 0.0 ? -best_value : best_value))
    begin
      best = k;
      best_value = value;
    end
  end
  return best;
endfunction

// The scan must find the reflection the cable holds: its sign must match and the
// true echo at the reported lag may fall short of the true peak by at most one LSB,
// which allows a near-tie between two taps half a symbol apart to go either way.
task automatic check_tdr(input int latency, input bit required);
  logic [31:0] value;
  int start;
  int lag;
  int true_lag;
  real amplitude;
  real truth_peak;
  real truth_at_lag;
  apb_read(addr_tdr_start, value);
  start = int'(value[7:0]);
  apb_read(addr_tdr, value);
  lag = int'(value[7:0]);
  amplitude = real'($signed(value[31:12])) / 256.0;
  true_lag = true_tdr_lag(start, latency);
  truth_peak = true_lag >= 0 ? hek_chan_echo_tap(true_lag, latency) : 0.0;
  truth_at_lag = lag < NumEcTaps ? hek_chan_echo_tap(lag, latency) : 0.0;
  $display(
      "probe_init %s: TDR lag %0d (%0.1f symbols) amplitude %0.2f LSB, channel peak lag %0d amplitude %0.2f LSB (%0.2f LSB at the reported lag)",
      cable_name, lag, real'(lag) / 2.0, amplitude, true_lag, truth_peak, truth_at_lag);
  if (!required) return;
  tb_check(lag < NumEcTaps, "the TDR scan found no reflection");
  tb_check((amplitude < 0.0) == (truth_peak < 0.0) && amplitude != 0.0, $sformatf(
           "TDR amplitude %0.2f LSB has the wrong sign for a true peak of %0.2f LSB",
           amplitude,
           truth_peak
           ));
  tb_check(
      (truth_at_lag < 0.0 ? -truth_at_lag : truth_at_lag) >=
               (truth_peak < 0.0 ? -truth_peak : truth_peak) - 1.0,
      $sformatf("TDR lag %0d, the channel's reflection peaks at lag %0d", lag, true_lag));
endtask

// Figures of one probe_init pass. A line with no echo (c_noecho) has no ERLE,
// so its figures are the residual error power below 1 LSB^2 instead, which
// is also better when higher.
typedef struct {
  bit initial_done;
  bit lms_done;
  real initial_db;
  real initial_model_db;
  real initial_twin_db;
  real lms_db;
  real lms_model_db;
  real lms_twin_db;
  longint unsigned initial_hash;
  longint unsigned lms_hash;
  longint loaded_count;
  logic [31:0] tdr;
  int gain[2];
} tb_probe_pass_t;

function automatic real window_figure(int window);
  if (erle[window].echo_energy > 0.0) return erle_db(window);
  return -db10(erle[window].error_energy / real'(erle[window].samples));
endfunction

// A line with no far end (c1000_open) has nothing to end HOLD, so noise 20 dB
// below the echo stands in for two loud blocks from HOLD entry. HOLD adapts
// nothing, and the line is silent again before CONVERGE begins.
localparam real InterfererDb = -20.0;

task automatic hold_noise_burst(output bit reached);
  longint hold_slot;
  wait_phase(PhHold, 400_000, reached);
  tb_check(reached, "HOLD not reached");
  if (!reached) return;
  hold_slot = attempt_slot;
  hek_chan_config("noise_db", InterfererDb);
  while (attempt_slot < hold_slot + 2 * EnergyBlockPairs && cycle < cycle_budget) @(posedge clk);
  hek_chan_config("noise_db", -60.0);
endtask

task automatic probe_pass(input bit tail_on, input bit to_lms, output tb_probe_pass_t result);
  bit reached;
  bit silent;
  longint first;
  longint converge_slot;
  int latency;
  string tail_text;
  string far_text;
  latency = 1;
  result = '{default: 0};
  silent = hek_chan_far_peak() == 0.0;
  tail_text = tail_on ? "with the tail" : "without the tail";
  far_follows_link = 1'b1;
  loaded_pulses = 0;
  // CONVERGE may not time out before the LMS window ends
  apb_write(addr_converge, 32'h0040_0AFF);
  tail_write(tail_on, SpecTailPoleReset, SpecTailStepReset);
  train_start();
  startup_to(PhCorrelate, 20_000, reached);
  if (!reached) return;
  $display("probe_init %s %s: CORRELATE seen %0d cycles and %0d ADC samples after the line's start",
           cable_name, tail_text, cycle - chan_epoch, adc_hash_samples);
  ctrl_write(1'b0, 1'b1, latency);
  first = longint'(latency) + longint'(FilterFirstSlot);
  erle_arm(0, first, first + 255);
  while (!erle[0].done && cycle < cycle_budget) @(posedge clk);
  ctrl_write_early(1'b0, 1'b0, latency);
  tb_check(erle[0].done, "the initial ERLE window did not complete");
  if (!erle[0].done) return;
  result.initial_done = 1'b1;
  result.initial_db = window_figure(0);
  result.initial_model_db = erle[0].model_db;
  result.initial_twin_db = erle[0].twin_db;
  result.initial_hash = erle[0].line_hash;
  result.loaded_count = loaded_attempt_slot + 1;
  $display(
      "probe_init %s %s: initial ERLE %0.2f dB (model %0.2f, twin %0.2f) over pairs %0d..%0d",
      cable_name, tail_text, result.initial_db, erle[0].model_db, erle[0].twin_db, erle[0].first,
      erle[0].last);
  $display("probe_init %s %s: coefficients loaded %0d slots after probe start (model slot %0d)",
           cable_name, tail_text, result.loaded_count, hek_model_loaded_slot());
  tb_check(loaded_pulses == 1, $sformatf("%0d load pulses", loaded_pulses));
  tb_check(result.loaded_count <= 33_000, "coefficients loaded later than 33,000 symbols");
  // the scan ended before the first filter slot, where the ERLE window began
  check_tdr(latency, cable_name == "c1000_open" || cable_name == "c300_stub");
  apb_read(addr_tdr, result.tdr);
  read_tail_gain(result.gain);
  if (tail_on) tail_truth_report(latency, result.gain);
  if (!to_lms) return;

  if (silent) begin
    hold_noise_burst(reached);
    if (!reached) return;
  end
  wait_phase(PhConverge, 400_000, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  converge_slot = attempt_slot;
  erle_arm(1, converge_slot + 50_000, converge_slot + 50_000 + 4095);
  while (!erle[1].done && cycle < cycle_budget) @(posedge clk);
  tb_check(erle[1].done, "the ERLE window after LMS did not complete");
  if (!erle[1].done) return;
  result.lms_done = 1'b1;
  result.lms_db = window_figure(1);
  result.lms_model_db = erle[1].model_db;
  result.lms_twin_db = erle[1].twin_db;
  result.lms_hash = erle[1].line_hash;
  far_text = silent ? "silent" : "transmitting";
  $display(
      "probe_init %s %s: ERLE after 50,000 symbols of LMS %0.2f dB (model %0.2f, twin %0.2f), far end %s",
      cable_name, tail_text, result.lms_db, erle[1].model_db, erle[1].twin_db, far_text);
  read_tail_gain(result.gain);
endtask

// Reset the block and open the channel again with the test's seed, so that the
// next pass sees the same line, noise, far end and PCS symbols as the first.
// The reset is released four edges after the channel's first cycle, as at the
// start of the test.
task automatic replay_begin();
  while (apb_busy) @(posedge clk);
  @(negedge clk);
  far_follows_link = 1'b0;
  far_running = 1'b0;
  rst_n = 1'b0;
  rng_seed(seed);
  replay_request = 1'b1;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  apb_write(addr_peer, TestPeer);
endtask

// The tail may cost at most this much of a figure on a line that has no tail
localparam real TailLossDb = 0.5;

// The block runs the test twice on the same line, without the tail and then with
// it, and the second pass is held to the targets and to the first pass's
// figures. On a line with no far end the residual check cannot pass without the
// tail, so the first pass ends after the initial window, and the figure after
// LMS is taken with the far end silent. The 55 dB target is stated with the far
// end transmitting, so that figure is printed beside it and not checked.
task automatic test_probe_init();
  tb_probe_pass_t off;
  tb_probe_pass_t on;
  bit silent;
  bit echo_free;
  bit reached;
  string unit;
  begin_test(2 * (StartupCycles + 700_000));
  silent = hek_chan_far_peak() == 0.0;
  echo_free = hek_chan_echo_tap(0, 1) == 0.0 && hek_chan_echo_tap(2, 1) == 0.0 &&
      hek_chan_echo_tap(6, 1) == 0.0;
  unit = echo_free ? "dB residual below 1 LSB^2" : "dB";
  probe_pass(1'b0, !silent, off);
  train_stop();
  wait_phase(PhIdle, 200, reached);
  replay_begin();
  probe_pass(1'b1, 1'b1, on);
  if (!on.initial_done || !off.initial_done) return;

  // both passes saw the same line
  tb_check(on.initial_hash == off.initial_hash,
           "the ADC samples up to the initial window differ between the passes");
  tb_check(on.tdr == off.tdr, $sformatf(
           "HEK_TDR 0x%08x with the tail, 0x%08x without", on.tdr, off.tdr));

  $display("probe_init %s: initial %0.2f %s with the tail, %0.2f without, %0.2f dB from the tail",
           cable_name, on.initial_db, unit, off.initial_db, on.initial_db - off.initial_db);
  if (!echo_free) tb_check(on.initial_db >= 45.0, "initial ERLE below 45 dB");
  if (!silent) begin
    tb_check(on.initial_db >= off.initial_db - TailLossDb, $sformatf(
             "the tail costs %0.2f dB of the initial figure", off.initial_db - on.initial_db));
  end
  if (!on.lms_done) return;
  if (silent) begin
    $display(
        "probe_init %s: ERLE after LMS %0.2f dB with the far end silent, beside the 55 dB target that needs a far end (not checked)",
        cable_name, on.lms_db);
  end else begin
    if (!off.lms_done) return;
    tb_check(on.lms_hash == off.lms_hash,
             "the ADC samples up to the window after LMS differ between the passes");
    $display(
        "probe_init %s: after LMS %0.2f %s with the tail, %0.2f without, %0.2f dB from the tail",
        cable_name, on.lms_db, unit, off.lms_db, on.lms_db - off.lms_db);
    if (!echo_free) tb_check(on.lms_db >= 55.0, "ERLE after LMS below 55 dB");
    tb_check(on.lms_db >= off.lms_db - TailLossDb, $sformatf(
             "the tail costs %0.2f dB of the figure after LMS", off.lms_db - on.lms_db));
  end
  require_streams("probe_init", '{SPhase, SDac, SResid});
endtask

// 10. loaded taps equal the true echo on the ADC grid
bit tap_dump;

task automatic test_exact_taps();
  int latencies[2];
  bit reached;
  bit valid;
  logic [31:0] value;
  real tap;
  real truth;
  real worst;
  real model_worst;
  int bad;
  latencies = '{0, 7};
  begin_test(2 * 500_000);
  hek_chan_config("grid", 1.0);
  hek_chan_config("noise_db", -200.0);
  foreach (latencies[l]) begin
    if (l > 0) reset_pulse();
    hek_chan_config("conv_latency", real'(latencies[l]));
    // a frozen EC keeps the loaded taps
    ctrl_write(1'b0, 1'b1, latencies[l]);
    loaded_pulses = 0;
    train_start();
    wait_phase(PhLoad, StartupCycles, reached);
    tb_check(reached, "LOAD not reached");
    while (loaded_pulses == 0 && cycle < cycle_budget) @(posedge clk);
    worst = 0.0;
    model_worst = 0.0;
    bad = 0;
    for (int k = 0; k < NumEcTaps; k++) begin
      truth = hek_chan_echo_tap(k, latencies[l]);
      tap   = real'(hek_model_tap(k)) / 256.0;
      if ((tap - truth) * (tap - truth) > model_worst) model_worst = (tap - truth) * (tap - truth);
      read_coef(0, k, value, valid);
      if (tap_dump) begin
        $display("tap %0d: block %0.3f valid %0d, model %0.3f, true %0.3f", k, real'($signed
                 (value[19:0])) / 256.0, valid, tap, truth);
      end
      tb_check(valid, $sformatf("EC tap %0d never became valid", k));
      if (!valid) continue;
      tap = real'($signed(value[19:0])) / 256.0;
      if ((tap - truth) * (tap - truth) > worst) worst = (tap - truth) * (tap - truth);
      if (tap - truth > 1.0 || truth - tap > 1.0) begin
        bad++;
        tb_error($sformatf(
                 "latency %0d tap %0d: %0.3f LSB, true echo %0.3f LSB", latencies[l], k, tap, truth
                 ));
      end
    end
    $display(
        "exact_taps: latency %0d, %0d of %0d taps off by more than 1 LSB, worst %0.3f LSB (model %0.3f LSB)",
        latencies[l], bad, NumEcTaps, $sqrt(worst), $sqrt(model_worst));
    train_stop();
  end
endtask

// 11. slave-mode link: DATA entry, slicer SNR and symbol errors
// the last period symbol x[32862] ends the probe
localparam longint ProbeEndSlot = longint'(CorrFirstPair) + longint'(PnPeriod) - 2;

task automatic test_link();
  bit reached;
  longint data_slot;
  real snr;
  begin_test(StartupCycles + 2_300_000);
  far_follows_link = 1'b1;
  far_check_on = 1'b1;
  ctrl_write(1'b1, 1'b0, 1);
  train_start();
  startup_to(PhData, StartupCycles, reached);
  if (!reached) return;
  data_slot = attempt_slot;
  snr_on = 1'b1;
  wait_slots(longint'(200_010) + longint'(SyncLength));
  snr = db10((2.0 / 3.0) * 8192.0 * 8192.0 * real'(snr_count) / snr_error_sum);
  $display(
      "link %s %0.1f ppm: DATA %0d symbols after the probe, slicer SNR %0.2f dB (twin %0.2f), %0d symbol errors in %0d",
      cable_name, ppm, data_slot - ProbeEndSlot, snr, hek_twin_snr_db(), far_errors, far_decisions);
  tb_check(data_slot - ProbeEndSlot <= 60_000, "DATA later than 60,000 symbols after the probe");
  tb_check(snr >= 22.0, "slicer SNR below 22 dB");
  tb_check(far_decisions >= 200_000, "fewer than 200,000 decisions checked");
  tb_check(far_errors == 0, "symbol errors");
  link_data_snr();
endtask

// the slicer SNR from DATA entry on, against 22 dB
task automatic link_data_snr();
  real entry_db;
  real whole_db;
  bit gate_bit;
  check_data_snr($sformatf("link %s %0.1f ppm", cable_name, ppm), entry_db, whole_db, gate_bit);
endtask

// 12. the far end stops in DATA: the activity rule ends the link
task automatic test_link_loss();
  bit reached;
  longint stop_slot;
  longint idle_slot;
  longint decisions_at_idle;
  longint errors_at_stop;
  int mark;
  begin_test(StartupCycles + 200_000);
  far_follows_link = 1'b1;
  far_check_on = 1'b1;
  apb_write(addr_irq_enable, 32'hFF);
  train_start();
  startup_to(PhData, StartupCycles, reached);
  if (!reached) return;
  wait_slots(2000);
  clear_irqs();
  mark = phase_log.size();
  errors_at_stop = far_errors;
  far_stop_now();
  stop_slot = tb_slot;
  wait_phase(PhIdle, 20_000, reached);
  tb_check(reached, "DATA not left within 2,000 slots of the far end stopping");
  if (!reached) return;
  idle_slot = tb_slot;
  // the monitor logs the change at the next edge
  repeat (2) @(posedge clk);
  decisions_at_idle = decisions_total;
  tb_check(phase_log.size() == mark + 1, $sformatf(
           "%0d phase changes between DATA and IDLE", phase_log.size() - mark - 1));
  expect_status("link loss", int'(PhIdle), int'(CauseLinkLoss));
  expect_irq("link loss", IrqLinkDown, 1'b1);
  expect_irq("link loss", IrqAttemptFailed, 1'b0);
  tb_check(irq, "no interrupt for LINK_DOWN");
  repeat (200) @(posedge clk);
  tb_check(decisions_total == decisions_at_idle, "decisions after DATA ended");
  // the last window that saw the far end and one silent window, plus the pipeline
  tb_check(idle_slot - stop_slot <= 2 * 256 + 32, $sformatf(
           "IDLE %0d slots after the far end stopped", idle_slot - stop_slot));
  tb_check(errors_at_stop == 0, $sformatf(
           "%0d decision errors before the far end stopped", errors_at_stop));
  $display(
      "link_loss: far end stopped at slot %0d, IDLE with LINK_LOSS %0d slots later, %0d decisions checked before",
      stop_slot, idle_slot - stop_slot, far_decisions);
  require_streams("link_loss", '{SPhase, SDac, STxReq, SSlicer, SDecision});
endtask

// 13. EC, FFE and DFE readback against the model's words and the capture bounds
int exit_snapshot[4][3][48];

// the model's equalizer words at the first four slot starts after DATA ends
task automatic snapshot_exit();
  longint start;
  for (int j = 0; j < 4; j++) begin
    start = slot_now;
    while (slot_now == start) @(posedge clk);
    for (int i = 0; i < 48; i++) begin
      exit_snapshot[j][1][i] = i < 16 ? hek_model_ffe_tap(i) : 0;
      exit_snapshot[j][2][i] = hek_model_dfe_tap(i);
    end
  end
endtask

bit readback_active;
int readback_bank;
int readback_index;
int readback_values [$];
int readbacks_done;

function automatic int model_coef(int bank, int index);
  case (bank)
    0: return hek_model_tap(index);
    1: return hek_model_ffe_tap(index);
    default: return hek_model_dfe_tap(index);
  endcase
endfunction

// every value the model's word takes while a capture is pending
always @(posedge clk) begin : readback_history
  int value;
  if (readback_active) begin
    value = model_coef(readback_bank, readback_index);
    if (readback_values.size() == 0 || readback_values[$] != value) begin
      readback_values.push_back(value);
    end
  end
end

// One readback with the bound in slots (bound_slots > 0) or in cycles. VALID must
// be seen by the first read completing after the bound, allowing one cycle for the
// capture to reach the register. DATA must be a value the model's word held from
// 40 cycles before the request on: only the use of an equalizer update is timed
// (three symbols after its error), so the block may write it up to three slots
// after the model does.
task automatic readback_one(input int bank, input int index, input int bound_slots,
                            input int bound_cycles, input string where);
  logic [31:0] value;
  longint write_cycle;
  longint write_slot;
  bit valid;
  bit late;
  bit found;
  int got;
  int saved_gap;
  string seen;
  saved_gap = apb_max_gap;
  apb_max_gap = 0;
  readback_bank = bank;
  readback_index = index;
  readback_values.delete();
  readback_active = 1'b1;
  repeat (40) @(posedge clk);
  apb_write(addr_coef_sel, (bank << CoefBankShift) | index);
  if (apb_trace) $display("readback %s: bank %0d index %0d requested", where, bank, index);
  write_cycle = last_write_cycle;
  write_slot = slot_now;
  valid = 1'b0;
  late = 1'b0;
  while (!valid && !late) begin
    apb_read(addr_coef_data, value);
    valid = value[CoefValid];
    if (!valid) begin
      if (bound_slots > 0) late = slot_now - write_slot > longint'(bound_slots) && slot_cycle >= 2;
      else late = cycle - write_cycle > longint'(bound_cycles) + 2;
    end
  end
  readback_active = 1'b0;
  apb_max_gap = saved_gap;
  readbacks_done++;
  if (late) begin
    tb_error($sformatf(
             "%s: bank %0d index %0d not captured within %0d %s (%0d cycles, %0d slots)",
             where,
             bank,
             index,
             bound_slots > 0 ? bound_slots : bound_cycles,
             bound_slots > 0 ? "slots" : "cycles",
             cycle - write_cycle,
             slot_now - write_slot
             ));
    return;
  end
  got   = int'($signed(value[19:0]));
  found = 1'b0;
  seen  = "";
  foreach (readback_values[i]) begin
    if (readback_values[i] == got) found = 1'b1;
    if (i < 8) seen = {seen, $sformatf(" %0d", readback_values[i])};
  end
  if (!found && bank != 0) begin
    for (int j = 0; j < 4; j++) begin
      if (exit_snapshot[j][bank][index] == got) begin
        seen = {seen, $sformatf(" (the read equals the model's word at slot %0d after DATA)", j)};
      end
    end
  end
  tb_check(found, $sformatf(
           "%s: bank %0d index %0d read %0d, the model's word held%s", where, bank, index, got, seen
           ));
endtask

// a few words of each bank; EC while strobes run may take up to 32 slots
task automatic readback_phase(input string where, input bit strobes_running, input bit eq_running,
                              input bit ec_known, input bit ffe_known);
  for (int i = 0; i < 3; i++) begin
    if (ec_known) begin
      readback_one(0, rng_range(0, NumEcTaps - 1), strobes_running ? 32 : 0, 20, where);
    end
    if (ffe_known) begin
      readback_one(1, rng_range(0, NumFfeTaps - 1), eq_running ? 2 : 0, 20, where);
    end
    readback_one(2, rng_range(0, NumDfeTaps - 1), eq_running ? 2 : 0, 20, where);
  end
endtask

task automatic test_readback();
  bit reached;
  begin_test(StartupCycles + 300_000);
  far_follows_link = 1'b1;
  repeat (20) @(posedge clk);
  // EC and DFE words read 0 after reset, FFE words are not yet defined
  readback_phase("IDLE after reset", 1'b1, 1'b0, 1'b1, 1'b0);
  train_start();
  wait_phase(PhCorrelate, 20_000, reached);
  tb_check(reached, "CORRELATE not reached");
  if (!reached) return;
  wait_slots(300);
  readback_phase("CORRELATE", 1'b1, 1'b0, 1'b1, 1'b0);
  wait_phase(PhConverge, StartupCycles, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  readback_phase("CONVERGE", 1'b1, 1'b1, 1'b1, 1'b1);
  wait_phase(PhData, StartupCycles, reached);
  tb_check(reached, "DATA not reached");
  if (!reached) return;
  wait_slots(500);
  readback_phase("DATA", 1'b1, 1'b1, 1'b1, 1'b1);
  // Leave DATA at a slot boundary, so that every update in flight lands, then
  // stop the strobes in IDLE, where no strobe check runs
  train_stop();
  while (dut.phase == PhData) @(posedge clk);
  snapshot_exit();
  wait_phase(PhIdle, 200, reached);
  tb_check(reached, "STOP did not enter IDLE");
  wait_slots(20);
  readback_phase("IDLE after STOP", 1'b1, 1'b0, 1'b1, 1'b1);
  strobes_on = 1'b0;
  repeat (40) @(posedge clk);
  readback_phase("IDLE without strobes", 1'b0, 1'b0, 1'b1, 1'b1);
  expect_status("IDLE without strobes", int'(PhIdle));
  strobes_on = 1'b1;
  $display("readback: %0d captures checked against the model and the bounds", readbacks_done);
  tb_check(readbacks_done == 48, $sformatf("%0d readbacks", readbacks_done));
  require_streams("readback", '{SPhase, SDac, SResid, SSlicer});
endtask

task automatic run_test();
  case (test_name)
    "reset_apb": test_reset_apb();
    "startup_master": test_startup_master();
    "slots": test_slots();
    "strobe_glitch": test_strobe_glitch();
    "strobe_loss": test_strobe_loss();
    "retrain": test_retrain();
    "pcs_once": test_pcs_once();
    "retries": test_retries();
    "probe_init": test_probe_init();
    "exact_taps": test_exact_taps();
    "link": test_link();
    "link_loss": test_link_loss();
    "readback": test_readback();
    default:
    if (is_corner_test(test_name)) run_corner_test(test_name);
    else if (is_tail_test(test_name)) run_tail_test(test_name);
    else if (is_timing_test(test_name)) run_timing_test(test_name);
    else tb_error($sformatf("unknown test %s", test_name));
  endcase
  repeat (20) @(posedge clk);
endtask
