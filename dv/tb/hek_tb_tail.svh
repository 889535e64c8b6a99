// Echo tail tests of the top level

// the slot whose end loads k_p, counted from probe start without the latency
localparam int TailGainSlot = 32867;

// HEK_TAIL with its three fields
function automatic logic [31:0] tail_value(bit enable, int pole, int step);
  return (32'(step) << TailStepShift) | (32'(enable) << TailEnBit) |
      (32'(pole) << TailPoleShift);
endfunction

// POLE and TAIL_EN apply from the next QUIET entry, TAIL_STEP from the next update
task automatic tail_write(bit enable, int pole, int step);
  if (no_tail_block) return;
  apb_write(addr_tail, tail_value(enable, pole, step));
endtask

// k_0 and k_1 as read, in Q7.8; the scoreboard checks the read against the model
task automatic read_tail_gain(output int gain[2]);
  logic [31:0] value;
  if (no_tail_block) begin
    gain = '{0, 0};
    return;
  end
  apb_read(addr_tail_gain, value);
  gain[0] = int'($signed(value[15:0]));
  gain[1] = int'($signed(value[31:16]));
endtask

function automatic real tail_pole_r(int pole);
  real a;
  a = 2.0 ** (-TailPoleA[pole]);
  if (TailPoleB[pole] != 0) a += 2.0 ** (-TailPoleB[pole]);
  return 1.0 - a;
endfunction

// The least-squares gain for the pole of the channel's own echo beyond the span,
// with a white input: (1 - r^2) times the sum over i of tap 192 + 2i + p times r^i.
function automatic real tail_truth(int p, int latency, int pole);
  real r;
  real weight;
  real sum;
  r = tail_pole_r(pole);
  weight = 1.0;
  sum = 0.0;
  for (int i = 0; i < 2000 && weight > 1.0e-9; i++) begin
    sum += hek_chan_echo_tap(NumEcTaps + 2 * i + p, latency) * weight;
    weight *= r;
  end
  return (1.0 - r * r) * sum;
endfunction

function automatic real magnitude(real value);
  return value < 0.0 ? -value : value;
endfunction

// The gain read after the load must be the table's own least-squares gain, so an
// open line's tail is found and a reflection in the last taps (c_tail) does not
// become a tail. The bound covers the read's Q7.8 step, the interpolation of the
// table at the sampling instants and the biases the specification leaves in.
localparam real TailGainTolerance = 0.05;
localparam real TailGainFloor = 1.0 / 64.0;

task automatic tail_truth_report(input int latency, input int gain[2],
                                 input int pole = SpecTailPoleReset);
  real read_lsb;
  real truth;
  for (int p = 0; p < 2; p++) begin
    read_lsb = real'(gain[p]) / 256.0;
    truth = tail_truth(p, latency, pole);
    $display(
        "%s %s: k_%0d read %0.4f LSB (model %0.4f, twin %0.4f), least-squares gain of the table %0.4f LSB at pole %0d",
        test_name, cable_name, p, read_lsb, real'(hek_model_tail_gain(p)) / real'(1 << TailGainFraction),
        hek_twin_echo_tail_gain(p), truth, pole);
    tb_check(magnitude(read_lsb - truth) <= TailGainTolerance * magnitude(truth) + TailGainFloor,
             $sformatf("k_%0d reads %0.4f LSB, the table's gain is %0.4f LSB", p, read_lsb, truth));
  end
endtask

// wait for the first cycle in which the loaded gain shows
task automatic wait_tail_loaded(input int latency, output bit reached);
  longint target;
  target = longint'(latency) + longint'(TailGainSlot) + 1;
  wait_phase(PhLoad, 2 * StartupCycles, reached);
  tb_check(reached, "LOAD not reached");
  if (!reached) return;
  while (attempt_slot < target && dut.phase == PhLoad && cycle < cycle_budget) @(posedge clk);
  reached = attempt_slot >= target && dut.phase == PhLoad;
  tb_check(reached, "LOAD ended before the tail's gain was loaded");
endtask

// 1. Slave mode at +-100 ppm: the tail bit for bit through PROBE, LOAD, CONVERGE
// and DATA, where every residual is compared, with 9 and 11-cycle slots from
// bursts of manual steps in CONVERGE and from the timing loop in DATA, and k_p
// read at the load, in CONVERGE and in DATA.
localparam int TailExactStep = 10;

task automatic test_tail_exact();
  bit reached;
  int gain[2];
  int loaded_gain[2];
  int model_loaded[2];
  int length;
  int distinct;
  int last_read;
  longint resid_from;
  longint resid_slots;
  longint from_slot;
  corner_begin(SlaveStartupCycles + 1_200_000, 1'b1);
  far_check_on = 1'b1;
  tail_write(1'b1, SpecTailPoleReset, TailExactStep);
  train_start();
  wait_tail_loaded(CornerLatency, reached);
  if (!reached) return;
  model_loaded[0] = hek_model_tail_gain(0);
  model_loaded[1] = hek_model_tail_gain(1);
  read_tail_gain(loaded_gain);
  wait_slots(5);
  read_tail_gain(gain);
  tail_truth_report(CornerLatency, loaded_gain);

  wait_phase(PhConverge, 400_000, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  resid_from = matched[SResid];
  from_slot = slot_now;
  distinct = 0;
  last_read = (loaded_gain[1] << 16) | (loaded_gain[0] & 16'hFFFF);
  // the timing loop holds during the bursts
  ctrl_write(1'b1, 1'b0, CornerLatency, 1'b1);
  for (int burst = 0; burst < 6; burst++) begin
    length = rng_range(7, 11);
    for (int i = 0; i < length; i++) step_at_update(1, 8 + (i % 2));
    for (int i = 0; i < length; i++) step_at_update(0, 8 + (i % 2));
    read_tail_gain(gain);
    if (((gain[1] << 16) | (gain[0] & 16'hFFFF)) != last_read) distinct++;
    last_read = (gain[1] << 16) | (gain[0] & 16'hFFFF);
  end
  ctrl_write(1'b1, 1'b0, CornerLatency, 1'b0);
  startup_to(PhData, SlaveStartupCycles, reached);
  if (!reached) return;
  for (int i = 0; i < 24; i++) begin
    wait_slots(longint'(rng_range(200, 600)));
    read_tail_gain(gain);
    if (((gain[1] << 16) | (gain[0] & 16'hFFFF)) != last_read) distinct++;
    last_read = (gain[1] << 16) | (gain[0] & 16'hFFFF);
  end
  resid_slots = slot_now - from_slot;

  $display(
      "tail_exact %s %0.1f ppm: k read at the load %0d %0d, last %0d %0d (Q7.8), %0d changes over %0d reads, exact reads in LOAD/CONVERGE/DATA %0d/%0d/%0d",
      cable_name, ppm, loaded_gain[0], loaded_gain[1], gain[0], gain[1], distinct, 30,
      tail_gain_exact[PhLoad], tail_gain_exact[PhConverge], tail_gain_exact[PhData]);
  $display(
      "tail_exact %s %0.1f ppm: %0d residuals compared over %0d CONVERGE and DATA slots, CONVERGE slots of 9/10/11 cycles %0d/%0d/%0d, DATA %0d/%0d/%0d",
      cable_name, ppm, matched[SResid] - resid_from, resid_slots, slot_lengths[PhConverge][9],
      slot_lengths[PhConverge][10], slot_lengths[PhConverge][11], slot_lengths[PhData][9],
      slot_lengths[PhData][10], slot_lengths[PhData][11]);
  tb_check(tail_gain_exact[PhLoad] >= 2, "fewer than two reads of k_p checked in LOAD");
  tb_check(tail_gain_exact[PhConverge] >= 6, "fewer than six reads of k_p checked in CONVERGE");
  tb_check(tail_gain_exact[PhData] >= 24, "fewer than 24 reads of k_p checked in DATA");
  tb_check(hek_model_tail_gain(0) != model_loaded[0] || hek_model_tail_gain(1) != model_loaded[1],
           "the model's k_p did not move after the load, so the tail's LMS was not exercised");
  tb_check(distinct > 0, "every read of k_p after the load returned the same value");
  tb_check(slot_lengths[PhConverge][9] > 0, "no 9-cycle CONVERGE slot");
  tb_check(slot_lengths[PhData][9] + slot_lengths[PhData][11] > 0, "no 9 or 11-cycle DATA slot");
  tb_check(matched[SResid] - resid_from >= 2 * (resid_slots - 8), $sformatf(
           "%0d residuals compared over %0d slots", matched[SResid] - resid_from, resid_slots));
  tb_check(far_errors == 0, $sformatf("%0d symbol errors", far_errors));
  require_streams("tail_exact", '{SPhase, SDac, STxReq, SResid, SEqIn, SSlicer, SStep});
endtask

// 2. EC_FREEZE holds k_p and the LMS correction of t_p, which still decays and
// takes its input; HEK_TAIL reads back the pole and step written, and the
// attempt runs on a pole drawn from the seed and PN_SEED 0, whose sequence is
// that of state 0x4000 and whose warm start must follow it.
localparam int TailFreezeStep = 8;

task automatic test_tail_freeze();
  bit reached;
  int pole;
  int gain[2];
  int frozen_gain[2];
  int moved_before;
  int moved_after;
  int held_reads;
  int last_read;
  int now_read;
  logic [31:0] value;
  logic [31:0] written;
  corner_begin(StartupCycles + 600_000, 1'b0);
  pole = rng_range(0, 15);
  written = tail_value(1'b1, pole, TailFreezeStep);
  apb_write(addr_tail, written);
  apb_read(addr_tail, value);
  tb_check(value == written, $sformatf("HEK_TAIL reads 0x%08x after 0x%08x", value, written));
  // CONVERGE may not time out before the test ends
  apb_write(addr_converge, 32'h0040_0AFF);
  apb_write(addr_pn_seed, 32'h0);
  train_start();
  wait_tail_loaded(CornerLatency, reached);
  if (!reached) return;
  read_tail_gain(gain);
  tail_truth_report(CornerLatency, gain, pole);
  wait_phase(PhConverge, 600_000, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  wait_slots(200);

  // LMS on: the read moves
  read_tail_gain(gain);
  last_read = (gain[1] << 16) | (gain[0] & 16'hFFFF);
  moved_before = 0;
  for (int i = 0; i < 12; i++) begin
    wait_slots(longint'(rng_range(20, 60)));
    read_tail_gain(gain);
    now_read = (gain[1] << 16) | (gain[0] & 16'hFFFF);
    if (now_read != last_read) moved_before++;
    last_read = now_read;
  end

  // frozen: every read returns the gain of the freeze
  ctrl_write_early(1'b0, 1'b1, CornerLatency);
  wait_slots(2);
  read_tail_gain(frozen_gain);
  held_reads = 0;
  for (int i = 0; i < 20; i++) begin
    wait_slots(longint'(rng_range(10, 50)));
    read_tail_gain(gain);
    if (gain[0] == frozen_gain[0] && gain[1] == frozen_gain[1]) held_reads++;
  end
  ctrl_write_early(1'b0, 1'b0, CornerLatency);

  // LMS on again
  last_read = (frozen_gain[1] << 16) | (frozen_gain[0] & 16'hFFFF);
  moved_after = 0;
  for (int i = 0; i < 12; i++) begin
    wait_slots(longint'(rng_range(20, 60)));
    read_tail_gain(gain);
    now_read = (gain[1] << 16) | (gain[0] & 16'hFFFF);
    if (now_read != last_read) moved_after++;
    last_read = now_read;
  end
  apb_read(addr_tail, value);
  tb_check(value == written, $sformatf("HEK_TAIL reads 0x%08x after the attempt", value));
  $display(
      "tail_freeze %s: PN_SEED 0, pole %0d step %0d, reads that moved before/after the freeze %0d/%0d of 12, frozen reads equal to the freeze's %0d of 20, exact reads in CONVERGE %0d",
      cable_name, pole, TailFreezeStep, moved_before, moved_after, held_reads,
      tail_gain_exact[PhConverge]);
  tb_check(moved_before > 0 && moved_after > 0, "k_p did not move with the LMS on");
  tb_check(held_reads == 20, "k_p moved while EC_FREEZE was set");
  tb_check(tail_gain_exact[PhConverge] >= 40, "fewer than 40 reads of k_p checked in CONVERGE");
  require_streams("tail_freeze", '{SPhase, SDac, SResid});
endtask

// 3. Reset in the middle of CORRELATE with an access to HEK_TAIL in the first
// cycle after it. The correlation sums and u must start again with the next
// attempt, whose residuals and gain are compared through the load. That attempt
// runs on the former reset PN_SEED 0x7FFF.
task automatic test_tail_reset();
  bit reached;
  int gain[2];
  logic [31:0] value;
  corner_begin(2 * StartupCycles + 200_000, 1'b0);
  train_start();
  wait_phase(PhCorrelate, 20_000, reached);
  tb_check(reached, "CORRELATE not reached");
  if (!reached) return;
  wait_slots(longint'(rng_range(200, 30_000)));
  tb_check(dut.phase == PhCorrelate, "CORRELATE ended before the reset");
  #(rng_range(1, LowPs + HighPs - 3));
  rst_n = 1'b0;
  repeat (rng_range(2, 6)) @(posedge clk);
  rst_n <= 1'b1;

  // a write of HEK_TAIL in the first free cycle, then its one wait state
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  apb_drive(1'b1, 1'b0, 1'b1, addr_tail, 32'h0000_C105);
  @(posedge clk);
  apb_drive(1'b1, 1'b1, 1'b1, addr_tail, 32'h0000_C105);
  @(posedge clk);
  tb_check(!pready, "pready in the first access cycle after reset");
  @(posedge clk);
  tb_check(pready && !pslverr, "the first write after reset did not complete");
  apb_drive(1'b0, 1'b0, 1'b0, 0, '0);
  apb_busy = 1'b0;
  apb_read(addr_tail, value);
  tb_check(value == 32'h0000_C105, $sformatf("HEK_TAIL reads 0x%08x after the first write", value));
  apb_read(addr_tail_gain, value);
  tb_check(value == 0, $sformatf("HEK_TAIL_GAIN reads 0x%08x after reset", value));
  expect_status("after the reset in CORRELATE", int'(PhIdle), int'(CauseNone), 0);

  // a fresh attempt, compared through the load and the first filter slots
  corner_settings(1'b0);
  apb_write(addr_pn_seed, 32'h7FFF);
  far_follows_link = 1'b1;
  train_start();
  wait_tail_loaded(CornerLatency, reached);
  if (!reached) return;
  read_tail_gain(gain);
  tail_truth_report(CornerLatency, gain);
  while (attempt_slot < longint'(CornerLatency + FilterFirstSlot + 1000) && dut.phase == PhLoad &&
         cycle < cycle_budget) @(posedge clk);
  read_tail_gain(gain);
  $display(
      "tail_reset %s: reset in CORRELATE, HEK_TAIL written in the first cycle after it, the next attempt compared to probe slot %0d with k %0d %0d (Q7.8)",
      cable_name, attempt_slot, gain[0], gain[1]);
  tb_check(tail_gain_exact[PhLoad] >= 2, "fewer than two reads of k_p checked in LOAD");
  require_streams("tail_reset", '{SPhase, SDac, SResid});
endtask

// 4. TAIL_STEP 31, 19, 18 and 17 on a residual whose sign the test holds. The far
// end is silent, and every sample of a CONVERGE or DATA pair gets TailPushLsb
// times the sign of u for its pair, far above the rest of the residual, so every
// LMS slot moves k_p by +2^(18 - shift), one read LSB per 2^(shift - 8) slots.
// The test counts the slots and each one's sigma from the residual it saw, and
// every read of HEK_TAIL_GAIN must show k_p as counted. The scoreboard checks
// the same reads against the model.
localparam int TailPushLsb = 48;
localparam int TailStepSegment = 3072;
localparam int TailStepReadEvery = 1024;
localparam int TailStepOrder[4] = '{31, 19, 18, 17};

function automatic longint tail_step_size(int step);
  return longint'(1) <<< (TailGainFraction - (step > TailShiftMax ? TailShiftMax : step));
endfunction

// An access that starts with no gap at the falling edge after slot cycle 4
// completes in slot cycle 7, after the slot has taken TAIL_STEP and before its
// update lands, so it belongs to the slot returned.
task automatic apb_in_cycle_seven(input bit write, input int addr, input logic [31:0] wdata,
                                  output logic [31:0] rdata, output longint slot);
  int saved_gap;
  bit error;
  do @(negedge clk); while (slot_cycle != 4 || apb_busy);
  slot = attempt_slot;
  saved_gap = apb_max_gap;
  apb_max_gap = 0;
  apb_transfer(write, addr, wdata, rdata, error);
  apb_max_gap = saved_gap;
  tb_check(!error, $sformatf("APB %s of 0x%02x: pslverr", write ? "write" : "read", addr));
endtask

task automatic test_tail_step();
  bit reached;
  bit in_order;
  int segment;
  int reads;
  int reads_counted;
  int lms_slots;
  int up_steps;
  int segment_first_read[4][2];
  int segment_last_read[4][2];
  longint gain_counted[2];
  longint loaded[2];
  longint last_slot_of[4];
  longint counted_to;
  longint first_update;
  longint slot;
  longint next_read;
  longint step_units;
  logic [31:0] value;
  logic [31:0] written;
  corner_begin(StartupCycles + 400_000, 1'b0);
  far_follows_link = 1'b0;
  apb_write(addr_converge, 32'h0040_0AFF);
  // TAIL_STEP 16 alone sets bit 16 and reads back as written
  written = tail_value(1'b1, SpecTailPoleReset, 16);
  apb_write(addr_tail, written);
  apb_read(addr_tail, value);
  tb_check(value == written, $sformatf("HEK_TAIL reads 0x%08x after 0x%08x", value, written));
  written = tail_value(1'b1, SpecTailPoleReset, TailStepOrder[0]);
  apb_write(addr_tail, written);
  apb_read(addr_tail, value);
  tb_check(value == written, $sformatf("HEK_TAIL reads 0x%08x after 0x%08x", value, written));
  train_start();
  wait_tail_loaded(CornerLatency, reached);
  if (!reached) return;
  for (int p = 0; p < 2; p++) begin
    loaded[p] = longint'(hek_model_tail_gain(p));
    gain_counted[p] = loaded[p];
    tb_check((loaded[p] & 3) == 0, $sformatf("the model loads k_%0d = %0d with a low bit set", p,
                                            loaded[p]));
  end

  // nothing ends HOLD on a silent line, so noise stands in for the far end there
  hold_noise_burst(reached);
  if (!reached) return;
  wait_phase(PhConverge, 400_000, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  tail_push_lsb = TailPushLsb;
  // The slot monitor notes the entry once the monitor has seen the slot's first
  // cycle. The first CONVERGE slot has a HOLD pair before it and updates nothing.
  repeat (4) @(negedge clk);
  tb_check(entries[PhConverge] == 1, $sformatf("%0d entries to CONVERGE", entries[PhConverge]));
  first_update = entry_slot[PhConverge] + 1;
  counted_to = first_update - 1;
  for (int i = 0; i < 4; i++) last_slot_of[i] = -1;
  lms_slots = 0;
  up_steps = 0;
  reads = 0;
  reads_counted = 0;
  in_order = 1'b1;

  for (segment = 0; segment < 4; segment++) begin
    if (segment > 0) begin
      written = tail_value(1'b1, SpecTailPoleReset, TailStepOrder[segment]);
      apb_in_cycle_seven(1'b1, addr_tail, written, value, slot);
      last_slot_of[segment-1] = slot;
      apb_read(addr_tail, value);
      tb_check(value == written, $sformatf("HEK_TAIL reads 0x%08x after 0x%08x", value, written));
    end
    next_read = attempt_slot;
    for (int r = 0; r <= TailStepSegment / TailStepReadEvery; r++) begin
      if (r > 0) begin
        next_read += TailStepReadEvery;
        while (attempt_slot < next_read && cycle < cycle_budget) @(posedge clk);
      end
      apb_in_cycle_seven(1'b0, addr_tail_gain, '0, value, slot);
      reads++;
      if (dut.phase != PhConverge && dut.phase != PhData) in_order = 1'b0;

      // the updates of slots up to slot - 1 have landed
      for (longint s = counted_to + 1; s < slot; s++) begin
        int step;
        step = TailStepOrder[3];
        for (int i = 3; i >= 0; i--) if (last_slot_of[i] < 0 || s <= last_slot_of[i]) step = TailStepOrder[i];
        step_units = tail_step_size(step);
        lms_slots++;
        for (int p = 0; p < 2; p++) begin
          longint index;
          index = 2 * (s - 1) + p;
          if (!tail_sigma.exists(index)) begin
            tb_error($sformatf("no residual of pair %0d phase %0d was seen with the push", s - 1, p));
            continue;
          end
          if (tail_sigma[index] > 0) up_steps++;
          gain_counted[p] += tail_sigma[index] * step_units;
        end
      end
      if (slot > counted_to + 1) counted_to = slot - 1;

      for (int p = 0; p < 2; p++) begin
        int read;
        int expected;
        read = int'($signed(value[16*p+:16]));
        expected = int'(gain_counted[p] >>> TailGainReadShift);
        if (r == 0) segment_first_read[segment][p] = read;
        segment_last_read[segment][p] = read;
        if (read == expected) reads_counted++;
        else begin
          tb_error($sformatf(
                   "TAIL_STEP %0d, slot %0d: K%0d reads %0d, the count of LMS slots gives %0d (k_p %0d)",
                   TailStepOrder[segment], slot, p, read, expected, gain_counted[p]));
        end
      end
    end
  end
  tail_push_lsb = 0;

  for (segment = 0; segment < 4; segment++) begin
    $display(
        "tail_step %s: TAIL_STEP %0d over %0d slots, K0 %0d to %0d, K1 %0d to %0d (Q7.8), %0d slots per read LSB",
        cable_name, TailStepOrder[segment], TailStepSegment, segment_first_read[segment][0],
        segment_last_read[segment][0], segment_first_read[segment][1],
        segment_last_read[segment][1], (1 << TailGainReadShift) / tail_step_size(
        TailStepOrder[segment]));
  end
  $display(
      "tail_step %s: k_p loaded %0d %0d, counted %0d %0d (Q7.18) over %0d LMS slots, %0d of %0d phase steps up, %0d pushed residuals against the push, %0d of %0d reads as counted, %0d exact against the model in CONVERGE/DATA",
      cable_name, loaded[0], loaded[1], gain_counted[0], gain_counted[1], lms_slots, up_steps,
      2 * lms_slots, tail_push_against, reads_counted, 2 * reads,
      tail_gain_exact[PhConverge] + tail_gain_exact[PhData]);
  tb_check(in_order, "the phase left CONVERGE and DATA while the steps ran");
  tb_check(tail_push_against == 0, $sformatf("%0d residuals had the sign opposite to the push",
                                            tail_push_against));
  tb_check(lms_slots >= 4 * TailStepSegment, $sformatf("only %0d LMS slots counted", lms_slots));
  for (segment = 0; segment < 4; segment++) begin
    for (int p = 0; p < 2; p++) begin
      tb_check(segment_last_read[segment][p] - segment_first_read[segment][p] >=
                   int'(longint'(TailStepSegment) * tail_step_size(TailStepOrder[segment]) >>>
                        TailGainReadShift) - 1,
               $sformatf("K%0d moved %0d LSB at TAIL_STEP %0d", p,
                         segment_last_read[segment][p] - segment_first_read[segment][p],
                         TailStepOrder[segment]));
    end
  end
  tb_check(tail_gain_exact[PhConverge] + tail_gain_exact[PhData] >= reads,
           "a read of k_p in CONVERGE or DATA was not exact against the model");
  require_streams("tail_step", '{SPhase, SDac, SResid});
endtask

// 5. START taking effect at slot starts inside the correlation window, master
// mode with every register at reset and the block's assertions on. The first
// QUIET slot still runs the correlation pass of the last pair while the tail
// begins its warm start. Each START is followed by an attempt that is compared
// through the load, with k_p read at the load and EC taps read back in the
// first filter slots. The positions are L + 98, whose QUIET slot runs the pass
// of the window's first pair, L + 99, a slot of the middle half of CORRELATE
// drawn from the seed, the last CORRELATE slot, and L + 32864, whose QUIET slot
// runs the pass of the window's last pair.
localparam int StartTapReads = 4;

// START written so that it completes in slot cycle 4 of the slot before
task automatic start_at_slot(input longint slot, output bit reached);
  int saved_gap;
  do @(negedge clk);
  while ((attempt_now != slot - 1 || slot_cycle != 1 || apb_busy) && attempt_now < slot &&
         cycle < cycle_budget);
  reached = attempt_now == slot - 1 && slot_cycle == 1;
  tb_check(reached, $sformatf("slot %0d of the attempt passed before START could be written",
                              slot - 1));
  if (!reached) return;
  saved_gap = apb_max_gap;
  apb_max_gap = 0;
  train_start();
  apb_max_gap = saved_gap;
endtask

task automatic test_start_in_correlate();
  bit reached;
  int gain[2];
  int exact_before;
  longint positions[$];
  longint filter_slot;
  hek_phase_e interrupted;
  begin_test(11 * StartupCycles, 1'b0);
  positions = '{
      longint'(CornerLatency + CorrFirstPair + 1),
      longint'(CornerLatency + CorrFirstPair + 2),
      longint'(rng_range(LeadInSlots + PnPeriod / 4, LeadInSlots + 3 * PnPeriod / 4)),
      longint'(LeadInSlots + PnPeriod - 1),
      longint'(CornerLatency + SumPassSlot - 1)
  };
  filter_slot = longint'(CornerLatency + FilterFirstSlot);
  train_start();
  foreach (positions[i]) begin
    // the attempt that START cuts short
    wait_phase(PhProbe, 20_000, reached);
    tb_check(reached, "PROBE not reached");
    if (!reached) return;
    start_at_slot(positions[i], reached);
    if (!reached) return;
    interrupted = hek_phase_e'(dut.phase);
    wait_phase(PhQuiet, 40, reached);
    tb_check(reached, $sformatf("START at slot %0d did not enter QUIET", positions[i]));
    if (!reached) return;
    repeat (2) @(negedge clk);
    tb_check(entry_slot[PhQuiet] == positions[i], $sformatf(
             "START written for slot %0d took effect at slot %0d", positions[i],
             entry_slot[PhQuiet]));

    // the next attempt, through the load and into the filter slots
    exact_before = tail_gain_exact[PhLoad];
    wait_tail_loaded(CornerLatency, reached);
    if (!reached) return;
    read_tail_gain(gain);
    tail_truth_report(CornerLatency, gain);
    while (attempt_slot < filter_slot + 256 && dut.phase == PhLoad && cycle < cycle_budget) begin
      @(posedge clk);
    end
    tb_check(dut.phase == PhLoad, "LOAD ended before the first filter slots were compared");
    for (int j = 0; j < StartTapReads; j++) begin
      readback_one(0, rng_range(0, NumEcTaps - 1), 32, 20, $sformatf("after START at slot %0d",
                                                                     positions[i]));
    end
    read_tail_gain(gain);
    tb_check(tail_gain_exact[PhLoad] - exact_before >= 2, $sformatf(
             "after START at slot %0d: fewer than two reads of k_p exact in LOAD", positions[i]));
    $display(
        "start_in_correlate %s: START in phase %0d at slot %0d, the next attempt compared to slot %0d with k %0d %0d (Q7.8)",
        cable_name, interrupted, positions[i], attempt_slot, gain[0], gain[1]);
    if (i + 1 < positions.size()) train_start();
  end
  tb_check(readbacks_done == StartTapReads * positions.size(), $sformatf(
           "%0d EC readbacks", readbacks_done));
  require_streams("start_in_correlate", '{SPhase, SDac, SResid});
endtask

// 6. TAIL_EN clear, with a pole and step other than the reset ones, in the first
// attempt after reset from the random initial state of the seed. HEK_TAIL_GAIN
// must read 0 in LOAD and CONVERGE, and the taps and the echo estimate must
// follow the model, through the load, the product steps of slot L + 32870 and
// CONVERGE.
localparam int TailOffPole = 9;
localparam int TailOffStep = 12;
localparam int TailOffTapReads = 6;

task automatic test_tail_off_first();
  bit reached;
  int gain[2];
  int zero_reads;
  logic [31:0] value;
  logic [31:0] written;
  corner_begin(StartupCycles + 300_000, 1'b0);
  written = tail_value(1'b0, TailOffPole, TailOffStep);
  apb_write(addr_tail, written);
  apb_read(addr_tail, value);
  tb_check(value == written, $sformatf("HEK_TAIL reads 0x%08x after 0x%08x", value, written));
  train_start();
  zero_reads = 0;
  wait_tail_loaded(CornerLatency, reached);
  if (!reached) return;
  for (int i = 0; i < 2; i++) begin
    read_tail_gain(gain);
    if (gain[0] == 0 && gain[1] == 0) zero_reads++;
  end
  while (attempt_slot < longint'(CornerLatency + FilterFirstSlot + 256) && dut.phase == PhLoad &&
         cycle < cycle_budget) @(posedge clk);
  tb_check(dut.phase == PhLoad, "LOAD ended before the first filter slots were compared");
  for (int j = 0; j < TailOffTapReads; j++) begin
    readback_one(0, rng_range(0, NumEcTaps - 1), 32, 20, "LOAD with TAIL_EN clear");
  end
  read_tail_gain(gain);
  if (gain[0] == 0 && gain[1] == 0) zero_reads++;
  wait_phase(PhConverge, 400_000, reached);
  tb_check(reached, "CONVERGE not reached");
  if (!reached) return;
  wait_slots(2000);
  read_tail_gain(gain);
  if (gain[0] == 0 && gain[1] == 0) zero_reads++;
  $display(
      "tail_off_first %s: TAIL_EN clear, pole %0d step %0d, %0d of 4 reads of HEK_TAIL_GAIN 0, exact reads in LOAD/CONVERGE %0d/%0d, %0d residuals compared",
      cable_name, TailOffPole, TailOffStep, zero_reads, tail_gain_exact[PhLoad],
      tail_gain_exact[PhConverge], matched[SResid]);
  tb_check(zero_reads == 4, "HEK_TAIL_GAIN did not read 0 with TAIL_EN clear");
  tb_check(tail_gain_exact[PhLoad] >= 3 && tail_gain_exact[PhConverge] >= 1,
           "too few reads of k_p exact against the model");
  tb_check(readbacks_done == TailOffTapReads, $sformatf("%0d EC readbacks", readbacks_done));
  require_streams("tail_off_first", '{SPhase, SDac, SResid, SEqIn, SSlicer});
endtask

function automatic bit is_tail_test(string name);
  case (name)
    "tail_exact", "tail_freeze", "tail_reset", "tail_step", "start_in_correlate", "tail_off_first":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_tail_test(string name);
  case (name)
    "tail_exact": test_tail_exact();
    "tail_freeze": test_tail_freeze();
    "tail_reset": test_tail_reset();
    "tail_step": test_tail_step();
    "start_in_correlate": test_start_in_correlate();
    "tail_off_first": test_tail_off_first();
    default: tb_error($sformatf("unknown tail test %s", name));
  endcase
endtask
