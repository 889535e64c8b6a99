// Unit testbench of hek_ffe against a symbol-level reference written from the specification
`timescale 1ns / 1ps

module hek_ffe_tb;
  import hek_pkg::*;

  localparam int unsigned MaxSymbols = 16384;
  localparam int unsigned RunningBound = 2 * (PairGapMax + 1);
  localparam int unsigned StoppedBound = 20;
  localparam int SlaveHold = 1024;
  localparam int MasterHold = 8192;
  localparam int MasterGearStart = 7168;
  localparam int MeasureFirst = 7936;
  localparam int MeasurePairs = 256;
  localparam int MeasureEnd = MeasureFirst + MeasurePairs;
  localparam int SlaveReload = 4096;
  localparam longint ReloadMse = 16384;
  localparam longint MseMax = (longint'(1) <<< MseWidth) - 1;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  hek_ctl_t ctl;
  hek_cfg_t cfg;
  hek_rsample_t eq;
  hek_slicer_t slicer;
  logic [MseWidth-1:0] mse;
  hek_coef_req_t coef_req;
  hek_ffe_out_t ffe_out;
  hek_measure_t measure;
  logic [GearAgeWidth-1:0] age;
  hek_sym_t measure_sign;
  hek_coef_rsp_t coef_rsp;

  hek_ffe u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .ctl_i         (ctl),
      .cfg_i         (cfg),
      .eq_i          (eq),
      .slicer_i      (slicer),
      .mse_i         (mse),
      .coef_req_i    (coef_req),
      .ffe_o         (ffe_out),
      .measure_o     (measure),
      .age_o         (age),
      .measure_sign_i(measure_sign),
      .mul_req_i     ('0),
      .mul_sum_o     (),
      .coef_rsp_o    (coef_rsp)
  );

  always #5 clk = ~clk;

  // reference state
  longint taps[NumFfeTaps];
  longint r_hist[MaxSymbols][2];
  longint err_hist[MaxSymbols];
  bit data_hist[MaxSymbols];
  bit freeze_hist[MaxSymbols];
  hek_gears_t gears_hist[MaxSymbols];
  int symbols_driven;
  int symbols_seen;
  int errors = 0;
  int checked_z = 0;
  int checked_reads = 0;
  int saturated_high = 0;
  int saturated_low = 0;
  int saturated_z = 0;
  int updates = 0;
  bit monitor_on = 1'b0;
  bit err_mode_const = 1'b0;
  bit slave_run = 1'b0;
  int held_updates = 0;
  int updates_after_hold = 0;
  int master_gear_updates[3] = '{0, 0, 0};
  longint cycle = 0;
  longint insert_cycle = 0;
  int run_main_tap;
  int precursor_holds = 0;
  int precursor_starts = 0;
  int main_tap_moves = 0;
  int main_tap_kept = 0;
  int deferred_pairs = 0;
  bit phase0_weak = 1'b0;
  bit phase1_strong = 1'b0;
  // The slave's check: the mse after each symbol, the one after m_c + 4092 set by the run
  // when check_mse is not negative, and the phase of slot m_c + 4096, in force from the
  // phase-1 sample of pair m_c + 4095 on. The gears restart at reload_base.
  longint mse_hist[MaxSymbols];
  longint check_mse = -1;
  hek_phase_e check_phase = PhConverge;
  int reload_base = 0;
  bit slave_due = 1'b0;
  int slave_moved;
  int slave_moves = 0;
  int slave_kept = 0;
  int reload_reads = 0;

  always @(posedge clk) cycle++;

  function automatic longint sat(longint value, int bits);
    longint hi = (longint'(1) <<< (bits - 1)) - 1;
    longint lo = -(longint'(1) <<< (bits - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    return lo + longint'($urandom_range(32'(hi - lo)));
  endfunction

  function automatic longint sample_at(int m, int i);
    int n = m - i / 2;
    if (n < 0) return 0;
    return r_hist[n][1-i%2];
  endfunction

  function automatic int gear_index(hek_gears_t g, longint age);
    longint end0 = longint'(1) <<< g.g0.dur;
    longint end1 = end0 + (longint'(1) <<< g.g1.dur);
    if (age < end0) return 0;
    if (age < end1) return 1;
    return 2;
  endfunction

  function automatic int gear_of(hek_gears_t g, longint age);
    case (gear_index(
        g, age
    ))
      0: return int'(g.g0.shift);
      1: return int'(g.g1.shift);
      default: return int'(g.g2.shift);
    endcase
  endfunction

  // the master's gears count from m_c + 7168, the slave's from m_c or from its reload
  function automatic longint gear_age(int k);
    return slave_run ? longint'(k) - reload_base : longint'(k) - MasterGearStart;
  endfunction

  function automatic longint absval(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic longint sign_of(longint value);
    return value > 0 ? 1 : value < 0 ? -1 : 0;
  endfunction

  function automatic longint expected_z(int m);
    longint sum = 0;
    for (int i = 0; i < NumFfeTaps; i++) begin
      sum += (taps[i] >>> 6) * sample_at(m, i);
    end
    return sat(sum >>> 12, FfeOutWidth);
  endfunction

  // the errors of the hold make no update
  function automatic bit held(int k);
    return k < (slave_run ? reload_base + SlaveHold : MasterHold);
  endfunction

  // The main tap moves to the stronger phase over the 256 pairs before the check, pairs
  // 7936 to 8191 in master mode and 3840 to 4095 in slave mode.
  function automatic int reloaded_main_tap();
    longint strength[2] = '{0, 0};
    int main_phase = 1 - run_main_tap % 2;
    int last = slave_run ? SlaveReload : MeasureEnd;
    for (int n = last - MeasurePairs; n < last; n++) begin
      strength[0] += absval(r_hist[n][0]);
      strength[1] += absval(r_hist[n][1]);
    end
    if (strength[1-main_phase] > strength[main_phase]) begin
      return run_main_tap == NumFfeTaps - 1 ? run_main_tap - 1 : run_main_tap + 1;
    end
    return run_main_tap;
  endfunction

  // A slave moves only from a closed eye, an mse of at least 2^14 after m_c + 4092, and
  // only into a CONVERGE slot m_c + 4096.
  function automatic bit slave_check(output int moved);
    moved = reloaded_main_tap();
    return moved != run_main_tap && mse_hist[SlaveReload-4] >= ReloadMse
        && check_phase == PhConverge;
  endfunction

  // the words after the update driven by err[k]; in slave mode the taps ahead of the main
  // tap take none
  function automatic void updated_taps(int k, ref longint next[NumFfeTaps]);
    int shift = gear_of(gears_hist[k+2], gear_age(k));
    for (int i = 0; i < NumFfeTaps; i++) begin
      if (k >= 0 && !freeze_hist[k+2] && !held(k) && !(slave_run && i < run_main_tap)) begin
        next[i] = sat(
            next[i] - sign_of(
                err_hist[k]
            ) * sign_of(
                sample_at(k, i)
            ) * (absval(
                sample_at(k, i)
            ) >> shift),
            FfeWordWidth
        );
      end
    end
  endfunction

  // in slave mode f[M - 2] starts at -3/32
  function automatic void start_words(int main_tap, ref longint words[NumFfeTaps]);
    for (int i = 0; i < NumFfeTaps; i++) words[i] = i == main_tap ? (longint'(1) <<< 18) : 0;
    if (slave_run && main_tap >= 2) words[main_tap-2] = -3 * (longint'(1) <<< 13);
  endfunction

  function automatic void start_values(int main_tap);
    start_words(main_tap, taps);
  endfunction

  // slicer error for symbol m, some cycles after z[m]
  task automatic send_error(int m);
    int delay = int'($urandom_range(3));
    repeat (delay) @(posedge clk);
    #2;
    slicer.valid = 1'b1;
    slicer.err   = SlicerWidth'(err_hist[m]);
    slicer.data  = data_hist[m];
    @(posedge clk);
    #2;
    slicer.valid = 1'b0;
  endtask

  // Half the mse values lie below 2^14 and half above, with the two on either side of it
  // now and then. They come from a generator of their own, so that they leave the other
  // draws of the run as they were.
  int unsigned mse_state = 32'h2545_f491;

  function automatic longint next_mse();
    longint value;
    mse_state ^= mse_state << 13;
    mse_state ^= mse_state >> 17;
    mse_state ^= mse_state << 5;
    value = longint'(mse_state >> 4);
    case (mse_state % 10)
      0: return ReloadMse - 1;
      1: return ReloadMse;
      2, 3, 4, 5: return value % ReloadMse;
      default: return ReloadMse + value % (MseMax - ReloadMse + 1);
    endcase
  endfunction

  function automatic longint next_error();
    if (err_mode_const) return 1000;
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return -(longint'(1) <<< 19);
      default: return rand_range(-30000, 30000);
    endcase
  endfunction

  // monitor: every z against the reference, then the update of its pass
  always @(negedge clk) begin
    if (rst_ni && monitor_on && ffe_out.valid) begin
      longint want;
      longint next[NumFfeTaps];
      int m;
      m = symbols_seen;
      if (m >= symbols_driven) begin
        $error("z with no symbol driven");
        errors++;
      end else begin
        if (m == MeasureEnd && !slave_run) begin
          int moved;
          moved = reloaded_main_tap();
          if (moved != run_main_tap) main_tap_moves++;
          else main_tap_kept++;
          start_values(moved);
        end
        // The slave's check is decided at the end of pass m_c + 4095. After a move the
        // taps restart, hold their updates and count their gears from m_c + 4096.
        if (m == SlaveReload - 1 && slave_run) begin
          slave_due = slave_check(slave_moved);
          if (slave_due) slave_moves++;
          else slave_kept++;
        end
        if (ffe_out.reloaded != (slave_due && m >= SlaveReload - 1)
            || ffe_out.restart != (slave_due && m == SlaveReload - 1)) begin
          $error("z[%0d]: reload flags %0b %0b", m, ffe_out.reloaded, ffe_out.restart);
          errors++;
        end
        want = expected_z(m);
        // the DFE takes m + 1 - m_c from here as its symbol count
        if (age != GearAgeWidth'(m + 1)) begin
          $error("symbol count %0d at z[%0d]", age, m);
          errors++;
        end
        if (want == 8191 || want == -8192) saturated_z++;
        checked_z++;
        if (longint'(ffe_out.value) != want || ffe_out.data != data_hist[m]) begin
          $error("z[%0d]: got %0d data %0d, want %0d data %0d", m, ffe_out.value, ffe_out.data,
                 want, data_hist[m]);
          errors++;
        end
        next = taps;
        updated_taps(m - 2, next);
        if (m >= 2 && slave_run && held(m - 2) && err_hist[m-2] != 0) held_updates++;
        if (m >= 2 && slave_run && !held(
                m - 2
            ) && !freeze_hist[m] && err_hist[m-2] != 0 && run_main_tap > 0 && sample_at(
                m - 2, 0
            ) != 0) begin
          precursor_holds++;
        end
        if (m >= 2 && !slave_run && !held(m - 2) && !freeze_hist[m] && err_hist[m-2] != 0) begin
          master_gear_updates[gear_index(gears_hist[m], gear_age(m-2))]++;
        end
        for (int i = 0; i < NumFfeTaps; i++) begin
          if (next[i] != taps[i]) updates++;
          if (next[i] != taps[i] && slave_run) updates_after_hold++;
          if (next[i] != taps[i] && next[i] == 524287) saturated_high++;
          if (next[i] != taps[i] && next[i] == -524288) saturated_low++;
          taps[i] = next[i];
        end
        if (m == SlaveReload - 1 && slave_due) begin
          reload_base  = SlaveReload;
          run_main_tap = slave_moved;
          start_values(slave_moved);
        end
        err_hist[m] = next_error();
        // the mse after symbol m, which the check reads at the end of pass m + 1
        mse_hist[m] = next_mse();
        if (m == SlaveReload - 4 && check_mse >= 0) mse_hist[m] = check_mse;
        mse = MseWidth'(mse_hist[m]);
        symbols_seen++;
        fork
          send_error(m);
        join_none
      end
    end
  end

  // The timing loop sums the measurement terms. We stand in for it and check that every
  // pair of the window sends +abs(r) of its phase-1 sample and then -abs(r) of its phase-0
  // sample during its own pass, and nothing else.
  longint measure_sum = 0;
  int measure_terms = 0;
  int window_terms = 0;
  bit window_checked = 1'b1;

  assign measure_sign = measure_sum > 0 ? 2'sd1 : measure_sum < 0 ? -2'sd1 : 2'sd0;

  always @(posedge clk) begin
    if (ctl.converge_start) measure_sum <= 0;
    else if (rst_ni && measure.valid)
      measure_sum <= measure_sum + longint'(measure.value) + longint'(measure.carry);
  end

  always @(negedge clk) begin
    if (rst_ni && monitor_on && measure.valid) begin
      int m;
      int first;
      bit phase;
      longint magnitude;
      m = symbols_driven - 1;
      first = slave_run ? SlaveReload - MeasurePairs : MeasureFirst;
      phase = window_terms % 2 == 0;
      magnitude = absval(r_hist[m][phase]);
      if (m != first + window_terms / 2 || window_terms >= 2 * MeasurePairs) begin
        $error("measure term %0d of the window in the pass of pair %0d", window_terms, m);
        errors++;
      end else if (longint'(measure.value) + longint'(measure.carry)
                   != (phase ? magnitude : -magnitude)) begin
        $error("measure term %0d for pair %0d, phase %0b, sample %0d", measure.value, m, phase,
               r_hist[m][phase]);
        errors++;
      end
      window_terms++;
      measure_terms++;
    end
    // the window is complete once the pair after it has come in
    if (rst_ni && monitor_on && !window_checked
        && symbols_driven == (slave_run ? SlaveReload : MeasureEnd) + 1) begin
      window_checked = 1'b1;
      if (window_terms != 2 * MeasurePairs) begin
        $error("%0d measure terms in the window", window_terms);
        errors++;
      end
    end
  end

  // drive the symbols of one run
  task automatic drive_symbols(int count, bit data, int stop_after);
    for (int k = 0; k < count; k++) begin
      int m = symbols_driven;
      // phase-1 samples 9 to 12 cycles apart, the phase-0 sample anywhere between
      int spacing = PairGapMin + int'($urandom_range(3));
      int lead = 1 + int'($urandom_range(32'(spacing - 2)));
      r_hist[m][0] = rand_range(-2048, 2047);
      r_hist[m][1] = rand_range(-2048, 2047);
      if (err_mode_const) begin
        r_hist[m][0] = rand_range(1500, 2047);
        r_hist[m][1] = rand_range(-2048, -1800);
      end
      if (phase0_weak) r_hist[m][0] = r_hist[m][0] / 2;
      data_hist[m] = data;
      // configuration changes land between passes
      if (!err_mode_const && $urandom_range(40) == 0) cfg.ffe_freeze = !cfg.ffe_freeze;
      freeze_hist[m] = cfg.ffe_freeze;
      gears_hist[m]  = cfg.ffe_gears;
      repeat (lead - 1) @(posedge clk);
      #1;
      eq.valid = 1'b1;
      eq.phase = 1'b0;
      eq.data  = data;
      eq.value = EqWidth'(r_hist[m][0]);
      @(posedge clk);
      #1;
      eq.valid = 1'b0;
      eq.value = 'x;
      repeat (spacing - lead - 1) @(posedge clk);
      #1;
      eq.valid = 1'b1;
      eq.phase = 1'b1;
      eq.value = EqWidth'(r_hist[m][1]);
      // the phase-1 sample reaches the FFE a few cycles into the next slot
      if (slave_run && m == SlaveReload - 1) ctl.phase = check_phase;
      @(posedge clk);
      #1;
      symbols_driven++;
      insert_cycle = cycle;
      eq.valid = 1'b0;
      eq.value = 'x;
      if (k == stop_after) break;
    end
  endtask

  // a pair closing 4 to 6 cycles after the one before, as in a slot cut short by an extra
  // strobe, which has to wait for the running pass
  task automatic drive_cut_pair(bit data);
    int m = symbols_driven;
    int spacing = 4 + int'($urandom_range(2));
    r_hist[m][0]   = rand_range(-2048, 2047);
    r_hist[m][1]   = rand_range(-2048, 2047);
    data_hist[m]   = data;
    freeze_hist[m] = cfg.ffe_freeze;
    gears_hist[m]  = cfg.ffe_gears;
    repeat (spacing - 2) @(posedge clk);
    #1;
    eq.valid = 1'b1;
    eq.phase = 1'b0;
    eq.data  = data;
    eq.value = EqWidth'(r_hist[m][0]);
    @(posedge clk);
    #1;
    eq.valid = 1'b1;
    eq.phase = 1'b1;
    eq.value = EqWidth'(r_hist[m][1]);
    @(posedge clk);
    #1;
    symbols_driven++;
    insert_cycle = cycle + PassCycles - spacing + 1;
    deferred_pairs++;
    eq.valid = 1'b0;
    eq.value = 'x;
  endtask

  // readback of one word, checked against the reference at the capture
  task automatic read_tap(int index, int bound);
    int waited = 0;
    longint next[NumFfeTaps];
    longint old_value;
    int done;
    @(posedge clk);
    #1;
    coef_req.start = 1'b1;
    coef_req.bank  = BankFfe;
    coef_req.index = 8'(index);
    @(posedge clk);
    #1;
    coef_req.start = 1'b0;
    while (!coef_rsp.valid) begin
      @(negedge clk);
      if (coef_rsp.valid) break;
      waited++;
      if (waited > 64) break;
    end
    if (!coef_rsp.valid) begin
      $error("readback of f[%0d] never answered", index);
      errors++;
      return;
    end
    // A word passes the head once in each 8-cycle pass and is captured before its update,
    // so the capture sees the updates of every pass that has ended, including those whose
    // z has not come out yet.
    done = symbols_driven - symbols_seen;
    if (done > 0 && cycle - insert_cycle < PassCycles) done--;
    next = taps;
    for (int k = 0; k < done; k++) begin
      updated_taps(symbols_seen + k - 2, next);
      if (symbols_seen + k == MeasureEnd - 1 && !slave_run) begin
        int moved = reloaded_main_tap();
        for (int i = 0; i < NumFfeTaps; i++) next[i] = i == moved ? (longint'(1) <<< 18) : 0;
      end
      if (symbols_seen + k == SlaveReload - 1 && slave_run) begin
        int moved;
        if (slave_check(moved)) start_words(moved, next);
      end
    end
    old_value = next[index];
    checked_reads++;
    if (waited > bound) begin
      $error("readback of f[%0d] took %0d cycles, bound %0d", index, waited, bound);
      errors++;
    end
    if (longint'(coef_rsp.data) != old_value) begin
      $error("readback of f[%0d]: got %0d, want %0d", index, coef_rsp.data, old_value);
      errors++;
    end
    @(posedge clk);
  endtask

  // a read requested some cycles after pair m_c + 4095 has come in, within two slots
  task automatic read_around_reload(int delay, int index);
    wait (symbols_driven == SlaveReload);
    repeat (delay) @(posedge clk);
    read_tap(index, RunningBound);
    reload_reads++;
  endtask

  task automatic converge(int main_tap, bit slave = 1'b0);
    @(posedge clk);
    #1;
    slave_run = slave;
    ctl.role = slave;
    cfg.ffe_main = 4'(main_tap);
    ctl.phase = PhConverge;
    ctl.converge_start = 1'b1;
    run_main_tap = main_tap;
    reload_base = 0;
    slave_due = 1'b0;
    start_values(main_tap);
    if (slave && main_tap >= 2) precursor_starts++;
    @(posedge clk);
    #1;
    ctl.converge_start = 1'b0;
    // the first phase-1 sample of CONVERGE comes at the end of its slot
    repeat (PairGapMin) @(posedge clk);
    // symbols of this run are numbered from zero
    symbols_driven = 0;
    symbols_seen   = 0;
    window_terms   = 0;
    window_checked = 1'b0;
  endtask

  task automatic reset_all();
    rst_ni = 1'b0;
    eq = '0;
    slicer = '0;
    mse = '0;
    coef_req = '0;
    ctl = '0;
    ctl.phase = PhIdle;
    repeat (3) @(posedge clk);
    #1 rst_ni = 1'b1;
  endtask

  // the first request comes with the phase change, while the last pass may still run
  task automatic stop_and_read();
    #1 ctl.phase = PhQuiet;
    read_tap(int'($urandom_range(NumFfeTaps - 1)), StoppedBound);
    repeat (int'($urandom_range(12))) @(posedge clk);
    wait (symbols_seen == symbols_driven);
    for (int k = 0; k < 6; k++) begin
      read_tap(int'($urandom_range(NumFfeTaps - 1)), StoppedBound);
    end
    #1 ctl.phase = PhData;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = CfgReset;
    reset_all();

    // a request before any CONVERGE is answered
    read_tap(5, StoppedBound);
    monitor_on = 1'b1;

    // run 1: default gears, random errors, readbacks while running and stopped
    converge(int'($urandom_range(NumFfeTaps - 1)));
    fork
      drive_symbols(300, 1'b0, -1);
      for (int k = 0; k < 10; k++) begin
        repeat (50 + int'($urandom_range(100))) @(posedge clk);
        read_tap(int'($urandom_range(NumFfeTaps - 1)), RunningBound);
      end
    join
    drive_cut_pair(1'b0);
    stop_and_read();
    drive_symbols(300, 1'b1, -1);
    repeat (30) @(posedge clk);
    stop_and_read();

    // run 2: large steps with one error sign, so taps and z saturate, then reset mid-pass
    cfg.ffe_gears = '{
        g0: '{dur: 4'd9, shift: 4'd0},
        g1: '{dur: 4'd4, shift: 4'd3},
        g2: '{dur: 4'd0, shift: 4'd1}
    };
    cfg.ffe_freeze = 1'b0;
    err_mode_const = 1'b1;
    converge(2 * int'($urandom_range(NumFfeTaps / 2 - 1)));
    drive_symbols(MasterHold + 1000, 1'b0, -1);
    err_mode_const = 1'b0;
    drive_symbols(50, 1'b1, 30);
    repeat (3) @(posedge clk);
    monitor_on = 1'b0;
    reset_all();
    monitor_on = 1'b1;

    // run 3: after the reset, a fresh start with the history cleared, and every gear used
    // after the master's hold (gear 0 to m_c + 9215, gear 1 to m_c + 9279)
    cfg = CfgReset;
    cfg.ffe_gears = '{
        g0: '{dur: 4'd11, shift: 4'd2},
        g1: '{dur: 4'd6, shift: 4'd5},
        g2: '{dur: 4'd0, shift: 4'd9}
    };
    phase0_weak = 1'b1;
    converge(NumFfeTaps - 1);
    drive_symbols(MasterHold + 1200, 1'b1, -1);
    drive_cut_pair(1'b1);
    phase0_weak = 1'b0;
    repeat (30) @(posedge clk);
    stop_and_read();

    // run 4: slave mode, where only the first 1024 errors are held off the taps and the
    // taps ahead of the main tap stay at their start values, f[M - 2] at -3/32
    cfg = CfgReset;
    converge(2 + int'($urandom_range(NumFfeTaps - 3)), 1'b1);
    fork
      drive_symbols(1300, 1'b0, -1);
      for (int k = 0; k < 6; k++) begin
        repeat (1500 + int'($urandom_range(1000))) @(posedge clk);
        read_tap(int'($urandom_range(NumFfeTaps - 1)), RunningBound);
      end
    join
    repeat (30) @(posedge clk);
    stop_and_read();

    // run 5: slave mode with the main tap at 1, so f[0] stays 0 and no tap starts at -3/32
    cfg = CfgReset;
    converge(1, 1'b1);
    drive_symbols(1100, 1'b1, -1);
    repeat (30) @(posedge clk);
    stop_and_read();
    for (int i = 0; i < 3; i++) read_tap(0, StoppedBound);

    // runs 6 to 10: slave mode past the check at m_c + 4096, with the main tap on phase 0
    // and phase 1 the stronger. Run 6 moves on an mse of 2^14, with the last tap, which
    // moves down, when the draw gives 15. It reads a word of the old taps in the last cycle
    // of the pass that reloads, then f[M], which the reload clears. Run 7 keeps M on an mse
    // of 2^14 - 1, run 8 because slot m_c + 4096 is DATA, run 9 because the attempt ends
    // there. Run 10 moves although its phase ends during the pass that reloads.
    cfg = CfgReset;
    phase0_weak = 1'b1;
    check_mse = ReloadMse;
    converge(3 + 2 * int'($urandom_range(6)), 1'b1);
    fork
      drive_symbols(SlaveReload + 1200, 1'b0, -1);
      begin
        read_around_reload(0, NumFfeTaps - 1 - int'($urandom_range(1)));
        read_tap(run_main_tap, RunningBound);
        reload_reads++;
      end
    join
    repeat (30) @(posedge clk);
    stop_and_read();
    check_mse = ReloadMse - 1;
    converge(NumFfeTaps - 1, 1'b1);
    fork
      drive_symbols(SlaveReload + 300, 1'b0, -1);
      read_around_reload(int'($urandom_range(12)), int'($urandom_range(NumFfeTaps - 1)));
    join
    repeat (30) @(posedge clk);
    stop_and_read();
    check_mse   = ReloadMse;
    check_phase = PhData;
    converge(3 + 2 * int'($urandom_range(6)), 1'b1);
    drive_symbols(SlaveReload, 1'b0, -1);
    drive_symbols(300, 1'b1, -1);
    repeat (30) @(posedge clk);
    stop_and_read();
    check_mse   = MseMax;
    check_phase = $urandom_range(1) == 1 ? PhIdle : PhBackoff;
    converge(3 + 2 * int'($urandom_range(6)), 1'b1);
    drive_symbols(SlaveReload, 1'b0, -1);
    repeat (30) @(posedge clk);
    stop_and_read();
    check_phase = PhConverge;
    converge(3 + 2 * int'($urandom_range(6)), 1'b1);
    fork
      drive_symbols(SlaveReload, 1'b0, -1);
      begin
        wait (symbols_driven == SlaveReload);
        repeat (1 + int'($urandom_range(PassCycles - 3))) @(posedge clk);
        #1 ctl.phase = PhIdle;
      end
    join
    repeat (30) @(posedge clk);
    stop_and_read();
    phase0_weak = 1'b0;
    check_mse   = -1;

    repeat (20) @(posedge clk);
    if (symbols_seen != symbols_driven) begin
      $error("%0d symbols driven, %0d outputs", symbols_driven, symbols_seen);
      errors++;
    end
    if (saturated_high == 0 || saturated_low == 0 || saturated_z == 0 || checked_reads < 25
        || updates == 0 || held_updates < 500 || updates_after_hold == 0 || main_tap_moves == 0
        || main_tap_kept == 0 || deferred_pairs < 2 || precursor_starts == 0 || precursor_holds < 100
        || measure_terms < 2 * 2 * MeasurePairs || master_gear_updates[0] == 0
        || master_gear_updates[1] == 0 || master_gear_updates[2] == 0 || slave_moves != 2
        || slave_kept != 3 || reload_reads != 3) begin
      $error(
          "too little covered: %0d and %0d taps saturated, %0d z saturated, %0d reads, %0d updates",
          saturated_high, saturated_low, saturated_z, checked_reads, updates);
      errors++;
    end
    $display(
        "hek_ffe_tb: %0d z, %0d reads, %0d updates, %0d and %0d taps saturated, %0d z saturated",
        checked_z, checked_reads, updates, saturated_high, saturated_low, saturated_z);
    $display("hek_ffe_tb: slave mode, %0d errors held, %0d tap changes after the hold",
             held_updates, updates_after_hold);
    $display("hek_ffe_tb: master mode, %0d, %0d and %0d updates in gears 0, 1 and 2",
             master_gear_updates[0], master_gear_updates[1], master_gear_updates[2]);
    $display("hek_ffe_tb: master mode, main tap moved %0d and kept %0d times; %0d deferred pairs",
             main_tap_moves, main_tap_kept, deferred_pairs);
    $display("hek_ffe_tb: slave mode, %0d updates kept off the precursor taps", precursor_holds);
    $display(
        "hek_ffe_tb: slave mode, main tap moved %0d and kept %0d times at m_c + 4096, %0d reads",
        slave_moves, slave_kept, reload_reads);
    if (errors == 0) $display("hek_ffe_tb: PASS");
    else $fatal(1, "hek_ffe_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
