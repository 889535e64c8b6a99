// Timing loop tests of the top level

// A loop step due from symbol m is issued in slot cycle 2 of slot m + LoopStepDelay
// while the slots last 9 to 11 cycles
localparam int LoopStepDelay = 3;

// noise of the channel as drawn, while a test asks for it
bit noise_watch;
real noise_energy;
longint noise_samples;

always @(posedge clk) begin : noise_monitor
  real noise;
  if (noise_watch && rst_n && adc_strobe) begin
    noise = hek_chan_noise();
    noise_energy += noise * noise;
    noise_samples++;
  end
end

// wait for the first cycle of the next slot, at a falling edge
task automatic next_slot_edge();
  longint start;
  start = slot_now;
  do @(negedge clk); while (slot_now == start && cycle < cycle_budget);
endtask

// 1. A slave whose far end never sends after the probe. From the first CONVERGE
// slot the line carries the echo and noise alone, every decision is 0, and so
// the loop has nothing to follow and must not step. No symbol is good without
// an active window, so CONVERGE runs through the whole watch.
localparam int SilentSymbols = 30_000;
localparam real SilentNoiseLsb = 4.0;
localparam logic [31:0] SilentTiming = 32'h0000_0B00;
// AGC_BLOCKS 0, so the code stays at AGC_INIT
localparam logic [31:0] SilentAgc = 32'h01F4_0010;
localparam int SilentAgcCode = 16;

task automatic test_loop_silent();
  bit reached;
  longint converge_slot;
  longint last_slot;
  int symbols;
  int nonzero;
  int steps;
  int model_steps;
  real noise_rms;
  logic [31:0] value;
  begin_test(SlaveStartupCycles + 700_000, 1'b0);
  far_follows_link = 1'b1;
  ctrl_write(1'b1, 1'b0, CornerLatency);
  apb_write(addr_timing, SilentTiming);
  apb_write(addr_agc, SilentAgc);
  train_start();

  // the stand-in's probe arms the slave, then the far end stays off for good
  while (stand_in != StandInDone && cycle < cycle_budget) @(posedge clk);
  tb_check(stand_in == StandInDone, "the stand-in for the master's probe did not finish");
  far_follows_link = 1'b0;
  wait_phase(PhConverge, SlaveStartupCycles, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  hek_chan_config("noise_lsb", SilentNoiseLsb);
  noise_watch = 1'b1;
  converge_slot = slot_now;
  step_log_on = 1'b1;

  // every decision of the watch, symbol by symbol
  symbols = 0;
  nonzero = 0;
  while (symbols < SilentSymbols && dut.phase == PhConverge && cycle < cycle_budget) begin
    @(negedge clk);
    if (dut.slicer.valid) begin
      symbols++;
      if (dut.slicer.d != 0) begin
        nonzero++;
        if (nonzero <= 5) tb_error($sformatf("decision %0d at symbol %0d of CONVERGE",
                                             $signed(dut.slicer.d), symbols - 1));
      end
    end
  end
  tb_check(symbols == SilentSymbols, $sformatf(
           "CONVERGE ended or the run stopped after %0d of %0d symbols", symbols, SilentSymbols));
  if (symbols < SilentSymbols) return;

  // steps due from the last symbols of the watch
  last_slot = slot_now + LoopStepDelay + 1;
  while (slot_now < last_slot && cycle < cycle_budget) @(negedge clk);
  noise_watch = 1'b0;
  steps = block_step_dir.size();
  model_steps = model_step_dir.size();
  noise_rms = $sqrt(noise_energy / real'(noise_samples));
  apb_read(addr_agc_dc, value);
  expect_status("after the watch", int'(PhConverge));
  $display(
      "loop_silent %s: %0d symbols from CONVERGE slot %0d, %0d nonzero decisions, %0d loop steps (model %0d), noise %0.2f LSB rms, AGC code %0d",
      cable_name, symbols, converge_slot, nonzero, steps, model_steps, noise_rms,
      int'(value[5:0]));
  tb_check(nonzero == 0, $sformatf("%0d nonzero decisions", nonzero));
  tb_check(steps == 0, $sformatf(
           "%0d pi_step_o pulses over %0d symbols in which every decision was 0", steps,
           symbols));
  tb_check(int'(value[5:0]) == SilentAgcCode, $sformatf("AGC code %0d", value[5:0]));
  tb_check(noise_rms > 0.95 * SilentNoiseLsb && noise_rms < 1.05 * SilentNoiseLsb, $sformatf(
           "noise %0.2f LSB rms", noise_rms));
  require_streams("loop_silent", '{SPhase, SDac, STxReq, SResid, SEqIn, SFfe, SSlicer});
endtask

// 2. A slave in CONVERGE with KP_SHIFT 0 and KI_SHIFT 0 steps from every
// symbol. After eight slots with a step each, an extra strobe cuts slot m, the
// attempt fails with SPACING at slot m + 1 and QUIET begins at slot m + 2, and
// the steps due from the last symbols before the cut must still go out in the
// slots that the step rule gives them, as the model issues them. The channel takes no steps from slot m - 2 on, so the strobes
// of slots m and m + 1 come at slot cycles 4 and 9 as without steps. Each round
// puts the extra strobe at another slot cycle of slot m. At slot cycle 2 the
// phase-0 strobe that follows closes the cut pair at slot cycle 4, and at 5 and
// 6 the extra strobe closes it itself, the last being gaps of 5, 2, 3 and 5
// cycles. Which way the loop steps is not steered, so each round prints the
// directions it checked.
localparam int CutExtraCycles[3] = '{2, 5, 6};
// An extra strobe at slot cycle 7 leaves two cycles to the next strobe. The second
// round runs the next attempt from its first CONVERGE slot after such a cut.
localparam int CutLateExtraCycles[2] = '{7, 7};
localparam int CutHeldSlots = 2;
localparam int CutSettleSlots = 2000;
localparam int CutRunSlots = 8;
localparam logic [31:0] CutTiming = 32'h0000_0000;
// DATA_THR 0, so no symbol is good and CONVERGE lasts
localparam logic [31:0] CutMseThr = 32'h4000_0000;
// steps checked before and after the slot of the cut
localparam int CutStepsBefore = 3;
localparam int CutQuietSlots = 3;
// The far end's last symbols and the DC they leave must die out in IDLE, or
// the next QUIET sees no quiet block before the stand-in's probe.
localparam int CutIdleSlots = 400;

// steps checked at the cuts by direction, later and earlier
int cut_directions[2];
int cuts_done;

// A read of HEK_MSE or HEK_AGC_DC, held to the model's value. With whole set, the model
// must know every bit that the register reads, so that the check covers the register.
task automatic read_with_model(string where, string name, int addr, bit whole);
  logic [31:0] value;
  logic [31:0] field;
  int unsigned expected;
  int unsigned known;
  field = regs[reg_index(addr)].read_mask;
  apb_read(addr, value);
  void'(hek_model_apb_read(addr, expected, known));
  if (whole) begin
    tb_check((known & field) == field, $sformatf(
             "%s: the model knows %s only under mask 0x%08x", where, name, known));
  end
  tb_check((value & field & known) == (expected & field & known), $sformatf(
           "%s: %s 0x%08x, the model's 0x%08x under mask 0x%08x", where, name, value,
           expected, known & field));
  $display("%s %s: %s 0x%08x, model 0x%08x, known 0x%08x", test_name, where, name, value,
           expected, known & field);
endtask

// a slot named from the slot m of the cut
function automatic string from_cut(longint delta);
  if (delta == 0) return "m";
  return $sformatf("m %s %0d", delta > 0 ? "+" : "-", delta > 0 ? delta : -delta);
endfunction

task automatic cut_round(input int round, input int extra_cycle, output bit reached);
  longint run_start;
  longint cut_slot;
  longint cut_start;
  longint next_start;
  longint offset;
  longint slot;
  longint strobe_seen;
  int run;
  int mark;
  int phase;
  int retries;
  int cause;
  int mismatches_before;
  int model_steps;
  int directions[2];
  string strobes;
  string where;
  string seen;

  if (round > 0) begin
    train_stop();
    wait_phase(PhIdle, 200, reached);
    tb_check(reached, "STOP did not enter IDLE");
    if (!reached) return;
    wait_slots(CutIdleSlots);
    // The DC loop and the MSE hold in IDLE, so both carry every residual and symbol
    // since the last cut.
    read_with_model($sformatf("IDLE before round %0d", round), "HEK_MSE", addr_mse, 1'b1);
    read_with_model($sformatf("IDLE before round %0d", round), "HEK_AGC_DC", addr_agc_dc,
                    1'b1);
  end
  train_start();
  wait_phase(PhConverge, SlaveStartupCycles, reached);
  tb_check(reached, $sformatf("round %0d: CONVERGE not reached", round));
  if (!reached) return;
  wait_slots(CutSettleSlots);

  // eight slots in a row with a loop step each
  run = 0;
  run_start = slot_now;
  while (run < CutRunSlots && slot_now - run_start < 4000 && cycle < cycle_budget) begin
    next_slot_edge();
    if (block_step_dir.exists(slot_now - 1)) run++;
    else run = 0;
  end
  reached = run == CutRunSlots;
  tb_check(reached, $sformatf("round %0d: no %0d slots in a row with a step", round, CutRunSlots));
  if (!reached) return;
  tb_check(dut.phase == PhConverge, $sformatf("round %0d: CONVERGE ended before the cut", round));

  // the channel's strobes settle, then the extra strobe
  chan_steps_held = 1'b1;
  repeat (CutHeldSlots) next_slot_edge();
  mark = phase_log.size();
  mismatches_before = mismatches;
  cut_slot = slot_now;
  cut_start = cycle - 1;
  offset = attempt_now - slot_now;
  extra_at_slot = cut_slot;
  extra_at_cycle = extra_cycle;
  glitch_request = GlitchExtraAt;

  // slot cycles of the strobes of slots m and m + 1, counted from the start of m
  strobes = "";
  strobe_seen = last_strobe_cycle;
  next_start = -1;
  while (slot_now < cut_slot + 2 && cycle < cycle_budget) begin
    @(negedge clk);
    if (slot_now == cut_slot + 1 && next_start < 0) next_start = cycle - 1;
    if (slot_now < cut_slot + 2 && last_strobe_cycle != strobe_seen) begin
      if (strobes != "") strobes = {strobes, " "};
      strobes = {strobes, $sformatf("%0d", last_strobe_cycle - cut_start)};
      strobe_seen = last_strobe_cycle;
    end
  end
  tb_check(glitch_request == GlitchNone, "the extra strobe was never applied");
  glitch_request = GlitchNone;
  while (slot_now < cut_slot + LoopStepDelay + CutQuietSlots + 1 && cycle < cycle_budget) begin
    @(negedge clk);
  end
  repeat (4) @(negedge clk);
  chan_steps_held = 1'b0;

  // a cut slot, SPACING at the next slot start, one slot of BACKOFF, then QUIET
  where = $sformatf("round %0d, strobes of slots m and m + 1 at cycles %s of slot m", round,
                    strobes);
  tb_check(next_start - cut_start < longint'(PairGapMin), $sformatf(
           "%s: slot m lasted %0d cycles and is not cut", where, next_start - cut_start));
  expect_phases(where, mark, '{PhBackoff, PhQuiet});
  tb_check(entry_slot[PhBackoff] == cut_slot + offset + 1 && entry_slot[PhQuiet] == cut_slot +
               offset + 2, $sformatf(
           "%s: BACKOFF from slot %s, QUIET from slot %s", where,
           from_cut(entry_slot[PhBackoff] - cut_slot - offset),
           from_cut(entry_slot[PhQuiet] - cut_slot - offset)));
  read_status(phase, retries, cause);
  tb_check(cause == int'(CauseSpacing), $sformatf("%s: cause %0d", where, cause));

  // The steps due from the symbols before the cut and from the cut pair itself. The
  // slot of each comes from the first slot start 18 cycles after its pair, so around
  // the cut it is the model's. Two steps that meet in one slot leave one, and the BACKOFF
  // and QUIET pairs run no loop, so every step of the window is the model's.
  seen = "";
  directions = '{0, 0};
  model_steps = 0;
  for (slot = cut_slot - CutStepsBefore + LoopStepDelay;
       slot <= cut_slot + LoopStepDelay + CutQuietSlots; slot++) begin
    if (model_step_dir.exists(slot)) begin
      model_steps++;
      if (!block_step_dir.exists(slot)) begin
        tb_error($sformatf("%s: no step in slot %s, where the model issues one", where,
                           from_cut(slot - cut_slot)));
        continue;
      end
      directions[block_step_dir[slot]]++;
      seen = {seen, $sformatf(", %s: %0d", from_cut(slot - cut_slot), block_step_dir[slot])};
      tb_check(block_step_dir[slot] == model_step_dir[slot] &&
                   block_step_cycle[slot] == int'(DacCycle), $sformatf(
               "%s: step in slot %s has direction %0d in slot cycle %0d, the model's direction %0d",
               where, from_cut(slot - cut_slot), block_step_dir[slot], block_step_cycle[slot],
               model_step_dir[slot]));
    end else if (block_step_dir.exists(slot)) begin
      seen = {seen, $sformatf(", %s: %0d", from_cut(slot - cut_slot), block_step_dir[slot])};
      tb_error($sformatf("%s: a step in slot %s, where the model issues none", where,
                         from_cut(slot - cut_slot)));
    end
  end
  tb_check(model_steps >= CutStepsBefore, $sformatf(
           "%s: the model issues %0d steps from symbols %s to m, so the case is not met", where,
           model_steps, from_cut(-CutStepsBefore)));
  $display("%s %s %0.1f ppm: %s, steps by slot and direction%s, %0d mismatches", test_name,
           cable_name, ppm, where, seen, mismatches - mismatches_before);

  // The cut pair's symbol is the last of the attempt, so the MSE holds from slot m + 3.
  // The DC loop tracks in QUIET, and the model knows only the bits of dc that held.
  read_with_model(where, "HEK_MSE", addr_mse, 1'b1);
  read_with_model(where, "HEK_AGC_DC", addr_agc_dc, 1'b0);
  cut_directions[0] += directions[0];
  cut_directions[1] += directions[1];
  cuts_done++;
endtask

task automatic test_loop_cut(input bit late);
  bit reached;
  int extra_cycles[$];
  if (late) foreach (CutLateExtraCycles[i]) extra_cycles.push_back(CutLateExtraCycles[i]);
  else foreach (CutExtraCycles[i]) extra_cycles.push_back(CutExtraCycles[i]);
  corner_begin(extra_cycles.size() * (SlaveStartupCycles + 100_000), 1'b1);
  apb_write(addr_mse_thr, CutMseThr);
  apb_write(addr_timing, CutTiming);
  step_slot_check = 1'b1;
  step_log_on = 1'b1;
  foreach (extra_cycles[round]) begin
    cut_round(round, extra_cycles[round], reached);
    if (!reached) return;
  end
  $display("%s %s %0.1f ppm: %0d cuts, steps checked later/earlier %0d/%0d, %0d steps compared with the model",
           test_name, cable_name, ppm, cuts_done, cut_directions[0], cut_directions[1],
           matched[SStep]);
  tb_check(cuts_done == extra_cycles.size(), $sformatf("%0d of %0d cuts", cuts_done,
                                                      extra_cycles.size()));
  require_streams(test_name, '{SPhase, SDac, STxReq, SResid, SEqIn, SSlicer, SStep});
endtask

// 3. A slave with every register but ROLE at reset, whose first CONVERGE slot m_c
// meets the far end at one of eight phases across a symbol. The phase is the time
// from the far end's latest launch to the slave's phase-0 sample of pair m_c.
// The far end's launch grid is placed at the first PROBE strobe, so that the ppm
// drift over the m_c pairs to that sample brings it to point/8. The channel's own
// figure at m_c is printed and must agree. The far end stands in for a master's
// probe in QUIET and sends data from m_c, as in the other slave tests.
localparam int PhasePoints = 8;
localparam real PhaseTolerance = 0.002;
localparam longint PhaseSettleSlots = 1024;
localparam longint PhaseConvergeSlot = longint'(CornerLatency) + longint'(FilterFirstSlot) +
    PhaseSettleSlots + longint'(ResidBlocks * EnergyBlockPairs) + 1;
localparam longint PhaseDataLimit = 60_000;
localparam longint PhaseMarginSymbols = 24_576;
localparam longint PhaseCheckedSymbols = 10_000;

function automatic real phase_wrap(real value);
  return value - $floor(value);
endfunction

task automatic test_slave_phase(int point);
  bit reached;
  real target;
  real phase_mc;
  real peak_cycles;
  real entry_db;
  longint converge_slot;
  longint phase_pair;
  longint data_slot;
  longint to_data;
  int phase;
  int retries;
  int cause;
  string text;
  begin_test(SlaveStartupCycles + 400_000, 1'b0);
  far_follows_link = 1'b1;
  far_check_on = 1'b1;
  ctrl_write(1'b1, 1'b0, CornerLatency);
  target = real'(point) / real'(PhasePoints);
  // debugging aid: any phase at m_c in place of the point's; never in the suite
  if ($value$plusargs("PHASE_TARGET=%s", text)) target = text.atoreal();
  train_start();

  // the far end's grid, from the first PROBE strobe on
  wait_phase(PhProbe, SlaveStartupCycles, reached);
  tb_check(reached, "PROBE not reached");
  if (!reached) return;
  far_lead = phase_wrap(target - real'(PhaseConvergeSlot) * ppm * 1.0e-6);
  far_align_pending = 1'b1;

  // the phase at m_c
  wait_phase(PhConverge, SlaveStartupCycles, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  repeat (2) @(negedge clk);
  converge_slot = entry_slot[PhConverge];
  while (phase0_pair < converge_slot && cycle < cycle_budget) @(negedge clk);
  phase_mc = phase0_far_phase;
  phase_pair = phase0_pair;
  peak_cycles = 10.0 * phase_wrap(hek_chan_far_peak_delay() - phase_mc);

  // DATA, or the end of CONVERGE without it
  while (dut.phase == PhConverge && cycle < cycle_budget) @(negedge clk);
  repeat (2) @(negedge clk);
  data_slot = -1;
  to_data = -1;
  if (dut.phase == PhData) begin
    data_slot = entry_slot[PhData];
    to_data = data_slot - converge_slot;
    while (dut.phase == PhData && (far_decisions < PhaseCheckedSymbols || entry_snr.size() == 0) &&
           cycle < cycle_budget) begin
      @(negedge clk);
    end
    tb_check(dut.phase == PhData, $sformatf(
             "DATA lost after %0d decisions", far_decisions));
  end
  read_status(phase, retries, cause);
  entry_db = entry_snr.size() > 0 ? entry_snr[0] : -999.0;
  $display(
      "SLAVE_PHASE cable=%s ppm=%0.1f point=%0d target=%0.3f phase_mc=%0.4f peak_after_phase0_cycles=%0.2f m_c=%0d mc_to_data=%0d probe_end_to_data=%0d snr_first_%0d=%0.2f errors=%0d decisions=%0d phase=%0d cause=%0d",
      cable_name, ppm, point, target, phase_mc, peak_cycles, converge_slot, to_data,
      data_slot < 0 ? -1 : data_slot - ProbeEndSlot, EntrySnrSymbols, entry_db, far_errors,
      far_decisions, phase, cause);

  tb_check(converge_slot == PhaseConvergeSlot, $sformatf(
           "m_c is attempt slot %0d, the specification gives %0d", converge_slot,
           PhaseConvergeSlot));
  tb_check(phase_pair == converge_slot && phase_wrap(phase_mc - target + 0.5) - 0.5 <=
               PhaseTolerance && phase_wrap(target - phase_mc + 0.5) - 0.5 <= PhaseTolerance,
           $sformatf("far-end phase %0.4f at pair %0d, %0.3f wanted at m_c", phase_mc,
                     phase_pair, target));
  tb_check(data_slot >= 0, $sformatf("CONVERGE ended in phase %0d with cause %0d, not in DATA",
                                     phase, cause));
  if (data_slot < 0) return;
  tb_check(data_slot - ProbeEndSlot <= PhaseDataLimit, $sformatf(
           "DATA %0d symbols after the probe end, later than %0d", data_slot - ProbeEndSlot,
           PhaseDataLimit));
  tb_check(to_data <= PhaseMarginSymbols, $sformatf(
           "DATA %0d symbols after m_c, later than %0d", to_data, PhaseMarginSymbols));
  tb_check(entry_snr.size() > 0 && entry_db >= SnrTargetDb, $sformatf(
           "slicer SNR %0.2f dB over the first %0d DATA symbols, below %0.1f dB", entry_db,
           EntrySnrSymbols, SnrTargetDb));
  tb_check(far_decisions >= PhaseCheckedSymbols, $sformatf(
           "%0d decisions checked, %0d needed", far_decisions, PhaseCheckedSymbols));
  tb_check(far_errors == 0, $sformatf("%0d symbol errors in %0d decisions", far_errors,
                                      far_decisions));
  require_streams(test_name, '{SPhase, SDac, STxReq, SResid, SEqIn, SFfe, SSlicer, SStep,
                               SDecision});
endtask

function automatic bit is_timing_test(string name);
  case (name)
    "loop_silent", "loop_cut", "loop_cut_late": return 1'b1;
    default: return slave_phase_point(name) >= 0;
  endcase
endfunction

// the point of a name slave_phase_0 to slave_phase_7, else -1
function automatic int slave_phase_point(string name);
  if (name.len() != 13 || name.substr(0, 11) != "slave_phase_") return -1;
  if (name[12] < "0" || name[12] >= "0" + PhasePoints) return -1;
  return int'(name[12] - "0");
endfunction

task automatic run_timing_test(string name);
  case (name)
    "loop_silent": test_loop_silent();
    "loop_cut": test_loop_cut(1'b0);
    "loop_cut_late": test_loop_cut(1'b1);
    default:
    if (slave_phase_point(name) >= 0) test_slave_phase(slave_phase_point(name));
    else tb_error($sformatf("unknown timing test %s", name));
  endcase
endtask
