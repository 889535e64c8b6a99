// Unit testbench of hek_timing
`timescale 1ns / 1ps

module hek_timing_tb;
  import hek_pkg::*;

  localparam int StepCycle = 2;
  localparam longint StepPhase = longint'(1) << 22;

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
  logic pi_step;
  logic pi_dir;

  hek_timing dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .slot_i   (slot),
      .ctl_i    (ctl),
      .cfg_i    (cfg),
      .cmd_i    (cmd),
      .slicer_i (slicer),
      .pi_step_o(pi_step),
      .pi_dir_o (pi_dir)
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

  // Loop model, from the second-order loop formulas

  class loop_model;
    longint integ;
    longint pacc;
    int q_prev;
    int d_prev;
    longint steps;
    longint integ_high;
    longint integ_low;

    static function longint sat(longint value, int bits);
      longint high = (longint'(1) << (bits - 1)) - 1;
      longint low = -(longint'(1) << (bits - 1));
      if (value > high) return high;
      if (value < low) return low;
      return value;
    endfunction

    function void start();
      integ  = 0;
      pacc   = 0;
      q_prev = 0;
      d_prev = 0;
    endfunction

    // returns +1 for a step later, -1 for a step earlier, 0 for none
    function int symbol(int q, int d, bit active, int kp, int ki);
      longint u = longint'(d_prev) * q - longint'(d) * q_prev;
      int result = 0;
      q_prev = q;
      d_prev = d;
      if (!active) return 0;
      if (integ + (u >>> ki) > sat(integ + (u >>> ki), 24)) integ_high++;
      if (integ + (u >>> ki) < sat(integ + (u >>> ki), 24)) integ_low++;
      integ = sat(integ + (u >>> ki), 24);
      pacc  = sat(pacc + (u >>> kp) + integ, 24);
      if (pacc >= StepPhase) begin
        pacc -= StepPhase;
        result = 1;
      end else if (pacc < -StepPhase) begin
        pacc += StepPhase;
        result = -1;
      end
      if (result != 0) steps++;
      return result;
    endfunction
  endclass

  loop_model model = new;

  // Step schedule, from the request rules: a request waits for the next slot and goes
  // out in its cycle 2; firmware replaces anything pending; a loop request is dropped
  // when one is already waiting.

  bit waiting;
  bit waiting_dir;
  bit due;
  bit due_dir;
  bit issued_in_slot;
  longint manual_steps;
  longint loop_requests;
  longint issued;

  // stimulus
  int slot_len;
  int slot_pos;
  int symbol_pos;
  bit strobes_on;
  int manual_permille;
  int q_bias;  // postcursor seen by the detector
  int symbol_prev;
  hek_phase_e phase_next;
  hek_cfg_t cfg_next;
  logic role_next;

  task automatic drive_cycle();
    int direction = 0;
    bit manual;
    bit manual_dir;
    bit start;
    @(negedge clk);
    cyc++;
    cmd = '0;
    slicer = '0;
    ctl.converge_start = 1'b0;
    ctl.phase = phase_next;
    ctl.role = role_next;
    cfg = cfg_next;

    // slot timing
    start = 1'b0;
    if (strobes_on) begin
      if (slot_pos >= slot_len - 1) begin
        slot_pos = 0;
        slot_len = rand_range(9, 11);
        symbol_pos = rand_range(0, slot_len - 1);
        start = 1'b1;
      end else begin
        slot_pos++;
      end
    end else if (slot_pos < 15) begin
      slot_pos++;
    end
    slot.slot_start = start;
    slot.slot_cycle = 4'(slot_pos);
    slot.strobe = 1'b0;
    slot.phase = 1'b0;

    // symbol from the slicer, once per slot
    if (strobes_on && slot_pos == symbol_pos) begin
      int symbol = rand_range(-1, 1);
      int q = 200000 * symbol + q_bias * symbol_prev + rand_range(-30000, 30000);
      symbol_prev = symbol;
      if (rand_range(0, 9) == 0) q = rand_range(-524288, 524287);
      q = int'(loop_model::sat(q, SlicerWidth));
      slicer.valid = 1'b1;
      slicer.q = 20'(q);
      slicer.d = (q > 4096) ? 2'sd1 : ((q < -4096) ? -2'sd1 : 2'sd0);
      slicer.err = '0;
      direction = model.symbol(
          q,
          int'(slicer.d),
          ctl.role && !cfg.timing_freeze && (ctl.phase == PhConverge || ctl.phase == PhData),
          int'(cfg.kp_shift),
          int'(cfg.ki_shift)
      );
      if (direction != 0) loop_requests++;
    end

    // firmware request
    manual = rand_range(0, 999) < manual_permille;
    manual_dir = rand_range(0, 1) == 1;
    cmd.step = manual;
    cmd.step_dir = manual_dir;
    if (manual) manual_steps++;

    // expected output in this cycle
    #1;
    check(pi_step == (due && slot_pos == StepCycle), $sformatf(
          "step %0b, expected %0b", pi_step, due && slot_pos == StepCycle));
    if (pi_step) begin
      check(pi_dir == due_dir, "step direction");
      check(!issued_in_slot, "two steps in one slot");
      issued_in_slot = 1;
      issued++;
    end

    // schedule update at the end of this cycle
    if (pi_step) due = 0;
    if (start) begin
      issued_in_slot = 0;
      due = waiting && !manual;
      due_dir = waiting_dir;
      waiting = 0;
    end
    if (manual) begin
      due = 0;
      waiting = 1;
      waiting_dir = manual_dir;
    end else if (direction != 0 && !waiting) begin
      waiting = 1;
      waiting_dir = (direction < 0);
    end
  endtask

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) drive_cycle();
  endtask

  task automatic converge_start();
    phase_next = PhConverge;
    @(negedge clk);
    cyc++;
    ctl.phase = PhConverge;
    ctl.role = role_next;
    cfg = cfg_next;
    ctl.converge_start = 1'b1;
    cmd = '0;
    slicer = '0;
    model.start();
    if (slot_pos < 15) slot_pos++;
    slot.slot_start = 1'b0;
    slot.slot_cycle = 4'(slot_pos);
    #1;
    check(!pi_step || (due && slot_pos == StepCycle), "step at the start");
    if (pi_step) begin
      issued_in_slot = 1;
      due = 0;
    end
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
    waiting = 0;
    due = 0;
    model.start();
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
    role_next = 1'b0;
    phase_next = PhIdle;
    cmd = '0;
    slicer = '0;
    slot = '0;
    slot_pos = 15;
    slot_len = 10;
    strobes_on = 0;
    model.start();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // master mode: manual steps only, requests now and then and in bursts
    strobes_on = 1;
    manual_permille = 30;
    run(3000);
    manual_permille = 300;
    run(1000);

    // slave mode from CONVERGE on, with a bias that keeps the loop stepping
    role_next = 1'b1;
    manual_permille = 5;
    q_bias = 150000;
    converge_start();
    cfg_next.kp_shift = 4'd2;
    cfg_next.ki_shift = 4'd10;
    run(6000);
    phase_next = PhData;
    q_bias = -150000;
    run(6000);

    // an integrator at its limit
    cfg_next.ki_shift = 4'd0;
    cfg_next.kp_shift = 4'd0;
    q_bias = 250000;
    run(3000);
    q_bias = -250000;
    run(3000);

    // frozen, then strobes stop, then back
    cfg_next.timing_freeze = 1'b1;
    run(2000);
    cfg_next.timing_freeze = 1'b0;
    strobes_on = 0;
    manual_permille = 50;
    run(200);
    strobes_on = 1;
    run(1000);

    // reset alone in traffic, then the reset-value gains in slave mode
    reset_mid_traffic();
    // a firmware request in the first cycle after reset
    manual_permille = 1000;
    drive_cycle();
    manual_permille = 5;
    cfg_next = CfgReset;
    role_next = 1'b1;
    q_bias = 200000;
    converge_start();
    phase_next = PhData;
    run(20000);

    // the loop stops outside CONVERGE and DATA, and in master mode
    phase_next = PhIdle;
    run(2000);
    role_next  = 1'b0;
    phase_next = PhData;
    run(2000);

    check(issued > 100 && manual_steps > 100 && model.steps > 100, "steps of both kinds seen");
    check(model.integ_high > 0 && model.integ_low > 0, "integrator saturation reached both ways");
    $display("hek_timing_tb: %0d steps issued, %0d manual requests, %0d loop requests", issued,
             manual_steps, loop_requests);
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
