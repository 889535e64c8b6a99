// Unit testbench of hek_timing
`timescale 1ns / 1ps

module hek_timing_tb;
  import hek_pkg::*;

  localparam int StepCycle = 2;
  localparam int MaxSlotCycle = 15;
  // from the FFE's insert of a pair to its slicer output, and between two inserts
  localparam int PassLatency = 11;
  localparam int InsertGap = 9;
  localparam longint SlicerMax = (longint'(1) << (SlicerWidth - 1)) - 1;
  localparam longint SlicerMin = -(longint'(1) << (SlicerWidth - 1));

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
  hek_slicer_t slicer;
  logic [GearAgeWidth-1:0] age;
  hek_measure_t measure;
  logic mse_below;
  hek_sym_t measure_sign;
  logic pi_step;
  logic pi_dir;

  hek_timing dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .slot_i        (slot),
      .ctl_i         (ctl),
      .cfg_i         (cfg),
      .cmd_i         (cmd),
      .slicer_i      (slicer),
      .age_i         (age),
      .measure_i     (measure),
      .mse_below_i   (mse_below),
      .measure_sign_o(measure_sign),
      .pi_step_o     (pi_step),
      .pi_dir_o      (pi_dir)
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

  function automatic int slice(longint q);
    if (q > longint'(SlicerThreshold)) return 1;
    if (q < -longint'(SlicerThreshold)) return -1;
    return 0;
  endfunction

  // Loop model, from the formulas of the timing recovery section
  // It runs at the phase-1 strobe of pair m, with the settings in force there and the
  // acquisition state that the judgments of the symbols before m left, and keeps the
  // strobe's cycle with the step for the step rule.

  longint q_of[longint];
  bit pair_eq[longint];
  bit role_of[longint];
  longint pending_strobe[$];  // loop steps waiting for their slot, oldest first
  bit pending_dir[$];
  bit below_of[longint];
  bit tracking_after[longint];
  bit judged[$];  // directed judgments of the next slave symbols
  bit judge_due;
  bit judge_value;
  longint below_run;
  bit tracking;
  longint track_from;  // first symbol at the tracking gain
  int below_permille;
  longint tracked_symbols;
  longint first_slot;  // m_c
  longint integ;
  longint pacc;
  longint q_before;
  int d_before;
  longint model_steps;
  longint integ_high;
  longint integ_low;
  longint pacc_saturated;
  longint frozen_symbols;
  longint early_symbols;
  longint nonzero_u;
  longint integ_after[longint];
  longint pacc_after[longint];
  longint directed[$];
  longint state_checks;
  longint exact_steps;

  // the FFE's main tap measurement, in either role summed with the integrator's adder in
  // cycles without a symbol, at most 512 terms an attempt as from the FFE
  localparam int MeasureTermsMax = 512;
  bit measure_on;
  longint measure_sum;
  longint measure_terms;
  int attempt_terms;
  longint slave_terms;

  function automatic void loop_symbol(longint m);
    int kp = int'(cfg.kp_shift);
    int ki = int'(cfg.ki_shift);
    int gain = tracking ? (ki > kp ? ki - kp : 0) : ki;
    longint threshold = longint'(1) << (14 + ki);
    longint q = q_of[m];
    int d = slice(q);
    longint u = longint'(d_before) * q - longint'(d) * q_before;
    longint sum;
    q_before   = q;
    d_before   = d;
    role_of[m] = ctl.role;
    if (!ctl.role) return;
    // the judgment of m counts for the gain of m + 1 on, frozen loop or not
    if (judged.size() > 0) below_of[m] = judged.pop_front();
    else below_of[m] = rand_range(0, 999) < below_permille;
    if (tracking) tracked_symbols++;
    if (!tracking) begin
      below_run = below_of[m] ? below_run + 1 : 0;
      if (below_run >= TimingAcquireSymbols) begin
        tracking   = 1;
        track_from = m + 1;
      end
    end
    tracking_after[m] = tracking;
    if (cfg.timing_freeze) begin
      frozen_symbols++;
      return;
    end
    if (m - first_slot < TimingStartSymbols) begin
      early_symbols++;
      return;
    end
    if (u != 0) nonzero_u++;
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
      pending_strobe.push_back(cyc);
      pending_dir.push_back(0);
      model_steps++;
    end else if (pacc <= -threshold) begin
      pacc += threshold;
      pending_strobe.push_back(cyc);
      pending_dir.push_back(1);
      model_steps++;
    end
  endfunction

  // Slot and slicer stimulus
  // Slots last 9 to 11 cycles, or longer while the strobes pause, and a slot plan can
  // give the next slots other lengths and phases. The phase-1 sample of pair n reaches
  // the FFE 3 or 4 cycles after its strobe, or when the pass of the pair before ends,
  // and its symbol leaves the slicer 11 cycles after the FFE took it in. The slicer
  // holds q and d until the next symbol.

  typedef struct {
    longint cycle;
    longint symbol;
  } slicer_event_t;

  typedef struct {
    int len;
    int gap;
    hek_phase_e phase;
  } slot_plan_t;

  slicer_event_t slicer_queue[$];
  slot_plan_t slot_plan[$];
  longint slot_index;
  int slot_pos;
  int slot_len;
  int strobe0_pos;
  longint slot_start_cycle;
  longint last_insert;
  int front_latency;  // 0 draws 3 or 4
  bit pause_next;
  int beta;  // postcursor left at the slicer, which biases the detector
  int level;
  int noise;
  bit wild;
  bit tame;  // no odd symbol now and then
  bit quiet_line;  // every decision 0
  int sym_before;
  longint check_queue[$];
  longint check_cycle[$];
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
  longint watch_from;  // loop steps of pairs strobed from this cycle on are watched
  bit loop_now_watched;
  longint watched_due;
  longint watched_lost;
  longint watched_steps;
  int cut_runs;

  // q of symbol n, from its own symbol and the one before
  function automatic void make_symbol(longint n);
    int sym;
    if (directed.size() > 0 && pair_eq[n]) begin
      q_of[n] = directed.pop_front();
      return;
    end
    if (quiet_line) begin
      q_of[n] = rand_range(-SlicerThreshold, SlicerThreshold);
      return;
    end
    sym = rand_range(-1, 1);
    q_of[n] =
        sat(longint'(level * sym + beta * sym_before + rand_range(-noise, noise)), SlicerWidth);
    sym_before = sym;
    if (wild || (!tame && rand_range(0, 49) == 0)) begin
      case (rand_range(
          0, 3
      ))
        0: q_of[n] = SlicerMax;
        1: q_of[n] = SlicerMin;
        default: q_of[n] = longint'(rand_range(int'(SlicerMin), int'(SlicerMax)));
      endcase
    end
  endfunction

  function automatic void push_symbol(longint n);
    int latency = front_latency != 0 ? front_latency : rand_range(3, 4);
    longint insert = cyc + latency;
    slicer_event_t e;
    if (insert < last_insert + InsertGap) insert = last_insert + InsertGap;
    last_insert = insert;
    e.cycle = insert + PassLatency;
    e.symbol = n;
    slicer_queue.push_back(e);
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
    measure = '0;
    slicer.valid = 1'b0;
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
      if (pause_next) slot_len += rand_range(8, 20);
      pause_next = 0;
      ctl.phase  = phase_next;
      ctl.role   = role_next;
      if (slot_plan.size() > 0) begin
        slot_plan_t plan = slot_plan.pop_front();
        slot_len = plan.len;
        gap = plan.gap;
        ctl.phase = plan.phase;
      end
      strobe0_pos = slot_len - 1 - gap;
      if (converge_next) begin
        ctl.phase = PhConverge;
        ctl.converge_start = 1'b1;
        first_slot = slot_index;
        below_run = 0;
        tracking = 0;
        track_from = -1;
        integ = 0;
        pacc = 0;
        q_before = 0;
        d_before = 0;
        converge_next = 0;
      end
      pair_eq[slot_index] = ctl.phase == PhConverge || ctl.phase == PhData;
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
      if (pair_eq[slot_index]) begin
        make_symbol(slot_index);
        loop_symbol(slot_index);
        integ_after[slot_index] = integ;
        pacc_after[slot_index]  = pacc;
        push_symbol(slot_index);
      end
    end

    // the judgment of a symbol comes with its mse a cycle after the slicer, and the line
    // carries noise in every other cycle
    mse_below = judge_due ? judge_value : rand_range(0, 1) == 1;
    judge_due = 0;

    // slicer output
    check(slicer_queue.size() == 0 || slicer_queue[0].cycle >= cyc, "stimulus out of order");
    if (slicer_queue.size() > 0 && slicer_queue[0].cycle == cyc) begin
      slicer_event_t e = slicer_queue.pop_front();
      slicer.valid = 1'b1;
      slicer.q = SlicerWidth'(q_of[e.symbol]);
      slicer.d = 2'(slice(q_of[e.symbol]));
      slicer.err = SlicerWidth'(q_of[e.symbol] - longint'(SlicerLevel) * slice(q_of[e.symbol]));
      age = GearAgeWidth'(e.symbol - first_slot + 1);
      judge_due = 1;
      judge_value = below_of.exists(e.symbol) ? below_of[e.symbol] : rand_range(0, 1) == 1;
      // the loop words hold the update of the symbol three cycles on
      if (role_of[e.symbol]) begin
        check_queue.push_back(e.symbol);
        check_cycle.push_back(cyc + 3);
      end
    end else if (measure_on && attempt_terms < MeasureTermsMax && rand_range(0, 4) == 0) begin
      longint term = rand_range(-2048, 2047);
      attempt_terms++;
      if (ctl.role) slave_terms++;
      measure.valid = 1'b1;
      measure.carry = rand_range(0, 1) == 1;
      measure.value = EqWidth'(term);
      measure_terms++;
    end
    if (check_queue.size() > 0 && check_cycle[0] == cyc) begin
      longint m = check_queue.pop_front();
      void'(check_cycle.pop_front());
      check(longint'(dut.integ_q) == integ_after[m] && longint'(dut.pacc_q) == pacc_after[m],
            $sformatf(
            "loop words after symbol %0d: %0d %0d, expected %0d %0d",
            m,
            dut.integ_q,
            dut.pacc_q,
            integ_after[m],
            pacc_after[m]
            ));
      check(dut.tracking == tracking_after[m], $sformatf(
            "symbol %0d: tracking %0b, expected %0b", m, dut.tracking, tracking_after[m]));
      state_checks++;
    end

    // firmware request
    manual = rand_range(0, 999) < manual_permille;
    manual_dir = rand_range(0, 1) == 1;
    cmd.step = manual;
    cmd.step_dir = manual_dir;
    if (manual) manual_steps++;

    // expected output in this cycle
    #1;
    if (!ctl.converge_start)
      check(measure_sign == 2'((measure_sum > 0) - (measure_sum < 0)), $sformatf(
            "measure sign %0d with a sum of %0d", measure_sign, measure_sum));
    if (ctl.converge_start) begin
      measure_sum   = 0;
      attempt_terms = 0;
    end else if (measure.valid) begin
      measure_sum += longint'(measure.value) + longint'(measure.carry);
    end
    expect_step = (due || loop_now) && slot_pos == StepCycle;
    expect_dir  = due ? due_dir : loop_now_dir;
    check(pi_step == expect_step, $sformatf(
          "slot %0d: step %0b, expected %0b (manual %0b, loop %0b)",
          slot_index,
          pi_step,
          expect_step,
          due,
          loop_now
          ));
    if (pi_step && expect_step) begin
      check(pi_dir == expect_dir, $sformatf("step direction %0b, expected %0b", pi_dir, expect_dir
            ));
      dir_now = expect_dir;
      issued++;
      if (loop_now && !due && loop_now_watched) watched_steps++;
    end else begin
      check(pi_dir == dir_now, "direction held between steps");
    end

    // schedule update at the end of this cycle
    if (slot_pos == StepCycle) begin
      if (loop_now && due) loop_lost++;
      if (loop_now && due && loop_now_watched) watched_lost++;
      if (loop_now && !due) loop_issued++;
      due = 0;
      loop_now = 0;
    end
    // The oldest loop step whose pair's strobe lies 18 or more cycles back takes this
    // slot, and the others that qualify are lost.
    if (start) begin
      int kept = 0;
      due = waiting && !manual;
      due_dir = waiting_dir;
      waiting = 0;
      // a loop step whose slot ended before its step cycle is lost
      if (loop_now) loop_lost++;
      if (loop_now && loop_now_watched) watched_lost++;
      loop_now = 0;
      loop_now_watched = 0;
      foreach (pending_strobe[i]) begin
        if (cyc - pending_strobe[i] >= TimingStepCycles) begin
          if (!loop_now) begin
            loop_now = 1;
            loop_now_dir = pending_dir[i];
            loop_now_watched = watch_from >= 0 && pending_strobe[i] >= watch_from;
          end else begin
            loop_lost++;
            if (watch_from >= 0 && pending_strobe[i] >= watch_from) watched_lost++;
          end
        end else begin
          pending_strobe[kept] = pending_strobe[i];
          pending_dir[kept] = pending_dir[i];
          kept++;
        end
      end
      while (pending_strobe.size() > kept) begin
        void'(pending_strobe.pop_back());
        void'(pending_dir.pop_back());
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

  task automatic run_slots(longint count);
    longint last = slot_index + count;
    while (slot_index < last) drive_cycle();
  endtask

  // a few LOAD slots, whose pairs have no equalizer input, then the first CONVERGE slot
  task automatic converge(bit role);
    phase_next = PhLoad;
    run_slots(3);
    role_next = role;
    converge_next = 1;
    phase_next = PhConverge;
    while (converge_next) drive_cycle();
  endtask

  // Slot m cut by an extra strobe: after the phase-1 strobe of pair m - 1 the strobes
  // come with the given gaps, two for slot m and two for slot m + 1. The attempt fails
  // with a BACKOFF of one slot at m + 1, and QUIET follows. The front end takes the given
  // latency for pairs m - 3 to m - 1, slot m - 2 lasts 10 cycles, slot m - 1 and slot
  // m + 2 as given. The steps due from m - 2, m - 1 and m go out as the step rule says,
  // and each is either issued or lost by the rule.
  task automatic cut_slot(int gaps[4], int latency, int before_len, int next_len);
    longint m;
    longint steps_before;
    slot_plan_t plan;
    front_latency = latency;
    while (!(slot_pos == slot_len - 1)) drive_cycle();
    m = slot_index + 3;
    watch_from = cyc + 1;
    steps_before = model_steps;
    $display(
        "hek_timing_tb: cut slot %0d with gaps %0d %0d %0d %0d, front end latency %0d, slots of %0d and %0d cycles around",
        m, gaps[0], gaps[1], gaps[2], gaps[3], latency, before_len, next_len);
    plan.phase = PhConverge;
    plan.len   = 10;
    plan.gap   = 5;
    slot_plan.push_back(plan);
    plan.len = before_len;
    slot_plan.push_back(plan);
    plan.len = gaps[0] + gaps[1];
    plan.gap = gaps[1];
    slot_plan.push_back(plan);
    plan.len   = gaps[2] + gaps[3];
    plan.gap   = gaps[3];
    plan.phase = PhBackoff;
    slot_plan.push_back(plan);
    plan.len   = next_len;
    plan.gap   = 5;
    plan.phase = PhQuiet;
    slot_plan.push_back(plan);
    run_slots(3);
    while (!(slot_pos == slot_len - 1)) drive_cycle();
    check(model_steps - steps_before == 3, $sformatf(
          "cut slot %0d: %0d loop steps due from pairs %0d to %0d",
          m,
          model_steps - steps_before,
          m - 2,
          m
          ));
    phase_next = PhQuiet;
    run_slots(5);
    check(pending_strobe.size() == 0, $sformatf("cut slot %0d: loop steps still wait", m));
    watch_from = -1;
    front_latency = 0;
    cut_runs++;
  endtask

  task automatic reset_mid_traffic();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    slicer.valid = 1'b0;
    measure = '0;
    slot.strobe = 1'b0;
    slot.slot_start = 1'b0;
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      cyc++;
      #1;
      check(!pi_step && !pi_dir, "outputs low in reset");
    end
    rst_n = 1'b1;
    // every unit restarts, so no symbol of the old pairs arrives and the phase is IDLE
    slicer_queue.delete();
    check_queue.delete();
    check_cycle.delete();
    pending_strobe.delete();
    pending_dir.delete();
    judge_due = 0;
    below_run = 0;
    tracking  = 0;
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
    attempt_terms = 0;
    last_insert = 0;
  endtask

  initial begin
    int seed;
    longint steps_before;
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
    slicer = '0;
    age = '0;
    measure = '0;
    slot = '0;
    slot_index = -1;
    slot_pos = 0;
    slot_len = 12;
    strobe0_pos = -1;
    first_slot = 0;
    track_from = -1;
    watch_from = -1;
    below_permille = 0;
    level = 8192;
    noise = 1500;
    beta = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // master mode: manual steps only, with symbols at the slicer and the main tap
    // measurement summed in the integrator
    manual_permille = 30;
    beta = 3000;
    converge(1'b0);
    measure_on = 1;
    run(600);
    measure_on = 0;
    phase_next = PhData;
    run(3000);
    manual_permille = 300;
    run(1000);

    // slave mode with the reset gains, late then early, tracking after 1,024 symbols, and
    // the measurement beside the running loop
    manual_permille = 5;
    below_permille  = 1000;
    converge(1'b1);
    measure_on = 1;
    run(8000);
    measure_on = 0;
    phase_next = PhData;
    beta = -3000;
    run(8000);

    // fast gains and a KP above KI, with pauses of the strobes and wild symbols
    cfg_next.ki_shift = 4'd6;
    cfg_next.kp_shift = 4'd9;
    beta = 2000;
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
      if (rand_range(0, 3) == 0) below_permille = rand_range(995, 1000);
    end
    wild = 0;
    cfg_next.timing_freeze = 1'b0;

    // the loop starts at m - m_c = 256. Symbols m_c to m_c + 254 have nonzero decisions,
    // which the loop must not see, and q[m_c + 255] is 0. With both gains 0 the symbols
    // from m_c + 256 on give, with q = -9000, 10000, 6000, 9000 and 6808:
    //   u = 0, -1000, -4000, 3000, -2192
    //   integ = 0, -1000, -5000, -2000, -4192
    //   pacc = 0, -2000, -11000, -10000, -16384, which is one step earlier and 0
    cfg_next.ki_shift = 4'd0;
    cfg_next.kp_shift = 4'd0;
    manual_permille = 0;
    converge(1'b1);
    directed.delete();
    for (int i = 0; i < TimingStartSymbols - 1; i++) begin
      directed.push_back(rand_range(0, 1) == 1 ? 9000 : -9000);
    end
    directed.push_back(0);
    directed.push_back(-9000);
    directed.push_back(10000);
    directed.push_back(6000);
    directed.push_back(9000);
    directed.push_back(6808);
    run_slots(TimingStartSymbols + 10);
    begin
      longint m;
      m = first_slot + TimingStartSymbols;
      check(
          integ_after[m-1] == 0 && pacc_after[m-1] == 0 && integ_after[m] == 0
            && pacc_after[m] == 0 && integ_after[m+1] == -1000 && pacc_after[m+1] == -2000
            && integ_after[m+2] == -5000 && pacc_after[m+2] == -11000
            && integ_after[m+3] == -2000 && pacc_after[m+3] == -10000
            && integ_after[m+4] == -4192 && pacc_after[m+4] == 0,
          $sformatf(
          "directed start of the loop: %0d %0d, %0d %0d, %0d %0d, %0d %0d, %0d %0d, %0d %0d",
          integ_after[m-1],
          pacc_after[m-1],
          integ_after[m],
          pacc_after[m],
          integ_after[m+1],
          pacc_after[m+1],
          integ_after[m+2],
          pacc_after[m+2],
          integ_after[m+3],
          pacc_after[m+3],
          integ_after[m+4],
          pacc_after[m+4]
          ));
    end
    directed.delete();

    // The loop acquires at KI_SHIFT until 1,024 judgments in a row are below GATE_THR.
    // With 1,023 below, one above and 1,024 below from m_c, symbol m_c + 2,048 is the
    // first at KI_SHIFT - KP_SHIFT.
    cfg_next.ki_shift = 4'd7;
    cfg_next.kp_shift = 4'd3;
    manual_permille = 0;
    below_permille = 0;
    converge(1'b1);
    for (int i = 0; i < 2 * TimingAcquireSymbols; i++)
    judged.push_back(i != TimingAcquireSymbols - 1);
    run_slots(2 * TimingAcquireSymbols + 50);
    check(track_from == first_slot + 2 * TimingAcquireSymbols, $sformatf(
          "tracking from symbol m_c + %0d, expected m_c + %0d",
          track_from - first_slot,
          2 * TimingAcquireSymbols
          ));
    below_permille = 1000;
    run_slots(200);

    // an integrator and a phase accumulator at their limits, both ways, from a fresh
    // start. A postcursor of 4000 moves integ by about 2,700 a symbol.
    cfg_next.ki_shift = 4'd0;
    cfg_next.kp_shift = 4'd0;
    manual_permille = 20;
    beta = 4000;
    noise = 0;
    tame = 1;
    converge(1'b1);
    run(12000);
    beta = -4000;
    run(24000);
    tame = 0;
    cfg_next.ki_shift = 4'd15;
    cfg_next.kp_shift = 4'd0;
    wild = 1;
    run(3000);
    wild = 0;
    noise = 1500;
    beta = 2000;

    // the loop holds outside CONVERGE and DATA, while the steps still due go out
    phase_next = PhIdle;
    run(500);

    // every decision 0 on a slave in CONVERGE: u is 0, so no loop step in 30,000 symbols
    cfg_next = CfgReset;
    cfg_next.kp_shift = 4'd0;
    cfg_next.ki_shift = 4'd11;
    manual_permille = 0;
    quiet_line = 1;
    converge(1'b1);
    steps_before = issued;
    run_slots(30_000);
    check(issued == steps_before, $sformatf("%0d steps with every decision 0", issued - steps_before
          ));
    quiet_line = 0;

    // a pair cut by an extra strobe: KP and KI of 0, so that a step falls due from
    // nearly every symbol. The extra strobe comes 2 cycles after a phase-0 strobe that
    // was 4 to 6 cycles after the phase-1 strobe before, or 2 cycles after a phase-1
    // strobe. The combinations leave out those where a decision comes only in slot m + 3
    // (a gap of 4 with a latency of 4, and after a phase-1 strobe a latency of 4 behind a
    // slot of 9 cycles), for which no step cycle is specified.
    cfg_next.kp_shift = 4'd0;
    cfg_next.ki_shift = 4'd0;
    beta = 3000;
    tame = 1;
    for (int latency = 3; latency <= 4; latency++) begin
      for (int before_len = 9; before_len <= 11; before_len += 2) begin
        for (int next_len = 9; next_len <= 11; next_len++) begin
          for (int first_gap = 4; first_gap <= 6; first_gap++) begin
            if (first_gap == 4 && latency == 4) continue;
            converge(1'b1);
            run_slots(TimingStartSymbols + 200);
            cut_slot('{first_gap, 2, 3, 5}, latency, before_len, next_len);
          end
          if (latency == 4 && before_len == 9) continue;
          converge(1'b1);
          run_slots(TimingStartSymbols + 200);
          cut_slot('{2, 3, 5, 5}, latency, before_len, next_len);
        end
      end
    end
    tame = 0;

    // reset alone in traffic, then a firmware request in the first cycle after it
    cfg_next = CfgReset;
    role_next = 1'b1;
    manual_permille = 5;
    converge(1'b1);
    phase_next = PhData;
    run(3000 + rand_range(0, 9));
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
    check(exact_steps >= 1, "steps from a pacc exactly on the threshold");
    check(tracked_symbols > 1000, "symbols at the tracking gain");
    check(measure_terms > 50 && slave_terms > 50, "main tap measurement terms in both roles");
    check(
        integ_high > 0 && integ_low > 0 && pacc_saturated > 0 && frozen_symbols > 0
          && early_symbols > 0 && nonzero_u > 1000,
        $sformatf(
        "integrator (%0d up, %0d down), accumulator (%0d), freeze (%0d), start (%0d, %0d) reached",
        integ_high,
        integ_low,
        pacc_saturated,
        frozen_symbols,
        early_symbols,
        nonzero_u
        ));
    check(cut_runs == 39 && watched_steps + watched_lost == 3 * cut_runs && watched_steps > 0,
          $sformatf(
          "%0d issued and %0d lost of %0d steps around cut slots",
          watched_steps,
          watched_lost,
          3 * cut_runs
          ));
    $display(
        "hek_timing_tb: %0d steps issued, %0d manual requests, %0d loop steps issued, %0d lost",
        issued, manual_steps, loop_issued, loop_lost);
    $display("hek_timing_tb: %0d integrator and %0d accumulator saturations, %0d frozen symbols",
             integ_high + integ_low, pacc_saturated, frozen_symbols);
    $display("hek_timing_tb: %0d loop word checks, %0d steps from a pacc on the threshold",
             state_checks, exact_steps);
    $display("hek_timing_tb: %0d steps around cut slots issued by the step rule, %0d lost by it",
             watched_steps, watched_lost);
    $display("hek_timing_tb: %0d symbols at the tracking gain", tracked_symbols);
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
