// Unit testbench of hek_timing
`timescale 1ns / 1ps

module hek_timing_tb;
  import hek_pkg::*;

  localparam int StepCycle = 2;
  localparam int MaxSlotCycle = 15;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  hek_slot_t slot;
  hek_ctl_t ctl;
  hek_cfg_t cfg;
  hek_cmd_t cmd;
  hek_detector_t detector;
  hek_sym_t measure_sign;
  logic pi_step;
  logic pi_dir;

  hek_timing dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .ctl_i     (ctl),
      .cfg_i     (cfg),
      .cmd_i     (cmd),
      .detector_i(detector),
      .measure_sign_o(measure_sign),
      .pi_step_o (pi_step),
      .pi_dir_o  (pi_dir)
  );

  // Checking and random numbers

  int errors = 0;
  longint checks = 0;
  longint cyc = 0;
  int unsigned rng_state;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cyc, what);
      if (errors >= 10) begin
        $fatal(1, "too many errors");
      end
    end
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic longint sat(longint value, int bits);
    longint high = (longint'(1) << (bits - 1)) - 1;
    longint low = -(longint'(1) << (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // Loop model, from the formulas of the timing recovery section
  // The configuration of symbol m is the one in force at the phase-1 strobe of its pair.

  longint r0[longint];
  longint r1[longint];
  longint u_of[longint];
  bit pair_eq[longint];
  int loop_due[longint];  // slot -> direction
  longint first_slot;  // m_c
  longint integ;
  longint pacc;
  longint model_steps;
  longint integ_high;
  longint integ_low;
  longint pacc_saturated;
  longint frozen_symbols;
  longint integ_after[longint];
  longint pacc_after[longint];
  int directed[$];
  longint state_checks;
  longint exact_steps;

  // master mode: the integrator sums the FFE's main tap measurement instead
  bit measure_on;
  longint measure_sum;
  longint measure_terms;

  function automatic longint r_at(longint n, int p);
    if (n < first_slot) return 0;
    return p == 0 ? r0[n] : r1[n];
  endfunction

  function automatic void loop_symbol(longint m);
    int kp = int'(cfg.kp_shift);
    int ki = int'(cfg.ki_shift);
    int gain = ki > kp ? ki - kp : 0;
    longint threshold = longint'(1) << (14 + ki);
    longint a = r_at(m - 1, 0);
    longint b = r_at(m - 1, 1);
    longint c = r_at(m, 0);
    longint u = (b * (a - c)) >>> 4;
    longint sum;
    u_of[m] = u;
    if (!ctl.role) return;
    if (cfg.timing_freeze) begin
      frozen_symbols++;
      return;
    end
    sum = integ + u;
    if (sum > sat(sum, 22)) integ_high++;
    if (sum < sat(sum, 22)) integ_low++;
    integ = sat(sum, 22);
    sum   = pacc + (u <<< gain) + integ;
    if (sum != sat(sum, 32)) pacc_saturated++;
    pacc = sat(sum, 32);
    if (pacc == threshold || pacc == -threshold) exact_steps++;
    if (pacc >= threshold) begin
      pacc -= threshold;
      loop_due[m+2] = 0;
      model_steps++;
    end else if (pacc <= -threshold) begin
      pacc += threshold;
      loop_due[m+2] = 1;
      model_steps++;
    end
  endfunction

  // Slot and detector stimulus
  // Slots last 9 to 11 cycles, or longer while the strobes pause. The phase-1 sample of
  // pair n reaches the equalizer 3 or 4 cycles after its strobe, as the front end
  // delivers it, and the FFE hands over the detector product of symbol n a cycle later.

  typedef struct {
    longint cycle;
    bit phase;
    longint value;
  } eq_event_t;

  eq_event_t eq_queue[$];
  longint slot_index;
  int slot_pos;
  int slot_len;
  int strobe0_pos;
  longint slot_start_cycle;
  bit pause_next;
  int beta;  // timing offset seen by the detector
  int level;
  int noise;
  bit wild;
  int sym_next;
  hek_phase_e phase_next;
  hek_cfg_t cfg_next;
  logic role_next;
  bit converge_next;

  // step schedule
  bit waiting;
  bit waiting_dir;
  bit due;
  bit due_dir;
  bit loop_now;
  bit loop_now_dir;
  bit dir_now;
  int manual_permille;
  longint manual_steps;
  longint loop_issued;
  longint loop_lost;
  longint issued;

  function automatic int clamp12(int value);
    return int'(sat(value, EqWidth));
  endfunction

  // samples of pair n, from its symbol and the next one
  function automatic void make_pair(longint n);
    int sym = sym_next;
    if (directed.size() >= 2 && pair_eq[n]) begin
      r0[n] = directed.pop_front();
      r1[n] = directed.pop_front();
      return;
    end
    sym_next = rand_range(-1, 1);
    r0[n] = clamp12(level * sym + rand_range(-noise, noise));
    r1[n] = clamp12((level * (sym + sym_next)) / 2 + beta * (sym - sym_next) +
                    rand_range(-noise, noise));
    if (wild || rand_range(0, 49) == 0) begin
      r0[n] = rand_range(-2048, 2047);
      r1[n] = rand_range(-2048, 2047);
    end
  endfunction

  function automatic void push_event(longint at, bit phase, longint value);
    eq_event_t e;
    e.cycle = at;
    e.phase = phase;
    e.value = value;
    eq_queue.push_back(e);
  endfunction

  task automatic drive_cycle();
    bit manual;
    bit manual_dir;
    bit start;
    bit expect_step;
    bit expect_dir;
    @(negedge clk);
    cyc++;
    cmd = '0;
    detector = '0;
    slot.strobe = 1'b0;
    slot.phase = 1'b0;
    ctl.converge_start = 1'b0;
    cfg = cfg_next;

    // slot timing
    start = slot_pos >= slot_len - 1;
    if (start) begin
      int gap = rand_range(4, 6);
      slot_pos = 0;
      slot_index++;
      slot_start_cycle = cyc;
      slot_len = rand_range(9, 11);
      // the loop words hold the update of symbol n - 2 and none later
      if (rst_n && ctl.role && integ_after.exists(slot_index - 2) && slot_index - 2 >= first_slot)
          begin
        check(
            longint'(dut.integ_q) == integ_after[slot_index-2] &&
                  longint'(dut.pacc_q) == pacc_after[slot_index-2],
            $sformatf(
            "loop words after symbol %0d: %0d %0d, expected %0d %0d",
            slot_index - 2,
            dut.integ_q,
            dut.pacc_q,
            integ_after[slot_index-2],
            pacc_after[slot_index-2]
            ));
        state_checks++;
      end
      if (pause_next) slot_len += rand_range(8, 20);
      pause_next = 0;
      strobe0_pos = slot_len - 1 - gap;
      ctl.phase = phase_next;
      ctl.role = role_next;
      if (converge_next) begin
        ctl.phase = PhConverge;
        ctl.converge_start = 1'b1;
        first_slot = slot_index;
        integ = 0;
        pacc = 0;
        converge_next = 0;
      end
      pair_eq[slot_index] = ctl.phase == PhConverge || ctl.phase == PhData;
      make_pair(slot_index);
      if (pair_eq.exists(slot_index - 1) && pair_eq[slot_index-1]) begin
        push_event(cyc + rand_range(3, 4), 1'b1, u_of[slot_index-1]);
      end
    end else begin
      slot_pos++;
    end
    slot.slot_start = start;
    slot.slot_cycle = 4'(slot_pos > MaxSlotCycle ? MaxSlotCycle : slot_pos);
    if (slot_pos == strobe0_pos) begin
      slot.strobe = 1'b1;
      slot.phase  = 1'b0;
    end
    if (slot_pos == slot_len - 1) begin
      slot.strobe = 1'b1;
      slot.phase  = 1'b1;
      if (pair_eq.exists(slot_index) && pair_eq[slot_index]) begin
        loop_symbol(slot_index);
        integ_after[slot_index] = integ;
        pacc_after[slot_index]  = pacc;
      end
    end

    // detector product
    check(eq_queue.size() == 0 || eq_queue[0].cycle >= cyc, "stimulus out of order");
    if (eq_queue.size() > 0 && eq_queue[0].cycle == cyc) begin
      eq_event_t e = eq_queue.pop_front();
      detector.valid = 1'b1;
      detector.value = $bits(detector.value)'(e.value);
    end else if (measure_on && rand_range(0, 4) == 0) begin
      longint term = rand_range(-2048, 2047);
      detector.measure = 1'b1;
      detector.carry = rand_range(0, 1) == 1;
      detector.value = $bits(detector.value)'(term);
      measure_terms++;
    end

    // firmware request
    manual = rand_range(0, 999) < manual_permille;
    manual_dir = rand_range(0, 1) == 1;
    cmd.step = manual;
    cmd.step_dir = manual_dir;
    if (manual) manual_steps++;

    // expected output in this cycle
    #1;
    // in slave mode the sign follows the loop's own integrator and nobody reads it
    if (!ctl.role && !ctl.converge_start)
      check(measure_sign == 2'((measure_sum > 0) - (measure_sum < 0)), $sformatf(
            "measure sign %0d with a sum of %0d", measure_sign, measure_sum));
    if (ctl.converge_start) measure_sum = 0;
    else if (detector.measure && !ctl.role) begin
      measure_sum += longint'(detector.value) + longint'(detector.carry);
    end
    expect_step = (due || loop_now) && slot_pos == StepCycle;
    expect_dir  = due ? due_dir : loop_now_dir;
    check(pi_step == expect_step, $sformatf(
          "step %0b, expected %0b (manual %0b, loop %0b)", pi_step, expect_step, due, loop_now));
    if (pi_step && expect_step) begin
      check(pi_dir == expect_dir, $sformatf("step direction %0b, expected %0b", pi_dir, expect_dir
            ));
      dir_now = expect_dir;
      issued++;
    end else begin
      check(pi_dir == dir_now, "direction held between steps");
    end

    // schedule update at the end of this cycle
    if (slot_pos == StepCycle) begin
      if (loop_now && due) loop_lost++;
      if (loop_now && !due) loop_issued++;
      due = 0;
      loop_now = 0;
    end
    if (start) begin
      due = waiting && !manual;
      due_dir = waiting_dir;
      waiting = 0;
      loop_now = loop_due.exists(slot_index);
      if (loop_now) begin
        loop_now_dir = loop_due[slot_index] != 0;
        loop_due.delete(slot_index);
      end
    end
    if (manual) begin
      due = 0;
      waiting = 1;
      waiting_dir = manual_dir;
    end
  endtask

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) drive_cycle();
  endtask

  // a few LOAD slots, whose pairs have no equalizer input, then the first CONVERGE slot
  task automatic converge(bit role);
    longint load_end;
    phase_next = PhLoad;
    load_end   = slot_index + 3;
    while (slot_index < load_end) drive_cycle();
    role_next = role;
    converge_next = 1;
    phase_next = PhConverge;
    while (converge_next) drive_cycle();
  endtask

  task automatic reset_mid_traffic();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      cyc++;
      #1;
      check(!pi_step && !pi_dir, "outputs low in reset");
    end
    rst_n = 1'b1;
    // every unit restarts, so no sample of the old pairs arrives and the phase is IDLE
    eq_queue.delete();
    loop_due.delete();
    integ_after.delete();
    pacc_after.delete();
    foreach (pair_eq[n]) pair_eq[n] = 0;
    phase_next = PhIdle;
    ctl.phase = PhIdle;
    waiting = 0;
    due = 0;
    loop_now = 0;
    dir_now = 0;
    integ = 0;
    pacc = 0;
    measure_sum = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 32'h85EB_CA6B ^ seed;
    if (rng_state == 0) rng_state = 1;
    $display("hek_timing_tb: seed %0d", seed);

    cfg_next = CfgReset;
    cfg = CfgReset;
    ctl = '0;
    ctl.phase = PhIdle;
    role_next = 1'b0;
    phase_next = PhIdle;
    cmd = '0;
    detector = '0;
    slot = '0;
    slot_index = -1;
    slot_pos = 0;
    slot_len = 12;
    strobe0_pos = -1;
    first_slot = 0;
    level = 1500;
    noise = 100;
    beta = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // master mode: manual steps only, with the loop's input running and the main tap
    // measurement summed in the integrator
    manual_permille = 30;
    beta = 500;
    converge(1'b0);
    measure_on = 1;
    run(600);
    measure_on = 0;
    phase_next = PhData;
    run(2400);
    manual_permille = 300;
    run(1000);

    // slave mode with the reset gains, late then early
    manual_permille = 5;
    converge(1'b1);
    run(8000);
    phase_next = PhData;
    beta = -500;
    run(8000);

    // fast gains and a KP above KI, with pauses of the strobes and wild samples
    cfg_next.ki_shift = 4'd6;
    cfg_next.kp_shift = 4'd9;
    beta = 300;
    converge(1'b1);
    for (int i = 0; i < 30; i++) begin
      run(rand_range(50, 300));
      pause_next = rand_range(0, 2) == 0;
      if (rand_range(0, 3) == 0) beta = -beta;
      wild = rand_range(0, 4) == 0;
      // configuration changes land anywhere in the slot
      if (rand_range(0, 2) == 0) cfg_next.timing_freeze = !cfg_next.timing_freeze;
      if (rand_range(0, 3) == 0) cfg_next.kp_shift = 4'(rand_range(0, 15));
      if (rand_range(0, 3) == 0) cfg_next.ki_shift = 4'(rand_range(0, 15));
      if (rand_range(0, 5) == 0) manual_permille = rand_range(0, 400);
    end
    wild = 0;
    cfg_next.timing_freeze = 1'b0;

    // pacc exactly on -2^14 and then on +2^14 with both gains 0: symbol m_c has a zero
    // detector, m_c + 1 gives u = (-64 * 2048) >>> 4 = -8192 and pacc = 2u, and m_c + 2
    // gives u = (-96 * -2048) >>> 4 = 12288, integ 4096 and pacc 16384
    cfg_next.ki_shift = 4'd0;
    cfg_next.kp_shift = 4'd0;
    manual_permille = 0;
    directed = '{1024, -64, -1024, -96, 1024, 0};
    converge(1'b1);
    run(200);
    directed.delete();

    // an integrator and a phase accumulator at their limits, both ways
    cfg_next.ki_shift = 4'd0;
    cfg_next.kp_shift = 4'd0;
    manual_permille = 20;
    beta = 2000;
    level = 2000;
    noise = 0;
    run(3000);
    beta = -2000;
    run(3000);
    cfg_next.ki_shift = 4'd15;
    cfg_next.kp_shift = 4'd0;
    run(3000);
    level = 1500;
    noise = 100;
    beta = 400;

    // the loop holds outside CONVERGE and DATA, while the steps still due go out
    phase_next = PhIdle;
    run(500);

    // reset alone in traffic, then a firmware request in the first cycle after it
    cfg_next  = CfgReset;
    role_next = 1'b1;
    converge(1'b1);
    phase_next = PhData;
    run(1000 + rand_range(0, 9));
    reset_mid_traffic();
    manual_permille = 1000;
    drive_cycle();
    manual_permille   = 5;
    cfg_next.ki_shift = 4'd9;
    cfg_next.kp_shift = 4'd4;
    converge(1'b1);
    phase_next = PhData;
    run(20000);

    run(100);
    check(
        model_steps > 200 && loop_issued > 100 && loop_lost > 0, $sformatf(
        "loop steps: %0d from the model, %0d issued, %0d lost", model_steps, loop_issued, loop_lost
        ));
    check(manual_steps > 100 && state_checks > 3000, "manual requests and loop words seen");
    check(exact_steps >= 2, "steps from a pacc exactly on the threshold");
    check(measure_terms > 50, "main tap measurement terms");
    check(integ_high > 0 && integ_low > 0 && pacc_saturated > 0 && frozen_symbols > 0,
          "integrator, accumulator and freeze reached");
    $display(
        "hek_timing_tb: %0d steps issued, %0d manual requests, %0d loop steps issued, %0d lost",
        issued, manual_steps, loop_issued, loop_lost);
    $display("hek_timing_tb: %0d integrator and %0d accumulator saturations, %0d frozen symbols",
             integ_high + integ_low, pacc_saturated, frozen_symbols);
    $display("hek_timing_tb: %0d loop word checks, %0d steps from a pacc on the threshold",
             state_checks, exact_steps);
    if (errors == 0) $display("PASS hek_timing_tb (%0d checks)", checks);
    else $fatal(1, "FAIL hek_timing_tb: %0d errors", errors);
    $finish;
  end


  // cycle watchdog: a run that outlasts it has hung
  localparam int unsigned WatchdogCycles = 20000000;
  int unsigned watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles)
      $fatal(1, "watchdog: no verdict after %0d cycles", WatchdogCycles);
  end

endmodule
