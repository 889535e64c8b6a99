// Unit testbench of hek_dfe
`timescale 1ns / 1ps

module hek_dfe_tb;
  import hek_pkg::*;

  localparam int NumTaps = 48;
  localparam int MaxSymbols = 1 << 18;
  localparam int WordMax = 32767;
  localparam int WordMin = -32768;
  localparam int RunningBound = 18;
  localparam int StoppedBound = 16;
  localparam int DrainCycles = 12;
  localparam int SlaveHold = 1024;
  localparam int MasterHold = 8192;
  localparam int MasterGearStart = 7168;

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
  hek_ffe_out_t ffe;
  logic [GearAgeWidth-1:0] ffe_age;
  hek_coef_req_t coef_req;
  hek_slicer_t slicer;
  hek_eq_status_t eq_status;
  logic [MseWidth-1:0] mse;
  logic pcs_valid;
  logic [1:0] pcs_symbol;
  hek_coef_rsp_t coef_rsp;

  hek_dfe dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .slot_i         (slot),
      .ctl_i          (ctl),
      .cfg_i          (cfg),
      .ffe_i          (ffe),
      .ffe_age_i      (ffe_age),
      .coef_req_i     (coef_req),
      .slicer_o       (slicer),
      .eq_status_o    (eq_status),
      .mse_o          (mse),
      .pcs_rx_valid_o (pcs_valid),
      .pcs_rx_symbol_o(pcs_symbol),
      .coef_rsp_o     (coef_rsp)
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

  // Reference model, written from the equalizer formulas of the specification

  typedef struct {
    bit freeze;
    hek_gears_t gears;
  } update_cfg_t;

  typedef struct {
    int q;
    int d;
    int err;
    bit good;
    bit loss;
    bit window_end;
    int mse;
  } symbol_t;

  class dfe_model;
    int b[1:NumTaps];
    int d_of[MaxSymbols];
    int err_of[MaxSymbols];
    update_cfg_t cfg_of[MaxSymbols];
    int age;  // symbols since the start
    int mse;
    int act_count;
    bit act_active;
    longint saturations;
    longint q_saturations;
    bit slave;
    // the symbol whose pass moves a slave's FFE main tap, -1 for none
    int reload_at;
    longint zeroed;
    longint held;
    // symbols that only the hold kept from being good, by role, and hold ends where the
    // last symbol of the hold and the first after it both had a low MSE and activity
    longint good_but_held[2];
    longint hold_edges[2];
    bit last_held_low;
    // after a reload: symbols that only its hold kept from being good, hold ends at
    // m_c + 5120 with good symbols on both sides, and good symbols at m_c + 4094
    longint good_but_reload_held;
    longint reload_hold_edges;
    longint good_before_reload;

    static function int sat(longint value, int bits);
      longint high = (longint'(1) << (bits - 1)) - 1;
      longint low = -(longint'(1) << (bits - 1));
      if (value > high) return int'(high);
      if (value < low) return int'(low);
      return int'(value);
    endfunction

    static function int sgn(int value);
      return (value > 0) ? 1 : ((value < 0) ? -1 : 0);
    endfunction

    static function int decide(int q);
      return (q > 4096) ? 1 : ((q < -4096) ? -1 : 0);
    endfunction

    static function int gear_step(hek_gears_t gears, int symbol_age);
      int end0 = 1 << gears.g0.dur;
      int end1 = end0 + (1 << gears.g1.dur);
      int shift;
      if (symbol_age < end0) shift = gears.g0.shift;
      else if (symbol_age < end1) shift = gears.g1.shift;
      else shift = gears.g2.shift;
      return 256 >>> shift;
    endfunction

    function int hist(int index);
      return (index < 0) ? 0 : d_of[index];
    endfunction

    function void start(bit role);
      slave = role;
      reload_at = -1;
      for (int i = 1; i <= NumTaps; i++) b[i] = 0;
      age = 0;
      mse = (1 << 20) - 1;
      act_count = 0;
      act_active = 0;
      last_held_low = 0;
    endfunction

    // end of the hold for the good-symbol rule, which after a reload is m_c + 5120 for the
    // symbols from its own on
    function int hold_symbols(int symbol);
      if (!slave) return MasterHold;
      return reload_at >= 0 && symbol >= reload_at ? reload_at + 1 + SlaveHold : SlaveHold;
    endfunction

    // a reloaded slave holds its updates and counts its gears from m_c + 4096, from the
    // update of the pass after the reload on
    function int gear_start(int k);
      if (!slave) return MasterGearStart;
      return reload_at >= 0 && k >= reload_at - 1 ? reload_at + 1 : 0;
    endfunction

    // the update driven by err[k], with the configuration in force for it
    function void apply_update(ref int taps[1:NumTaps], input int k);
      int step;
      // the errors of the hold make no update
      if (k < 0 || cfg_of[k+1].freeze || k < (slave ? gear_start(k) + SlaveHold : MasterHold))
        return;
      // the master's gears count from m_c + 7168
      step = gear_step(cfg_of[k+1].gears, k - gear_start(k));
      for (int i = 1; i <= NumTaps; i++) begin
        int next = sat(longint'(taps[i]) + sgn(err_of[k]) * hist(k - i) * step, 16);
        if (next != taps[i] + sgn(err_of[k]) * hist(k - i) * step) saturations++;
        taps[i] = next;
      end
    endfunction

    function longint feedback();
      longint sum = 0;
      for (int i = 1; i <= NumTaps; i++) sum += longint'(b[i]) * hist(age - i);
      return sum;
    endfunction

    function symbol_t symbol(int z, update_cfg_t ucfg, int act_min, int data_thr, int loss_thr);
      symbol_t s;
      longint full;
      int e;
      bit window_end;
      // the taps are zero for the symbol after the reload
      if (age == reload_at + 1) begin
        for (int i = 1; i <= NumTaps; i++) begin
          if (b[i] != 0) zeroed++;
          b[i] = 0;
        end
      end
      full = 16 * longint'(z) - feedback();
      s.q  = sat(full, 20);
      if (s.q != full) q_saturations++;
      s.d = decide(s.q);
      s.err = sat(longint'(s.q) - 8192 * s.d, 20);
      d_of[age] = s.d;
      err_of[age] = s.err;
      cfg_of[age] = ucfg;
      e = sat(s.err >>> 4, 11);
      mse = mse + ((e * e - mse) >>> 6);
      if (mse < 0) mse = 0;
      if (mse > (1 << 20) - 1) mse = (1 << 20) - 1;
      act_count += (s.d != 0);
      window_end = (age % 256) == 255;
      if (window_end) begin
        act_active = act_count >= act_min;
        act_count  = 0;
      end
      s.mse  = mse;
      s.good = (mse < data_thr) && act_active && age >= hold_symbols(age);
      if ((mse < data_thr) && act_active) begin
        if (age < hold_symbols(age)) good_but_held[slave]++;
        if (age == hold_symbols(age) && last_held_low) hold_edges[slave]++;
        if (age < hold_symbols(age) && age >= SlaveHold && slave && reload_at >= 0)
          good_but_reload_held++;
        if (age == hold_symbols(age) && last_held_low && reload_at >= 0) reload_hold_edges++;
        if (age == reload_at - 1 && s.good) good_before_reload++;
      end
      last_held_low = (mse < data_thr) && act_active && age == hold_symbols(age) - 1;
      s.loss = (mse > loss_thr) || (window_end && !act_active);
      s.window_end = window_end;
      if (slave && age >= 2 && age - 2 < SlaveHold && err_of[age-2] != 0) held++;
      apply_update(b, age - 2);
      age++;
      return s;
    endfunction

    // tap value after the update of the newest error, as held once its pass is over
    function int settled_tap(int index);
      int taps[1:NumTaps];
      taps = b;
      if (age == reload_at + 1) taps = '{default: 0};
      apply_update(taps, age - 2);
      return taps[index];
    endfunction
  endclass

  dfe_model model = new;

  // Expectations by cycle

  typedef struct {
    longint cycle;
    symbol_t s;
    bit data;
  } expect_t;

  expect_t slicer_expect[$];
  expect_t status_expect[$];

  // Decisions by slot. Symbol m since the start is due in the start's slot + m + 2. A slot
  // start is scheduled a few cycles before each symbol, or now and then just after it, as
  // when a missing strobe stretches a slot, and the decision then waits for that slot.
  typedef struct {
    longint cycle;
    int d;
  } decision_t;

  longint slot_starts[$];
  decision_t pcs_expect[$];
  bit decision_waiting;
  int waiting_d;
  longint late_slots;
  longint late_delivered;
  int last_pcs_symbol;

  // Stimulus state

  hek_cfg_t cfg_next;
  hek_phase_e phase_next;
  logic role_next;
  int next_symbol_cycle;
  bit stream_on;
  bit data_pairs;
  int z_mode;  // 0 PAM3 with noise, 1 any value, 2 push taps, 3 alternating decisions
  int tap_sign[1:NumTaps];
  longint last_symbol_cycle;
  longint symbols_sent;
  longint pcs_seen;

  // readback
  bit req_open;
  int req_index;
  int req_budget;
  longint req_cycle;
  longint readbacks;
  bit read_during_pass;
  bit read_recent;

  task automatic drive_idle();
    ctl.converge_start = 1'b0;
    ffe = '0;
    // as in the FFE, the reload flag stays up from the symbol of the reload on
    ffe.reloaded = model.reload_at >= 0 && model.age > model.reload_at;
    coef_req = '0;
    slot = '0;
  endtask

  function automatic int pick_z(int position);
    longint p = model.feedback();
    int target;
    case (z_mode)
      0: target = 8192 * rand_range(-1, 1) + rand_range(-3000, 3000);
      1: return rand_range(-8192, 8191);
      2: begin
        // a nonzero decision every 49 symbols, and errors that push every tap one way
        if (position % 49 == 0) target = 9000;
        else target = 2000 * tap_sign[position%49];
      end
      default: target = (position % 2 == 0) ? 9000 : -9000;
    endcase
    return dfe_model::sat((p + target + 8) >>> 4, 14);
  endfunction

  task automatic send_symbol(int position);
    int z = pick_z(position);
    update_cfg_t ucfg;
    expect_t x;
    ucfg.freeze = cfg.dfe_freeze;
    ucfg.gears = cfg.dfe_gears;
    ffe.valid = 1'b1;
    ffe.data = data_pairs;
    ffe.value = 14'(z);
    ffe.reloaded = model.reload_at >= 0 && model.age >= model.reload_at;
    ffe.restart = model.age == model.reload_at;
    // the FFE has finished the pass of this symbol and counts it
    ffe_age = GearAgeWidth'(model.age + 1);
    x.cycle = cyc + 1;
    x.s = model.symbol(z, ucfg, int'(cfg.act_min), int'(cfg.data_thr), int'(cfg.loss_thr));
    x.data = data_pairs;
    slicer_expect.push_back(x);
    if (slot_starts.size() > 0 && slot_starts[0] > cyc) begin
      decision_waiting = data_pairs;
      waiting_d = x.s.d;
    end else if (data_pairs && ctl.phase == PhData) begin
      decision_t due;
      due.cycle = cyc + 1;
      due.d = x.s.d;
      pcs_expect.push_back(due);
    end
    x.cycle = cyc + 2;
    status_expect.push_back(x);
    last_symbol_cycle = cyc;
    symbols_sent++;
  endtask

  // Output checks, once per cycle after the inputs settle

  task automatic check_outputs();
    expect_t x;
    bit slicer_due = slicer_expect.size() > 0 && slicer_expect[0].cycle == cyc;
    bit status_due = status_expect.size() > 0 && status_expect[0].cycle == cyc;

    check(slicer.valid == slicer_due, $sformatf(
          "slicer valid %0b, expected %0b", slicer.valid, slicer_due));
    begin
      bit pcs_due = pcs_expect.size() > 0 && pcs_expect[0].cycle == cyc;
      check(pcs_valid == pcs_due, $sformatf("pcs valid %0b, expected %0b", pcs_valid, pcs_due));
      if (pcs_due) begin
        decision_t due = pcs_expect.pop_front();
        check($signed(pcs_symbol) == 2'(due.d), $sformatf(
              "pcs symbol %0d, expected %0d", $signed(pcs_symbol), due.d));
        last_pcs_symbol = due.d;
        pcs_seen++;
      end else begin
        check($signed(pcs_symbol) == 2'(last_pcs_symbol), "pcs symbol held between pulses");
      end
    end
    if (slicer_due) begin
      x = slicer_expect.pop_front();
      check(
          slicer.q == x.s.q && slicer.d == x.s.d && slicer.err == x.s.err && slicer.data == x.data,
          $sformatf(
          "slicer q %0d d %0d err %0d, expected %0d %0d %0d",
          slicer.q,
          slicer.d,
          slicer.err,
          x.s.q,
          x.s.d,
          x.s.err
          ));
    end

    check(eq_status.valid == status_due, "status valid");
    if (status_due) begin
      x = status_expect.pop_front();
      check(
          eq_status.good == x.s.good && eq_status.loss == x.s.loss && eq_status.data == x.data &&
            eq_status.window_end == x.s.window_end &&
            int'(mse) == x.s.mse,
          $sformatf(
          "status good %0b loss %0b window end %0b mse %0d, expected %0b %0b %0b %0d",
          eq_status.good,
          eq_status.loss,
          eq_status.window_end,
          mse,
          x.s.good,
          x.s.loss,
          x.s.window_end,
          x.s.mse
          ));
    end

    // readback
    if (coef_rsp.valid) begin
      int expected;
      check(req_open, "readback answer without a request");
      if (req_open) begin
        expected = (cyc - last_symbol_cycle <= 8 && symbols_sent > 0 && model.age > 0) ?
            model.b[req_index+1] : model.settled_tap(req_index + 1);
        check(int'(coef_rsp.data) == expected, $sformatf(
              "readback of b[%0d] gave %0d, expected %0d", req_index + 1, coef_rsp.data, expected));
        if (cyc - last_symbol_cycle <= 8) read_during_pass = 1;
        readbacks++;
      end
      req_open = 0;
    end else if (req_open) begin
      bit stalled = (ctl.phase == PhConverge || ctl.phase == PhData) &&
          (cyc - last_symbol_cycle > DrainCycles);
      if (!stalled) req_budget++;
      check(req_budget <= (read_recent ? RunningBound : StoppedBound), $sformatf(
            "readback of b[%0d] not answered in time", req_index + 1));
      if (req_budget > RunningBound) req_open = 0;
    end
  endtask

  task automatic request_readback(int index, hek_bank_e bank);
    coef_req.start = 1'b1;
    coef_req.bank = bank;
    coef_req.index = 8'(index);
    req_open = (bank == BankDfe) && (index < NumTaps);
    req_index = index;
    req_budget = 0;
    req_cycle = cyc;
    read_recent = stream_on || (cyc - last_symbol_cycle <= DrainCycles);
  endtask

  task automatic schedule_slot(longint symbol_cycle);
    if (rand_range(0, 99) < 6) begin
      slot_starts.push_back(symbol_cycle + rand_range(1, 3));
      late_slots++;
    end else begin
      slot_starts.push_back(symbol_cycle - rand_range(0, 3));
    end
  endtask

  // One cycle: drive at the falling edge, check, then let the rising edge sample

  task automatic step_cycle(bit allow_symbol, int position);
    bit sending;
    @(negedge clk);
    cyc++;
    drive_idle();
    ctl.phase = phase_next;
    if (slot_starts.size() > 0 && slot_starts[0] == cyc) begin
      void'(slot_starts.pop_front());
      slot.slot_start = 1'b1;
      if (decision_waiting && ctl.phase == PhData) begin
        decision_t due;
        due.cycle = cyc + 1;
        due.d = waiting_d;
        pcs_expect.push_back(due);
        late_delivered++;
      end
      decision_waiting = 0;
    end
    sending = allow_symbol && stream_on && cyc >= next_symbol_cycle;
    // configuration moves only with a symbol or between passes, so every pass sees one value
    if (sending || cyc - last_symbol_cycle > 9) cfg = cfg_next;
    if (sending) begin
      send_symbol(position);
      next_symbol_cycle = int'(cyc) + rand_range(9, 11);
      schedule_slot(next_symbol_cycle);
    end
    if ((!req_open && rand_range(0, 99) < 4) || rand_range(0, 999) < 5) begin
      int pick = rand_range(0, 99);
      if (pick < 90) request_readback(rand_range(0, NumTaps - 1), BankDfe);
      else if (pick < 95) request_readback(rand_range(NumTaps, 255), BankDfe);
      else request_readback(rand_range(0, 15), BankFfe);
    end
    #1;
    check_outputs();
  endtask

  task automatic converge_start();
    @(negedge clk);
    cyc++;
    drive_idle();
    cfg = cfg_next;
    phase_next = PhConverge;
    ctl.phase = PhConverge;
    ctl.converge_start = 1'b1;
    ctl.role = role_next;
    model.start(role_next);
    ffe_age = '0;
    slot.slot_start = 1'b1;
    slot_starts.delete();
    decision_waiting = 0;
    #1;
    check_outputs();
    next_symbol_cycle = int'(cyc) + rand_range(12, 30);
    slot_starts.push_back(cyc + rand_range(2, 8));
    schedule_slot(next_symbol_cycle);
    stream_on = 1;
  endtask

  task automatic run_symbols(int count);
    int position = 0;
    longint target = symbols_sent + count;
    while (symbols_sent < target) begin
      longint sent_before = symbols_sent;
      step_cycle(1, position);
      if (symbols_sent != sent_before) position++;
    end
  endtask

  task automatic stop_stream(hek_phase_e phase, int cycles);
    stream_on = 0;
    for (int i = 0; i < 3; i++) step_cycle(0, 0);
    phase_next = phase;
    for (int i = 0; i < cycles; i++) step_cycle(0, 0);
  endtask

  // A reset in the middle of traffic, then a readback in the first cycle after it

  task automatic reset_mid_traffic();
    int hold = rand_range(1, 5);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    slicer_expect.delete();
    status_expect.delete();
    pcs_expect.delete();
    slot_starts.delete();
    decision_waiting = 0;
    last_pcs_symbol = 0;
    req_open = 0;
    stream_on = 0;
    drive_idle();
    phase_next = PhIdle;
    ctl.phase  = PhIdle;
    for (int i = 0; i < hold; i++) begin
      @(negedge clk);
      cyc++;
      #1;
      check(
          !slicer.valid && !eq_status.valid && !pcs_valid && pcs_symbol == 2'b00 && !coef_rsp.valid,
          "outputs low in reset");
      check(mse == MseWidth'((1 << 20) - 1), "mse reset value");
    end
    @(negedge clk);
    cyc++;
    rst_n = 1'b1;
    drive_idle();
    model.start(ctl.role);
    ffe_age = '0;
    last_symbol_cycle = -100;
    // a readback in the first cycle after reset sees the taps zeroed by the clear pass
    request_readback(rand_range(0, NumTaps - 1), BankDfe);
    #1;
    check_outputs();
    while (req_open) step_cycle(0, 0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    $display("hek_dfe_tb: seed %0d", seed);

    cfg_next = CfgReset;
    cfg_next.dfe_gears = '{g2: 8'h03, g1: 8'h71, g0: 8'h60};
    cfg_next.act_min = 8'd150;
    cfg_next.data_thr = 16'd30000;
    cfg_next.loss_thr = 16'd60000;
    cfg = cfg_next;
    ctl = '0;
    ctl.phase = PhIdle;
    phase_next = PhIdle;
    drive_idle();
    role_next = 1'b0;
    model.start(1'b0);
    ffe_age = '0;
    last_symbol_cycle = -100;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // readback before the first start returns the cleared taps
    for (int i = 0; i < 40; i++) step_cycle(0, 0);

    // random PAM3-like traffic with gear changes, CONVERGE past the master's hold, then DATA
    // (gear 0 to m_c + 9215 and gear 1 to m_c + 9727 in master mode)
    cfg_next.dfe_gears = '{g2: 8'h03, g1: 8'h91, g0: 8'hB0};
    converge_start();
    z_mode = 0;
    data_pairs = 0;
    run_symbols(MasterHold + 600);
    phase_next = PhData;
    run_symbols(3);
    data_pairs = 1;
    run_symbols(800);

    // arbitrary inputs, freeze toggled, thresholds moved
    z_mode = 1;
    cfg_next.dfe_freeze = 1'b1;
    run_symbols(300);
    cfg_next.dfe_freeze = 1'b0;
    cfg_next.act_min = 8'd0;
    cfg_next.dfe_gears.g2 = 8'h00;
    run_symbols(700);

    // link loss: phase leaves DATA while the last pairs drain
    phase_next = PhIdle;
    run_symbols(2);
    stop_stream(PhIdle, 60);

    // a second start in slave mode, saturating taps and then the slicer, with thresholds
    // that let the hold alone decide the good flag
    cfg_next = CfgReset;
    cfg_next.dfe_gears = '{g2: 8'h00, g1: 8'h00, g0: 8'hF0};
    cfg_next.act_min = 8'd0;
    cfg_next.data_thr = 16'hFFFF;
    role_next = 1'b1;
    converge_start();
    data_pairs = 0;
    for (int i = 1; i <= NumTaps; i++) tap_sign[i] = (i % 2 == 1) ? 1 : -1;
    for (int i = 1; i <= NumTaps; i += 7) tap_sign[i] = -tap_sign[i];
    z_mode = 2;
    run_symbols(49 * 140);
    z_mode = 3;
    run_symbols(200);
    cfg_next.dfe_freeze = 1'b1;
    run_symbols(300);
    cfg_next.dfe_freeze = 1'b0;
    z_mode = 0;
    run_symbols(600);

    // a slave whose FFE reloads with the pass of symbol m_c + 4095, its taps pushed away
    // from zero before
    stop_stream(PhIdle, 30);
    converge_start();
    model.reload_at = 4095;
    z_mode = 2;
    run_symbols(4300);
    z_mode = 0;
    run_symbols(1300);

    role_next = 1'b0;

    // strobes stop in CONVERGE, then the phase machine gives up
    stop_stream(PhConverge, 40);
    phase_next = PhFail;
    for (int i = 0; i < 40; i++) step_cycle(0, 0);

    // reset alone, in traffic
    cfg_next = CfgReset;
    converge_start();
    z_mode = 0;
    run_symbols(300);
    reset_mid_traffic();
    for (int round = 0; round < 3; round++) begin
      cfg_next.dfe_gears.g0 = 8'(rand_range(0, 255));
      cfg_next.dfe_gears.g1 = 8'(rand_range(0, 255));
      cfg_next.dfe_gears.g2 = 8'(rand_range(0, 8));
      cfg_next.act_min = 8'(rand_range(0, 255));
      cfg_next.data_thr = 16'(rand_range(0, 65535));
      cfg_next.loss_thr = 16'(rand_range(0, 65535));
      role_next = round == 2;
      converge_start();
      z_mode = rand_range(0, 1);
      data_pairs = 1;
      phase_next = PhData;
      run_symbols(rand_range(200, 900));
      if (round == 1) reset_mid_traffic();
      else stop_stream(PhIdle, 30);
    end

    for (int i = 0; i < 30; i++) step_cycle(0, 0);
    check(slicer_expect.size() == 0 && status_expect.size() == 0 && pcs_expect.size() == 0,
          "every symbol answered");
    check(late_delivered > 10, "decisions held for a late slot start");
    check(readbacks > 100 && read_during_pass, "readbacks seen");
    check(model.saturations > 0 && model.q_saturations > 0, "saturation reached in the model");
    check(pcs_seen > 1000, "decisions delivered");
    check(model.held > 1000, "errors held in slave mode");
    check(model.zeroed > 10, "taps zeroed by a slave's reload");
    check(model.good_but_held[0] > 0 && model.good_but_held[1] > 0,
          "symbols kept from being good by the hold in both modes");
    check(model.hold_edges[0] > 0 && model.hold_edges[1] > 0,
          "good symbols starting exactly at the hold end in both modes");
    check(
        model.good_but_reload_held > 1000 && model.reload_hold_edges > 0
          && model.good_before_reload > 0,
        "good symbols up to m_c + 4094 and from m_c + 5120 after a reload, none between");
    $display("hek_dfe_tb: %0d master and %0d slave symbols kept from being good by the hold",
             model.good_but_held[0], model.good_but_held[1]);
    $display("hek_dfe_tb: %0d master and %0d slave hold ends with good symbols on both sides",
             model.hold_edges[0], model.hold_edges[1]);
    $display("hek_dfe_tb: %0d symbols kept from being good by the reload's hold, %0d hold ends",
             model.good_but_reload_held, model.reload_hold_edges);
    $display(
        "hek_dfe_tb: %0d symbols, %0d decisions (%0d after a late slot start), %0d readbacks, %0d tap and %0d slicer saturations",
        symbols_sent, pcs_seen, late_delivered, readbacks, model.saturations, model.q_saturations);
    if (errors == 0) $display("PASS hek_dfe_tb (%0d checks)", checks);
    else $fatal(1, "FAIL hek_dfe_tb: %0d errors", errors);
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
