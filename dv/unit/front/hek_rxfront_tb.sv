// Unit testbench of hek_rxfront against a pair-level reference written from the specification
`timescale 1ns / 1ps

module hek_rxfront_tb;
  import hek_pkg::*;

  localparam int unsigned MaxPairs = 4096;
  localparam int unsigned Segments = 4;

  typedef struct {
    hek_phase_e phase;
    int gap0;
    int gap1;
    int echo0_cycle;
    int echo1_cycle;
    int pause;
    longint y[2];
    longint est[2];
    bit energy_restart;
    bit converge_start;
    bit seed_pulse;
    bit no_pass;
    bit half;
    bit cut;
  } pair_t;

  typedef struct {
    bit phase;
    hek_phase_e pair_phase;
    longint value;
    longint dc_after;
  } resid_exp_t;

  typedef struct {
    bit phase;
    bit data;
    longint value;
    longint code_after;
  } eq_exp_t;

  typedef struct {
    bit phase;
    hek_phase_e pair_phase;
    longint data;
  } sample_exp_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic adc_strobe;
  logic signed [AdcWidth-1:0] adc_data;
  hek_slot_t slot;
  hek_ctl_t ctl;
  hek_cfg_t cfg;
  hek_echo_t echo;
  hek_dc_seed_t dc_seed;
  hek_sample_t sample;
  hek_resid_t resid;
  hek_rsample_t eq;
  hek_energy_t energy;
  logic [AgcCodeWidth-1:0] agc_code;
  logic signed [DcWidth-1:0] dc;

  hek_rxfront u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .adc_strobe_i(adc_strobe),
      .adc_data_i  (adc_data),
      .slot_i      (slot),
      .ctl_i       (ctl),
      .cfg_i       (cfg),
      .echo_i      (echo),
      .dc_seed_i   (dc_seed),
      .sample_o    (sample),
      .resid_o     (resid),
      .eq_o        (eq),
      .energy_o    (energy),
      .agc_code_o  (agc_code),
      .dc_o        (dc)
  );

  always #5 clk = ~clk;

  pair_t pairs[MaxPairs];
  int num_pairs;
  resid_exp_t resid_exp[$];
  eq_exp_t eq_exp[$];
  sample_exp_t sample_exp[$];
  longint energy_exp[$];
  longint dc_expected;
  longint code_expected;
  longint seed_value;
  int errors = 0;
  int checked_resid = 0;
  int checked_eq = 0;
  int checked_energy = 0;
  int checked_sample = 0;
  int checked_quiet = 0;
  int agc_steps = 0;
  int saturated = 0;
  bit monitor_on = 1'b0;

  // disturbed strobe spacing, with the slot cycles of the extra strobes seen
  bit spacing;
  int extra_at_cycle[16];
  int extra_pairs = 0;
  int cut_pairs = 0;

  function automatic longint sat(longint value, int bits);
    longint hi = (longint'(1) <<< (bits - 1)) - 1;
    longint lo = -(longint'(1) <<< (bits - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic longint absval(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    return lo + longint'($urandom_range(32'(hi - lo)));
  endfunction

  function automatic bit filter_phase(hek_phase_e phase);
    return phase == PhLoad || phase == PhConverge || phase == PhData;
  endfunction

  // stimulus plan for one segment
  function automatic void plan_segment(int segment);
    hek_phase_e phase;
    int quiet_pairs;
    int load_pairs;
    int converge_pairs;
    int data_pairs;
    int n;
    int seed_pair;
    int pause_pair;
    quiet_pairs = 140 + int'($urandom_range(20));
    load_pairs = 20;
    converge_pairs = 300 + int'($urandom_range(100));
    data_pairs = 600 + int'($urandom_range(200));
    num_pairs = 3 + quiet_pairs + load_pairs + converge_pairs + data_pairs + 40;
    seed_pair = 3 + quiet_pairs + 5;
    pause_pair = num_pairs - 30;
    for (n = 0; n < num_pairs; n++) begin
      if (n < 3) phase = PhIdle;
      else if (n < 3 + quiet_pairs) phase = PhQuiet;
      else if (n < 3 + quiet_pairs + load_pairs) phase = PhLoad;
      else if (n < 3 + quiet_pairs + load_pairs + converge_pairs) phase = PhConverge;
      else if (n < pause_pair) phase = PhData;
      else phase = PhQuiet;
      pairs[n].phase = phase;
      do begin
        pairs[n].gap0 = 4 + int'($urandom_range(2));
        pairs[n].gap1 = 4 + int'($urandom_range(2));
      end while (pairs[n].gap0 + pairs[n].gap1 < PairGapMin);
      // lanes timing: phase 0 late in the slot, phase 1 up to two cycles into the next
      pairs[n].echo0_cycle = 6 + int'($urandom_range(2));
      pairs[n].echo1_cycle = pairs[n].echo0_cycle + 1 +
          int'($urandom_range(32'(pairs[n].gap0 + pairs[n].gap1 + 1 - pairs[n].echo0_cycle)));
      pairs[n].pause = 0;
      for (int p = 0; p < 2; p++) begin
        case ($urandom_range(
            9
        ))
          0: pairs[n].y[p] = -2048;
          1: pairs[n].y[p] = 2047;
          default: pairs[n].y[p] = rand_range(-2048, 2047);
        endcase
        pairs[n].est[p] = 0;
        if (filter_phase(phase)) begin
          case ($urandom_range(
              15
          ))
            0: pairs[n].est[p] = rand_range(-(longint'(1) <<< 26), (longint'(1) <<< 26) - 1);
            1: pairs[n].est[p] = rand_range(-(longint'(1) <<< 22), (longint'(1) <<< 22));
            default: pairs[n].est[p] = 256 * pairs[n].y[p] + rand_range(-60000, 60000);
          endcase
        end
      end
      pairs[n].energy_restart = n == 3 || n == 3 + quiet_pairs + load_pairs - 7 || n == pause_pair;
      pairs[n].converge_start = n == 3 + quiet_pairs + load_pairs;
      pairs[n].seed_pulse = n == seed_pair;
      pairs[n].no_pass = n == 0;
      pairs[n].half = 1'b0;
      pairs[n].cut = 1'b0;
    end
    if (spacing) disturb_pairs(3 + quiet_pairs + load_pairs + 1, pause_pair - 6);
    // Strobes stop after a DATA pair and resume in QUIET. The pass launched before the
    // stop delivers estimates that no sample must take. In the odd segments the strobes
    // stop between the two halves of the last DATA pair.
    pairs[pause_pair].pause   = 60;
    pairs[pause_pair].no_pass = 1'b1;
    for (int p = 0; p < 2; p++) begin
      pairs[pause_pair].est[p] = rand_range(-(longint'(1) <<< 24), longint'(1) <<< 24);
    end
    if (segment % 2 == 1) begin
      pairs[pause_pair-1].half = 1'b1;
    end
  endfunction

  // The strobes of pairs first to last come from a regular stream, every two gaps
  // adding up to a legal pair, with one or two extra strobes now and then in one gap.
  // The block pairs the strobes as they come, so an odd number of extras shifts the
  // pairing, and a slot whose phase-1 strobe comes before slot cycle 8 is cut. Its
  // pass delivers no estimate.
  function automatic void disturb_pairs(int first, int last);
    int times[$];
    bit extra[$];
    int now = 0;
    int gap = 5;
    int previous = 5;
    int quiet = 6;
    int phase1_at = 0;
    while (times.size() < 2 * (last - first + 1)) begin
      do begin
        gap = 4 + int'($urandom_range(2));
      end while (previous + gap < PairGapMin || previous + gap > PairGapMax);
      previous = gap;
      if (quiet == 0 && $urandom_range(2) == 0) begin
        int count;
        int offsets[$];
        count = $urandom_range(3) == 0 ? 2 : 1;
        while (offsets.size() < count) begin
          int offset = 1 + int'($urandom_range(32'(gap - 2)));
          if (!(offset inside {offsets})) offsets.push_back(offset);
        end
        offsets.sort();
        foreach (offsets[i]) begin
          times.push_back(now + offsets[i]);
          extra.push_back(1'b1);
        end
        quiet = 6 + int'($urandom_range(6));
      end else if (quiet != 0) begin
        quiet--;
      end
      now += gap;
      times.push_back(now);
      extra.push_back(1'b0);
    end
    for (int k = 0; k < 2 * (last - first + 1); k++) begin
      if (extra[k]) extra_at_cycle[times[k]-phase1_at-1]++;
      if (k % 2 == 1) phase1_at = times[k];
    end
    now = 0;
    for (int i = 0; i <= last - first; i++) begin
      int n = first + i;
      pairs[n].gap0 = times[2*i] - now;
      pairs[n].gap1 = times[2*i+1] - times[2*i];
      now = times[2*i+1];
      pairs[n].cut = pairs[n].gap0 + pairs[n].gap1 < PairGapMin;
      if (pairs[n].cut) cut_pairs++;
      if (extra[2*i] || extra[2*i+1]) extra_pairs++;
      // the lanes deliver phase 1 by slot cycle 9, the next slot's first cycle at the latest
      pairs[n].echo0_cycle = 6 + int'($urandom_range(2));
      pairs[n].echo1_cycle = pairs[n].echo0_cycle + 1 +
          int'($urandom_range(32'(8 - pairs[n].echo0_cycle)));
    end
  endfunction

  // reference, pair by pair in sample order
  function automatic void reference_segment(longint dc_shift, longint agc_init, longint agc_blocks,
                                            longint agc_target);
    longint dc_acc = 0;  // Q11.20, dc is its upper 20 bits
    longint dc_reg = 0;
    longint code = 0;
    longint energy_count = 0;
    longint energy_sum = 0;
    longint agc_count = 0;
    longint agc_sum = 0;
    longint agc_block = 0;
    for (int n = 0; n < num_pairs; n++) begin
      if (pairs[n].converge_start) begin
        code = agc_init;
        agc_count = 0;
        agc_sum = 0;
        agc_block = 0;
      end
      for (int p = 0; p < (pairs[n].half ? 1 : 2); p++) begin
        longint est;
        longint res;
        longint e;
        sample_exp_t s;
        resid_exp_t r;
        s.phase = p[0];
        s.pair_phase = pairs[n].phase;
        s.data = pairs[n].y[p];
        sample_exp.push_back(s);
        est = pairs[n].no_pass || pairs[n].cut ? 0 : pairs[n].est[p];
        // the seed lands in the load pass, before the first residual of its slot's pair
        if (p == 0 && pairs[n].seed_pulse) begin
          dc_reg = seed_value;
          dc_acc = seed_value <<< 12;
        end
        res = sat(256 * pairs[n].y[p] - dc_reg - est, ResidWidth);
        if (res == (longint'(1) <<< 21) - 1 || res == -(longint'(1) <<< 21)) saturated++;
        if (pairs[n].phase == PhQuiet) begin
          dc_acc = sat(dc_acc + ((res <<< 12) >>> 6), DcWidth + 12);
        end else if (pairs[n].phase == PhConverge || pairs[n].phase == PhData) begin
          dc_acc = sat(dc_acc + ((res <<< 12) >>> (dc_shift + 8)), DcWidth + 12);
        end
        dc_reg = dc_acc >>> 12;
        r.phase = p[0];
        r.pair_phase = pairs[n].phase;
        r.value = res;
        r.dc_after = dc_reg;
        resid_exp.push_back(r);
        // energy
        if (p == 0 && pairs[n].energy_restart) begin
          energy_count = 0;
          energy_sum   = 0;
        end
        e = sat(res >>> 8, 12);
        energy_sum += e * e;
        energy_count++;
        if (energy_count == 128) begin
          energy_exp.push_back(energy_sum >>> 7);
          energy_count = 0;
          energy_sum   = 0;
        end
        // AGC and equalizer input
        if (pairs[n].phase == PhConverge || pairs[n].phase == PhData) begin
          longint  m = code % 8;
          longint  sh = code / 8;
          longint  rv = sat((res * (8 + m) * (longint'(1) <<< sh)) >>> 11, EqWidth);
          eq_exp_t q;
          agc_sum += absval(rv);
          agc_count++;
          if (agc_count == 128) begin
            longint mean = agc_sum >>> 7;
            if (agc_block < agc_blocks) begin
              if (mean > agc_target + (agc_target >>> 3)) begin
                if (code > 0) begin
                  code--;
                  agc_steps++;
                end
              end else if (mean < agc_target - (agc_target >>> 3)) begin
                if (code < 63) begin
                  code++;
                  agc_steps++;
                end
              end
            end
            agc_block++;
            agc_count = 0;
            agc_sum   = 0;
          end
          q.phase = p[0];
          q.data = pairs[n].phase == PhData;
          q.value = rv;
          q.code_after = code;
          eq_exp.push_back(q);
        end
      end
    end
  endfunction

  // drive one segment cycle by cycle
  int strobe_at[int];
  int strobe_pair_at[int];
  int slot_start_at[int];
  int echo_at[int];
  longint echo_value_at[int];
  hek_phase_e phase_at[int];
  bit converge_at[int];
  bit restart_at[int];
  bit seed_at[int];
  int last_cycle;

  function automatic void schedule_segment();
    int t = 2;
    int start = 0;
    bit launched = 1'b0;
    strobe_at.delete();
    strobe_pair_at.delete();
    slot_start_at.delete();
    echo_at.delete();
    echo_value_at.delete();
    phase_at.delete();
    converge_at.delete();
    restart_at.delete();
    seed_at.delete();
    for (int n = 0; n < num_pairs; n++) begin
      int y0_time;
      int y1_time;
      if (n == 0) begin
        y0_time = t;
      end else begin
        y0_time = t + pairs[n].gap0 + pairs[n].pause;
      end
      if (launched) begin
        start = t + 1;
        slot_start_at[start] = 1;
        if (!pairs[n].cut) begin
          echo_at[start+pairs[n].echo0_cycle] = 0;
          echo_at[start+pairs[n].echo1_cycle] = 1;
          echo_value_at[start+pairs[n].echo0_cycle] = pairs[n].est[0];
          echo_value_at[start+pairs[n].echo1_cycle] = pairs[n].est[1];
        end
      end
      if (pairs[n].pause != 0) begin
        // strobes stopped: the phase falls to FAIL, then START brings QUIET with no slot
        phase_at[t+40] = PhFail;
        phase_at[y0_time-8] = pairs[n].phase;
        restart_at[y0_time-8] = pairs[n].energy_restart;
      end else begin
        phase_at[start]   = pairs[n].phase;
        restart_at[start] = pairs[n].energy_restart;
      end
      converge_at[start] = pairs[n].converge_start;
      y1_time = y0_time + pairs[n].gap1;
      strobe_at[y0_time] = 0;
      strobe_pair_at[y0_time] = n;
      if (!pairs[n].half) begin
        strobe_at[y1_time] = 1;
        strobe_pair_at[y1_time] = n;
      end
      if (pairs[n].seed_pulse) seed_at[start+pairs[n].echo0_cycle-1] = 1;
      launched = !pairs[n].half;
      t = y1_time;
    end
    last_cycle = t + 30;
  endfunction

  function automatic longint pairs_y(int c, int p);
    return pairs[strobe_pair_at[c]].y[p];
  endfunction

  task automatic run_segment(int stop_early);
    hek_phase_e phase = PhIdle;
    int slot_cycle = 0;
    for (int c = 0; c <= last_cycle && c < stop_early; c++) begin
      @(posedge clk);
      #1;
      adc_strobe = strobe_at.exists(c);
      adc_data = 'x;
      slot.strobe = adc_strobe;
      slot.phase = strobe_at.exists(c) ? strobe_at[c][0] : 1'b0;
      if (strobe_at.exists(c)) begin
        adc_data = AdcWidth'(pairs_y(c, strobe_at[c]));
      end
      slot.slot_start = slot_start_at.exists(c);
      slot_cycle = slot.slot_start ? 0 : (slot_cycle == 15 ? 15 : slot_cycle + 1);
      slot.slot_cycle = 4'(slot_cycle);
      if (phase_at.exists(c)) phase = phase_at[c];
      ctl.phase = phase;
      ctl.converge_start = converge_at.exists(c) && converge_at[c];
      ctl.energy_restart = restart_at.exists(c) && restart_at[c];
      echo.valid = echo_at.exists(c);
      echo.phase = echo_at.exists(c) ? echo_at[c][0] : 1'b0;
      echo.value = echo_at.exists(c) ? EstWidth'(echo_value_at[c]) : 'x;
      dc_seed.valid = seed_at.exists(c);
      if (seed_at.exists(c)) dc_seed.value = DcWidth'(seed_value);
    end
  endtask

  task automatic idle_inputs();
    adc_strobe = 1'b0;
    adc_data = '0;
    slot = '0;
    ctl = '0;
    ctl.phase = PhIdle;
    echo = '0;
    dc_seed = '0;
    dc_seed.value = DcWidth'(seed_value);
  endtask

  // monitor
  int quiet_cycles = 0;
  int eq_quiet_cycles = 0;

  always @(negedge clk) begin
    if (!rst_ni || !monitor_on) begin
      quiet_cycles = 0;
      eq_quiet_cycles = 0;
    end else begin
      if (sample.valid) begin
        sample_exp_t s;
        if (sample_exp.size() == 0) begin
          $error("sample with none expected");
          errors++;
        end else begin
          s = sample_exp.pop_front();
          checked_sample++;
          if (sample.phase != s.phase || sample.pair_phase != s.pair_phase
              || longint'(sample.data) != s.data
              || sample.clip != (s.data == -2048 || s.data == 2047)) begin
            $error("sample %0d: got phase %0d pair %0d data %0d clip %0d, want %0d %0d %0d",
                   checked_sample, sample.phase, sample.pair_phase, sample.data, sample.clip,
                   s.phase, s.pair_phase, s.data);
            errors++;
          end
        end
      end
      // the seed takes the DC register at once
      if (dc_seed.valid) begin
        dc_expected  = seed_value;
        quiet_cycles = 0;
      end
      if (resid.valid) begin
        resid_exp_t r;
        quiet_cycles = 0;
        if (resid_exp.size() == 0) begin
          $error("residual with none expected");
          errors++;
        end else begin
          r = resid_exp.pop_front();
          checked_resid++;
          dc_expected = r.dc_after;
          if (resid.phase != r.phase || resid.pair_phase != r.pair_phase
              || longint'(resid.value) != r.value) begin
            $error("residual %0d: got phase %0d pair %0d value %0d, want %0d %0d %0d",
                   checked_resid, resid.phase, resid.pair_phase, resid.value, r.phase,
                   r.pair_phase, r.value);
            errors++;
          end
        end
      end else begin
        quiet_cycles++;
        if (quiet_cycles == 3 && checked_resid != 0) begin
          checked_quiet++;
          if (longint'(dc) != dc_expected) begin
            $error("dc register %0d, want %0d", dc, dc_expected);
            errors++;
          end
        end
      end
      if (eq.valid) begin
        eq_exp_t q;
        eq_quiet_cycles = 0;
        if (eq_exp.size() == 0) begin
          $error("equalizer sample with none expected");
          errors++;
        end else begin
          q = eq_exp.pop_front();
          checked_eq++;
          code_expected = q.code_after;
          if (eq.phase != q.phase || eq.data != q.data || longint'(eq.value) != q.value) begin
            $error("eq %0d: got phase %0d data %0d value %0d, want %0d %0d %0d", checked_eq,
                   eq.phase, eq.data, eq.value, q.phase, q.data, q.value);
            errors++;
          end
        end
      end else begin
        eq_quiet_cycles++;
        if (eq_quiet_cycles == 4 && checked_eq != 0 && longint'(agc_code) != code_expected) begin
          $error("AGC code %0d, want %0d", agc_code, code_expected);
          errors++;
        end
      end
      if (energy.valid) begin
        longint want;
        if (energy_exp.size() == 0) begin
          $error("energy block with none expected");
          errors++;
        end else begin
          want = energy_exp.pop_front();
          checked_energy++;
          if (longint'(energy.value) != want) begin
            $error("energy block %0d: got %0d, want %0d", checked_energy, energy.value, want);
            errors++;
          end
        end
      end
    end
  end

  initial begin
    int seed;
    int stop_at;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    spacing = $test$plusargs("spacing");
    void'($urandom(seed));
    seed_value = rand_range(-300000, 300000);
    cfg = CfgReset;
    idle_inputs();
    for (int segment = 0; segment < Segments; segment++) begin
      longint dc_shift;
      dc_shift = rand_range(0, 15);
      cfg.dc_shift = 4'(dc_shift);
      cfg.agc_init = 6'(rand_range(0, 63));
      cfg.agc_blocks = 8'(rand_range(2, 6));
      cfg.agc_target = 10'(rand_range(100, 1023));
      plan_segment(segment);
      reference_segment(dc_shift, longint'(cfg.agc_init), longint'(cfg.agc_blocks),
                        longint'(cfg.agc_target));
      schedule_segment();
      rst_ni = 1'b0;
      idle_inputs();
      repeat (3) @(posedge clk);
      #1 rst_ni = 1'b1;
      monitor_on = 1'b1;
      dc_expected = 0;
      code_expected = 0;
      // the last segment is cut by a reset in mid-traffic
      stop_at = segment == Segments - 1 ? last_cycle / 2 + int'($urandom_range(7)) : last_cycle + 1;
      run_segment(stop_at);
      #1 idle_inputs();
      if (segment != Segments - 1) begin
        repeat (20) @(posedge clk);
        if (resid_exp.size() != 0 || eq_exp.size() != 0 || energy_exp.size() != 0
            || sample_exp.size() != 0) begin
          $error("segment %0d: %0d residuals, %0d eq, %0d energy, %0d samples never came", segment,
                 resid_exp.size(), eq_exp.size(), energy_exp.size(), sample_exp.size());
          errors++;
        end
      end
      monitor_on = 1'b0;
      resid_exp.delete();
      eq_exp.delete();
      energy_exp.delete();
      sample_exp.delete();
    end
    // a strobe in the first cycle after reset
    rst_ni = 1'b0;
    idle_inputs();
    repeat (2) @(posedge clk);
    #1 rst_ni = 1'b1;
    adc_strobe = 1'b1;
    adc_data = 12'sd100;
    slot.strobe = 1'b1;
    @(posedge clk);
    #1 idle_inputs();
    repeat (3) @(posedge clk);
    if (longint'(resid.value) != 25600 || dc != 0) begin
      $error("first strobe after reset: residual %0d dc %0d", resid.value, dc);
      errors++;
    end
    if (checked_energy < 8 || checked_eq < 1000 || agc_steps == 0 || saturated == 0) begin
      $error("too little checked: %0d energy, %0d eq, %0d AGC steps, %0d saturated",
             checked_energy, checked_eq, agc_steps, saturated);
      errors++;
    end
    if (spacing) begin
      string seen = "";
      for (int cycle = 0; cycle < PairGapMax - 1; cycle++) begin
        seen = {seen, $sformatf(" %0d", extra_at_cycle[cycle])};
        if (extra_at_cycle[cycle] == 0) begin
          $error("no extra strobe at slot cycle %0d", cycle);
          errors++;
        end
      end
      $display("hek_rxfront_tb: %0d pairs with extra strobes, %0d cut, extras by slot cycle%s",
               extra_pairs, cut_pairs, seen);
    end
    $display(
        "hek_rxfront_tb: %0d samples, %0d residuals, %0d eq, %0d energy, %0d dc, %0d AGC steps",
        checked_sample, checked_resid, checked_eq, checked_energy, checked_quiet, agc_steps);
    if (errors == 0) $display("hek_rxfront_tb: PASS");
    else $fatal(1, "hek_rxfront_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
