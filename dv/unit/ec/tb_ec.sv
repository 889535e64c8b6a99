// Unit testbench of hek_ecctl and hek_lanes against a behavioural model of the echo canceller
module tb_ec;
  import hek_pkg::*;
  import hek_ec_pkg::*;

  localparam int MaxSlots = 110000;
  // enough QUIET slots that the tail's warm start of 1,024 cycles ends before slot L + 97
  localparam int QuietSlots = 30;
  localparam int ReadBoundSlots = 32;
  localparam int StoppedBoundCycles = 12;
  // the specification's bound with strobes stopped, which also holds for a request made
  // during the bank clear after reset
  localparam int ClearBoundCycles = 20;

  typedef enum int {
    PlanNone,
    PlanCorrelate,
    PlanSum,
    PlanLoad,
    PlanTdr,
    PlanFilter
  } plan_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  hek_slot_t slot;
  hek_ctl_t ctl;
  hek_cfg_t cfg;
  hek_tx_t tx;
  hek_sample_t sample;
  hek_resid_t resid;
  hek_coef_req_t coef_req;
  hek_lane_cmd_t lane_cmd;
  hek_lane_rsp_t lane_rsp;
  hek_ec_status_t status;
  hek_dc_seed_t dc_seed;
  hek_coef_rsp_t coef_rsp;
  hek_echo_t echo;
  hek_tail_ctl_t tail_ctl;
  hek_tail_start_t tail_start;
  hek_tail_gain_t tail_gain;
  hek_mul_req_t mul_req;
  logic signed [MulSumWidth-1:0] mul_sum;
  // the front end's DC register, which takes the seed at the load pulse and holds in LOAD
  logic signed [DcWidth-1:0] front_dc = '0;

  always @(posedge clk) begin
    if (dc_seed.valid) front_dc <= dc_seed.value;
  end

  always #5 clk = ~clk;

  hek_ecctl u_ecctl (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .ctl_i     (ctl),
      .cfg_i     (cfg),
      .tx_i      (tx),
      .sample_i  (sample),
      .resid_i   (resid),
      .coef_req_i(coef_req),
      .lane_rsp_i(lane_rsp),
      .lane_cmd_o(lane_cmd),
      .tail_ctl_o(tail_ctl),
      .status_o  (status),
      .dc_seed_o (dc_seed),
      .coef_rsp_o(coef_rsp)
  );

  hek_lanes u_lanes (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lane_cmd_i(lane_cmd),
      .tail_i    (tail_start),
      .lane_rsp_o(lane_rsp),
      .echo_o    (echo)
  );

  hek_ectail u_ectail (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .ctl_i     (ctl),
      .cfg_i     (cfg),
      .tail_ctl_i(tail_ctl),
      .resid_i   (resid),
      .loaded_i  (status.loaded),
      .mul_sum_i (mul_sum),
      .mul_req_o (mul_req),
      .start_o   (tail_start),
      .gain_o    (tail_gain)
  );

  // the FFE lends its multipliers to the tail and sees no pair here
  hek_ffe u_ffe (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctl_i         (ctl),
      .cfg_i         (cfg),
      .eq_i          ('0),
      .slicer_i      ('0),
      .coef_req_i    (coef_req),
      .ffe_o         (),
      .measure_o     (),
      .age_o         (),
      .measure_sign_i('0),
      .mul_req_i     (mul_req),
      .mul_sum_o     (mul_sum),
      .coef_rsp_o    ()
  );

  // run settings
  int seed;
  int latency;
  int window;
  int hold_slots;
  int dc_offset;
  bit debug;
  bit tail_on;
  int reset_cycles;
  bit front_muted;
  int reset_slot;
  int reset_cycle;
  int passed;
  int failed;

  // per-slot record, indexed by the slot number since reset
  int slot_x[MaxSlots];
  int slot_y[MaxSlots][2];
  longint slot_res[MaxSlots][2];
  int slot_index[MaxSlots];
  hek_phase_e slot_phase[MaxSlots];
  int slot_len[MaxSlots];
  bit slot_freeze[MaxSlots];
  int slots;
  int converge_slot;
  int echo_tap[2 * EcSpan];
  bit stopped;
  int stopped_bound;

  // model of the coefficient store
  longint word[NumEcTaps];
  int head;
  longint period_sum[2];
  int clip_count;
  longint load_const[2];
  longint seed_expected;
  int loaded_slot;
  longint seed_seen;
  int tdr_slot;
  int tdr_lag_seen;
  longint tdr_amp_seen;
  bit tdr_check_next;
  bit tdr_seen_valid;
  bit tdr_expected_valid;
  int tdr_lag_expected;
  longint tdr_amp_expected;

  // model of the echo tail, with the settings sampled at QUIET entry. k_p is Q7.18, and
  // the estimate takes it as k_p >>> 2.
  localparam int TailShiftSmallest = 18;
  bit model_enable;
  int model_pole;
  bit model_live;
  longint model_unit;
  longint model_sum[2];
  longint model_gain[2];
  longint model_state[2];
  int tail_checks;
  int tail_updates;
  int tail_saturations;
  int tail_clamped_updates;
  int tail_step_next;
  bit quiet_entry_next;

  // planned ADC clips, by pair index in the attempt and phase
  bit clip_planned;
  bit clip_marks[int];
  int clip_checks;

  // front-end stand-in
  int sample_queue_y[$];
  int sample_queue_phase[$];
  int sample_queue_slot[$];
  longint echo_queue[2][$];
  longint echo_expected[2][$];
  hek_resid_t resid_next;

  // readback
  bit read_busy;
  int read_tap;
  int read_start_slot;
  int read_start_cycle;
  bit read_check_value;
  longint read_values[$];
  int read_done;
  bit read_answered;
  longint read_answer;
  int read_worst;
  int cycle_count;

  function automatic int draw(int range);
    seed = seed * 1103515245 + 12345;
    return ((seed >>> 8) & 32'h7fffff) % range;
  endfunction

  function automatic longint saturate(longint value, int bits);
    longint limit;
    limit = longint'(1) <<< (bits - 1);
    if (value > limit - 1) return limit - 1;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint coef(int tap);
    return word[tap] >>> 8;
  endfunction

  function automatic int history(int slot_number);
    if (slot_number < 0) return 0;
    return slot_x[slot_number];
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20 || debug) $display("ERROR at %0t: %s", $time, what);
    end
  endfunction

  // pass of a slot from the slot index and phase, as the echo canceller section lays it out
  function automatic plan_e plan_of(int slot_number);
    int attempt;
    hek_phase_e phase;
    if (slot_number < 0) return PlanNone;
    attempt = slot_index[slot_number] - latency;
    phase   = slot_phase[slot_number];
    if (attempt < 0) return PlanNone;
    if ((phase == PhLoad || phase == PhHold || phase == PhConverge || phase == PhData)
        && attempt >= 32891) begin
      return PlanFilter;
    end
    if (phase != PhCorrelate && phase != PhLoad) return PlanNone;
    if (attempt >= 98 && attempt <= 32864) return PlanCorrelate;
    if (attempt == 32865) return PlanSum;
    if (attempt == 32866) return PlanLoad;
    if (attempt >= 32867 && attempt <= 32890) return PlanTdr;
    return PlanNone;
  endfunction

  function automatic int gear_of(int pair);
    int age;
    int end0;
    int end1;
    if (slot_phase[pair] == PhLoad) return int'(cfg.check_shift);
    age  = pair - converge_slot;
    end0 = 1 << cfg.ec_gears.g0.dur;
    end1 = end0 + (1 << cfg.ec_gears.g1.dur);
    if (age < end0) return int'(cfg.ec_gears.g0.shift) + 8;
    if (age < end1) return int'(cfg.ec_gears.g1.shift) + 8;
    return int'(cfg.ec_gears.g2.shift) + 8;
  endfunction

  function automatic void write_word(int tap, longint value);
    word[tap] = value;
    if ((read_busy || read_answered) && read_check_value && tap == read_tap) begin
      read_values.push_back(value >>> 8);
    end
  endfunction

  // HEK_TDR against the model, once both the register and the model's scan are there
  function automatic void compare_tdr();
    if (!tdr_expected_valid || !tdr_seen_valid) return;
    check(tdr_lag_seen == tdr_lag_expected && tdr_amp_seen == tdr_amp_expected, $sformatf(
          "TDR lag %0d amplitude %0d, expected %0d %0d",
          tdr_lag_seen,
          tdr_amp_seen,
          tdr_lag_expected,
          tdr_amp_expected
          ));
    tdr_expected_valid = 1'b0;
    tdr_seen_valid = 1'b0;
  endfunction

  // everything slot s did, applied when slot s + 1 starts
  function automatic void finish_slot(int s);
    plan_e plan;
    int attempt;
    int lag;
    longint amplitude;
    longint total[2];
    longint diff;
    longint q[2];
    int updates;
    plan = plan_of(s);
    attempt = slot_index[s] - latency;
    case (plan)
      PlanCorrelate: begin
        bit first;
        first = attempt == 98;
        for (int tap = 0; tap < NumEcTaps; tap++) begin
          longint base;
          base = first ? 0 : word[tap];
          write_word(tap, saturate(
                     base + slot_y[s-1][tap%2] * history(s - 2 - latency - tap / 2), 28));
        end
        for (int phase = 0; phase < 2; phase++) begin
          period_sum[phase] = (first ? 0 : period_sum[phase]) + longint'(slot_y[s-1][phase]);
          if (first && phase == 0) clip_count = 0;
          if (slot_y[s-1][phase] == -2048 || slot_y[s-1][phase] == 2047) begin
            if (clip_count < 65535) clip_count++;
          end
        end
      end
      PlanSum: begin
        for (int phase = 0; phase < 2; phase++) begin
          total[phase] = 0;
          for (int lag_index = 0; lag_index < EcSpan; lag_index++) begin
            total[phase] += word[2*lag_index+phase] >>> 8;
          end
          diff = 32672 * period_sum[phase] - 256 * total[phase];
          q[phase] = (diff * 32865 + (longint'(1) <<< 29)) >>> 30;
          load_const[phase] = period_sum[phase] - q[phase];
        end
        seed_expected = saturate((q[0] + q[1] + 128) >>> 8, 20);
      end
      PlanLoad: begin
        for (int tap = 0; tap < NumEcTaps; tap++) begin
          write_word(tap, saturate(2 * (word[tap] + load_const[tap%2]), 28));
        end
        check(loaded_slot == s, $sformatf("load pulse in slot %0d, expected %0d", loaded_slot, s));
        check(seed_seen == seed_expected, $sformatf(
              "dc seed %0d, expected %0d", seed_seen, seed_expected));
      end
      PlanTdr: begin
        if (attempt == 32890) begin
          lag = 255;
          amplitude = 0;
          for (int tap = 0; tap < NumEcTaps; tap++) begin
            longint a;
            longint abs_a;
            longint abs_best;
            a = coef(tap);
            abs_a = a < 0 ? -a : a;
            abs_best = amplitude < 0 ? -amplitude : amplitude;
            if (tap >= cfg.tdr_start
                && (lag == 255 || abs_a > abs_best || (abs_a == abs_best && tap < lag))) begin
              lag = tap;
              amplitude = a;
            end
          end
          check(tdr_slot == s, $sformatf("TDR done in slot %0d, expected %0d", tdr_slot, s));
          tdr_lag_expected   = lag;
          tdr_amp_expected   = amplitude;
          tdr_expected_valid = 1'b1;
          compare_tdr();
        end
      end
      default: ;
    endcase

    // LMS update cycles
    // A frozen slot still rotates in its update cycles, with the words held. HOLD slots and
    // the slot after the last of them are frozen too.
    if (plan == PlanFilter && plan_of(s - 1) == PlanFilter) begin
      updates = slot_len[s] - 8;
      if (updates > 2) updates = 2;
      for (int cycle = 0; cycle < updates; cycle++) begin
        int index;
        int phase;
        longint error;
        index = (head + cycle) % BankDepth;
        phase = index % 2;
        error = saturate((slot_res[s-1][phase] * 256) >>> gear_of(s - 1), 28);
        for (int lane = 0; lane < NumLanes; lane++) begin
          int tap;
          tap = BankDepth * lane + index;
          if (!slot_freeze[s] && slot_phase[s] != PhHold && slot_phase[s-1] != PhHold) begin
            write_word(tap, saturate(word[tap] + history(s - 2 - latency - tap / 2) * error, 28));
          end
        end
      end
      head = (head + updates) % BankDepth;
    end
  endfunction

  function automatic void check_read_answer();
    bit found;
    if (!read_answered) return;
    found = 1'b0;
    foreach (read_values[index]) begin
      if (read_values[index] == read_answer) found = 1'b1;
    end
    check(found, $sformatf("readback of tap %0d gave %0d", read_tap, read_answer));
    if (!found && debug) begin
      $display("  request slot %0d, now slot %0d head %0d, values %p plan %0d", read_start_slot,
               slots, head, read_values, plan_of(slots - 1));
    end
    read_answered = 1'b0;
  endfunction

  function automatic longint estimate(int s, int phase);
    longint sum;
    sum = 0;
    if (plan_of(s) != PlanFilter) return 0;
    for (int lag_index = 0; lag_index < EcSpan; lag_index++) begin
      sum += coef(2 * lag_index + phase) * history(s - 1 - latency - lag_index);
    end
    return sum;
  endfunction

  // decay(z) = z - ((z + 2^(A-1)) >>> A) - ((z + 2^(B-1)) >>> B), no B term for B = 0
  function automatic longint tail_decay(longint value);
    longint result;
    hek_tail_pole_t pole;
    pole = tail_pole(4'(model_pole));
    result = value - ((value + (longint'(1) <<< (pole.shift_a - 1))) >>> pole.shift_a);
    if (pole.shift_b != 0) begin
      result -= (value + (longint'(1) <<< (pole.shift_b - 1))) >>> pole.shift_b;
    end
    return result;
  endfunction

  function automatic longint sign_of(longint value);
    return value > 0 ? 1 : value < 0 ? -1 : 0;
  endfunction

  // QUIET entry: settings, and u warm from x[32255] to x[32766] of the PN run from the seed
  function automatic void tail_quiet_entry();
    logic [14:0] state;
    bit feedback;
    model_enable = cfg.tail_en;
    model_pole = int'(cfg.tail_pole);
    model_live = 1'b0;
    state = cfg.pn_seed;
    model_unit = 0;
    for (int m = 0; m < 32767; m++) begin
      feedback = (state[14] ^ state[13]) || state == 0;
      if (m >= 32255) begin
        model_unit = saturate(tail_decay(model_unit) + (feedback ? 65536 : -65536), 24);
      end
      state = {state[13:0], feedback};
    end
  endfunction

  function automatic longint tail_estimate(int phase);
    if (!model_live) return 0;
    return model_state[phase] >>> 8;
  endfunction

  // slot s of the attempt, applied when it ends
  function automatic void tail_finish(int s);
    int attempt;
    longint unit_before;
    hek_tail_pole_t pole;
    pole = tail_pole(4'(model_pole));
    attempt = slot_index[s] - latency;
    unit_before = model_unit;
    if (slot_phase[s] == PhProbe && slot_index[s] == 0) begin
      model_gain[0] = 0;
      model_gain[1] = 0;
      model_live = 1'b0;
    end

    // products of pair s - 1 in the window
    if (plan_of(s) == PlanCorrelate) begin
      longint v;
      v = saturate((model_unit + 512) >>> 10, 14);
      for (int phase = 0; phase < 2; phase++) begin
        longint product;
        product = longint'(slot_y[s-1][phase]) * v;
        model_sum[phase] = attempt == 98 ? product : saturate(model_sum[phase] + product, 32);
      end
    end

    // gain in slot L + 32867
    if (attempt == 32867 && slot_phase[s] == PhLoad && model_enable) begin
      for (int phase = 0; phase < 2; phase++) begin
        longint scaled;
        longint constant;
        longint gain;
        scaled = saturate((model_sum[phase] + 32768) >>> 16, 14);
        constant = load_const[phase];
        gain = ((scaled * longint'(pole.norm)) >>> 3) + 4 * constant
            - 2 * (constant >>> pole.shift_a);
        if (pole.shift_b != 0) gain -= 2 * (constant >>> pole.shift_b);
        model_gain[phase] = 4 * saturate(gain, 24);
      end
    end

    // u[s]
    if (slot_phase[s] inside {PhProbe, PhCorrelate, PhLoad, PhHold, PhConverge, PhData}
        && slot_index[s] >= 97 + latency) begin
      model_unit = saturate(
          tail_decay(model_unit) + longint'(history(s - 97 - latency)) * 65536, 24);
    end

    // t_p[L + 32870] from the product, then LMS and t_p[s + 1]
    if (attempt == 32870 && slot_phase[s] == PhLoad && model_enable) begin
      longint v;
      v = saturate((model_unit + 512) >>> 10, 14);
      for (int phase = 0; phase < 2; phase++) begin
        model_state[phase] = saturate(((model_gain[phase] >>> 2) * v) >>> 6, 28);
      end
      model_live = 1'b1;
    end
    if (model_live && attempt >= 32870) begin
      bit update;
      int shift;
      shift = int'(cfg.tail_step) < TailShiftSmallest ? int'(cfg.tail_step) : TailShiftSmallest;
      update = plan_of(s) == PlanFilter && plan_of(s - 1) == PlanFilter
          && (slot_phase[s-1] == PhConverge || slot_phase[s-1] == PhData)
          && !slot_freeze[s] && model_enable;
      for (int phase = 0; phase < 2; phase++) begin
        longint sigma;
        longint w;
        sigma = update ? sign_of(slot_res[s-1][phase]) * sign_of(unit_before) : 0;
        if (sigma != 0) tail_updates++;
        if (sigma != 0 && int'(cfg.tail_step) > TailShiftSmallest) tail_clamped_updates++;
        // a step of k_p that saturates leaves t_p without its correction
        begin
          longint gain_sum;
          gain_sum = model_gain[phase] + sigma * (longint'(1) <<< (TailShiftSmallest - shift));
          model_gain[phase] = saturate(gain_sum, 26);
          if (model_gain[phase] != gain_sum) begin
            sigma = 0;
            tail_saturations++;
          end
        end
        w = saturate(model_state[phase] + sigma * (model_unit >>> shift), 28);
        model_state[phase] = saturate(
            tail_decay(w) + longint'(history(s + 1 - 97 - latency)) * (model_gain[phase] >>> 2), 28);
      end
    end
  endfunction

  // compare every bank word with the model, at slot cycle 0 before the first shift
  task automatic check_banks(string when);
    int errors;
    errors = 0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int position = 0; position < BankDepth; position++) begin
        int tap;
        tap = BankDepth * lane + (head + position) % BankDepth;
        if (longint'($signed(u_lanes.bank_q[lane][position])) != word[tap]) begin
          if (errors < 4) begin
            $display("ERROR %s: tap %0d is %0d, expected %0d", when, tap,
                     $signed(u_lanes.bank_q[lane][position]), word[tap]);
          end
          errors++;
        end
      end
    end
    check(errors == 0, $sformatf("%s: %0d words differ", when, errors));
  endtask

  // sample of pair s, phase p: an echo of the TX symbols through echo_tap plus noise
  function automatic int make_sample(int s, int phase);
    longint value;
    value = longint'(dc_offset) + longint'(draw(41)) - 20;
    for (int lag_index = 0; lag_index < EcSpan; lag_index++) begin
      value += echo_tap[2*lag_index+phase] * history(s - 1 - latency - lag_index);
    end
    if (clip_planned) begin
      if (clip_marks.exists(2 * slot_index[s] + phase)) begin
        return clip_marks[2*slot_index[s]+phase] ? 2047 : -2048;
      end
      // one code short of full scale is no clip
      if (draw(40) == 0) return draw(2) == 0 ? 2046 : -2047;
    end else if (draw(200) == 0) begin
      value = draw(2) == 0 ? 4000 : -4000;
    end
    return int'(saturate(value, AdcWidth));
  endfunction

  // phase of the attempt by slot index
  function automatic hek_phase_e phase_of(int index, int filter_slots, int converge_slots);
    if (index < 96) return PhProbe;
    if (index < 32863) return PhCorrelate;
    if (index < latency + 32891 + filter_slots) return PhLoad;
    if (index < latency + 32891 + filter_slots + hold_slots) return PhHold;
    if (index < latency + 32891 + filter_slots + hold_slots + converge_slots) return PhConverge;
    return PhData;
  endfunction

  // one clock cycle: drive inputs, look at outputs, then let the edge come
  task automatic step(int cycle_in_slot, bit slot_start, bit strobe, bit strobe_phase);
    hek_sample_t next_sample;
    @(negedge clk);
    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
      flush_front();
    end else begin
      rst_n = 1'b1;
    end
    slot.slot_start = slot_start;
    slot.slot_cycle = 4'(cycle_in_slot > 15 ? 15 : cycle_in_slot);
    slot.strobe = strobe;
    slot.phase = strobe_phase;
    resid = resid_next;
    #1;
    cycle_count++;

    // echo estimates, checked in phase order
    if (echo.valid) begin
      longint expected;
      check(echo_expected[echo.phase].size() > 0, "echo estimate without a slot");
      if (echo_expected[echo.phase].size() > 0) begin
        expected = echo_expected[echo.phase].pop_front();
        check(longint'(echo.value) == expected, $sformatf(
              "est phase %0d is %0d, expected %0d (slot %0d)",
              echo.phase,
              $signed(
                  echo.value
              ),
              expected,
              slots - 1
              ));
        echo_queue[echo.phase].push_back(longint'(echo.value));
      end
    end

    // status events
    if (status.loaded) begin
      loaded_slot = slots - 1;
      check(dc_seed.valid, "dc seed valid with the load pulse");
      seed_seen = longint'(dc_seed.value);
    end
    if (tdr_check_next) begin
      tdr_lag_seen   = int'(status.tdr_lag);
      tdr_amp_seen   = longint'(status.tdr_amplitude);
      tdr_check_next = 1'b0;
      tdr_seen_valid = 1'b1;
      compare_tdr();
    end
    if (status.tdr_done) begin
      tdr_slot = slots - 1;
      tdr_check_next = 1'b1;
    end

    // readback response, its value checked once the model has finished this slot
    if (coef_rsp.valid) begin
      int waited;
      check(read_busy, "readback response without a request");
      if (stopped) begin
        waited = cycle_count - read_start_cycle;
        check(waited <= stopped_bound, $sformatf(
              "readback took %0d cycles with strobes stopped", waited));
      end else begin
        waited = slots - read_start_slot;
        check(waited <= ReadBoundSlots, $sformatf("readback took %0d slots", waited));
      end
      if (waited > read_worst) read_worst = waited;
      read_answer = longint'(coef_rsp.data);
      read_answered = read_check_value;
      read_busy = 1'b0;
      read_done++;
    end

    // front-end stand-in: a residual one cycle after both sample and estimate are there
    resid_next = '0;
    if (sample_queue_y.size() > 0) begin
      int phase;
      phase = sample_queue_phase[0];
      if (echo_queue[phase].size() > 0) begin
        longint value;
        int pair;
        value = saturate(256 * longint'(sample_queue_y[0]) - echo_queue[phase].pop_front(), 22);
        pair = sample_queue_slot[0];
        slot_res[pair][phase] = value;
        resid_next.valid = 1'b1;
        resid_next.phase = 1'(phase);
        resid_next.pair_phase = slot_phase[pair];
        resid_next.value = ResidWidth'(value);
        void'(sample_queue_y.pop_front());
        void'(sample_queue_phase.pop_front());
        void'(sample_queue_slot.pop_front());
      end
    end
    @(posedge clk);
    #1;
    tx = '0;
    coef_req = '0;
    next_sample = '0;
    if (strobe && !front_muted) begin
      next_sample.valid = 1'b1;
      next_sample.phase = strobe_phase;
      next_sample.data = AdcWidth'(slot_y[slots-1][strobe_phase]);
      next_sample.clip = slot_y[slots-1][strobe_phase] == -2048
          || slot_y[slots-1][strobe_phase] == 2047;
      next_sample.pair_phase = slot_phase[slots-1];
      sample_queue_y.push_back(slot_y[slots-1][strobe_phase]);
      sample_queue_phase.push_back(int'(strobe_phase));
      sample_queue_slot.push_back(slots - 1);
    end
    sample = next_sample;
  endtask

  // The reset drops every pending estimate, residual and readback, the phase machine
  // returns to IDLE, and the banks are cleared with the head back at word 0.
  function automatic void flush_front();
    model_live = 1'b0;
    model_gain[0] = 0;
    model_gain[1] = 0;
    for (int tap = 0; tap < NumEcTaps; tap++) word[tap] = 0;
    head = 0;
    sample_queue_y.delete();
    sample_queue_phase.delete();
    sample_queue_slot.delete();
    for (int phase = 0; phase < 2; phase++) begin
      echo_queue[phase].delete();
      echo_expected[phase].delete();
    end
    resid_next = '0;
    read_busy = 1'b0;
    read_answered = 1'b0;
    slot_phase[slots-1] = PhIdle;
    ctl.phase = PhIdle;
    ctl.slot_index = '0;
    front_muted = 1'b1;
  endfunction

  task automatic request_read(int tap, bit check_value);
    coef_req.start = 1'b1;
    coef_req.bank = BankEc;
    coef_req.index = 8'(tap);
    read_busy = 1'b1;
    read_answered = 1'b0;
    read_tap = tap;
    read_start_slot = slots;
    read_start_cycle = cycle_count + 1;
    read_check_value = check_value;
    read_values.delete();
    read_values.push_back(coef(tap));
  endtask

  // one slot of the given length with the slot index and phase the attempt has there
  task automatic run_slot(int index, hek_phase_e phase, int length, bit allow_read, bit read_value);
    int s;
    int strobe0;
    s = slots;
    if (s >= MaxSlots) $fatal(1, "the slot record is full");
    slot_index[s] = index;
    slot_phase[s] = phase;
    slot_len[s] = length;
    slot_freeze[s] = cfg.ec_freeze;
    if (s > 0) begin
      finish_slot(s - 1);
      tail_finish(s - 1);
      check(longint'(tail_gain.k0) == model_gain[0] >>> 10
            && longint'(tail_gain.k1) == model_gain[1] >>> 10, $sformatf(
            "tail gains %0d %0d, expected %0d %0d (slot %0d)",
            tail_gain.k0,
            tail_gain.k1,
            model_gain[0] >>> 10,
            model_gain[1] >>> 10,
            s - 1
            ));
      for (int phase = 0; phase < 2; phase++) begin
        check(longint'(u_ectail.gain_q[phase]) == model_gain[phase], $sformatf(
              "tail k_%0d is %0d, expected %0d (slot %0d)", phase, u_ectail.gain_q[phase],
              model_gain[phase], s - 1));
      end
      tail_checks++;
      // u once it runs from slots, and t_p once it is set
      if (slot_index[s-1] >= 96 + latency && slot_phase[s-1] != PhIdle && slot_phase[s-1] != PhQuiet) begin
        check(longint'(u_ectail.unit_q) == model_unit, $sformatf(
              "tail u is %0d, expected %0d (slot %0d)", u_ectail.unit_q, model_unit, s - 1));
      end
      if (model_live && slot_index[s-1] - latency >= 32872) begin
        for (int phase = 0; phase < 2; phase++) begin
          check(longint'($signed(u_ectail.wide_q[phase][TailStateWidth-1:0])) == model_state[phase],
                $sformatf("tail t_%0d is %0d, expected %0d (slot %0d)", phase, $signed(
                          u_ectail.wide_q[phase][TailStateWidth-1:0]), model_state[phase], s - 1));
        end
      end
    end
    check_read_answer();
    front_muted = 1'b0;
    slots++;

    // TX symbol of the slot
    case (phase)
      PhProbe, PhCorrelate, PhLoad: slot_x[s] = draw(2) == 0 ? 1 : -1;
      PhConverge, PhData: slot_x[s] = draw(3) - 1;
      default: slot_x[s] = 0;
    endcase
    slot_y[s][0] = make_sample(s, 0);
    slot_y[s][1] = make_sample(s, 1);
    for (int phase = 0; phase < 2; phase++) begin
      echo_expected[phase].push_back(estimate(s, phase) + (plan_of(
                                     s) == PlanFilter ? tail_estimate(phase) : 0));
    end

    ctl.phase = phase;
    ctl.slot_index = SlotIndexWidth'(index);
    ctl.attempt_start = phase == PhProbe && index == 0;
    ctl.quiet_entry = quiet_entry_next;
    if (quiet_entry_next) tail_quiet_entry();
    quiet_entry_next = 1'b0;
    ctl.converge_start = phase == PhConverge && converge_slot == s;
    if (ctl.attempt_start) head = 0;
    if (plan_of(s) == PlanFilter && plan_of(s - 1) != PlanFilter) begin
      check(status.clip_over == (clip_count > cfg.clip_limit), $sformatf(
            "clip over is %0d with %0d clips and a limit of %0d",
            status.clip_over,
            clip_count,
            cfg.clip_limit
            ));
      clip_checks++;
    end

    case (length)
      9: strobe0 = 3 + draw(2);
      10: strobe0 = 3 + draw(3);
      default: strobe0 = 4 + draw(2);
    endcase
    for (int cycle = 0; cycle < length; cycle++) begin
      if (cycle == 0 && (plan_of(
              s
          ) == PlanSum || plan_of(
              s - 1
          ) == PlanLoad || ((s % 97 == 0 || debug) && plan_of(
              s
          ) == PlanFilter))) begin
        #2;
        check_banks($sformatf("slot %0d", s));
      end
      if (cycle == 2) begin
        tx.valid  = 1'b1;
        tx.symbol = hek_sym_t'(slot_x[s]);
      end
      if (s == reset_slot && cycle == reset_cycle) reset_cycles = 2;
      if (s == reset_slot && cycle == reset_cycle + 2) request_read(draw(NumEcTaps), 1'b1);
      if (allow_read && !read_busy && cycle > 0 && draw(40) == 0) begin
        request_read(draw(NumEcTaps), read_value);
      end
      step(cycle, cycle == 0, cycle == strobe0 || cycle == length - 1, cycle == length - 1);
      ctl.attempt_start  = 1'b0;
      ctl.quiet_entry    = 1'b0;
      ctl.converge_start = 1'b0;
    end
  endtask

  function automatic int pick_length();
    int roll;
    roll = draw(10);
    if (roll < 3) return 9;
    if (roll < 5) return 11;
    return 10;
  endfunction

  // one training attempt from PROBE, with the correlation window cut short unless window is 0
  task automatic run_attempt(int filter_slots, int converge_slots, int data_slots);
    int index;
    int last;
    bit reads_defined;
    index = 0;
    reads_defined = 1'b0;
    last = latency + 32891 + filter_slots + hold_slots + converge_slots + data_slots;
    converge_slot = -1;

    // QUIET first, whose entry samples the tail's settings and PN_SEED
    cfg.tail_en = tail_on && (tail_step_next >= 0 || draw(5) != 0);
    cfg.tail_pole = 4'(draw(16));
    cfg.tail_step = tail_step_next >= 0 ? 5'(tail_step_next) : 5'(draw(32));
    tail_step_next = -1;
    cfg.pn_seed = draw(4) == 0 ? '0 : 15'(draw(32768));
    quiet_entry_next = 1'b1;
    for (int slot_number = 0; slot_number < QuietSlots; slot_number++) begin
      run_slot(0, PhQuiet, pick_length(), 1'b0, 1'b0);
    end

    // a reset ends the attempt, as the phase machine returns to IDLE
    while (index < last && !(reset_slot >= 0 && slots > reset_slot)) begin
      hek_phase_e phase;
      phase = phase_of(index, filter_slots, converge_slots);
      if (phase == PhConverge && converge_slot < 0) converge_slot = slots;
      if (phase == PhData && index % 50 == 0) begin
        cfg.ec_freeze = draw(3) == 0;
      end
      if (phase == PhConverge) cfg.ec_freeze = 1'b0;
      run_slot(index, phase, pick_length(), 1'b1, reads_defined);
      if (plan_of(slots - 1) == PlanCorrelate) reads_defined = 1'b1;
      if (window > 0 && index == latency + 98 + window) begin
        index = latency + 32864 - 2;
      end else begin
        index++;
      end
    end
    cfg.ec_freeze = 1'b0;
  endtask

  // A short attempt whose window holds exactly `clips` clipped samples, with CLIP_LIMIT at
  // `limit`. Clips just before and just after the window must not count.
  task automatic run_clip_attempt(int clips, int limit);
    int pairs[$];
    int order[$];
    int marked;
    int checks_before;
    for (int pair = latency + 97; pair <= latency + 98 + window; pair++) pairs.push_back(pair);
    pairs.push_back(latency + 32862);
    pairs.push_back(latency + 32863);
    clip_marks.delete();
    foreach (pairs[index]) begin
      order.push_back(2 * pairs[index]);
      order.push_back(2 * pairs[index] + 1);
    end
    if (clips > order.size()) $fatal(1, "%0d clips do not fit the window", clips);

    // first and last sample of the window first, the rest at random
    for (int index = order.size() - 1; index > 0; index--) begin
      int other;
      int held;
      other = draw(index + 1);
      held = order[index];
      order[index] = order[other];
      order[other] = held;
    end
    order.push_front(2 * (latency + 32863) + 1);
    order.push_front(2 * (latency + 97));
    marked = 0;
    foreach (order[index]) begin
      if (marked < clips && !clip_marks.exists(order[index])) begin
        clip_marks[order[index]] = draw(2) == 0;
        marked++;
      end
    end
    clip_marks[2*(latency+96)] = 1'b1;
    clip_marks[2*(latency+96)+1] = 1'b0;
    clip_marks[2*(latency+32864)] = 1'b0;
    clip_marks[2*(latency+32864)+1] = 1'b1;

    cfg.clip_limit = 16'(limit);
    clip_planned = 1'b1;
    checks_before = clip_checks;
    for (int index = 0; index < 2; index++) run_slot(0, PhIdle, pick_length(), 1'b0, 1'b0);
    run_attempt(1, 0, 0);
    check(clip_checks == checks_before + 1, "clip count checked in the attempt");
    check(clip_count == clips, $sformatf("%0d clips in the window, planned %0d", clip_count, clips
          ));
    clip_planned = 1'b0;
  endtask

  // wait for an outstanding readback, then stop the strobes and read more
  task automatic run_stopped(int reads);
    int cycle;
    cycle = 0;
    while (read_busy && cycle < 400) begin
      step(10 + cycle, 1'b0, 1'b0, 1'b0);
      cycle++;
    end
    check(!read_busy, "readback finished before the strobes stop");
    if (slots > 0) finish_slot(slots - 1);
    check_read_answer();
    stopped = 1'b1;
    for (int read = 0; read < reads; read++) begin
      request_read(draw(NumEcTaps), 1'b1);
      cycle = 0;
      while (read_busy && cycle < 100) begin
        step(15, 1'b0, 1'b0, 1'b0);
        cycle++;
      end
      check(!read_busy, "readback with strobes stopped");
      check_read_answer();
      step(15, 1'b0, 1'b0, 1'b0);
    end
    stopped = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 1;
    if (!$value$plusargs("window=%d", window)) window = 300;
    if (!$value$plusargs("dc=%d", dc_offset)) dc_offset = 0;
    if (!$value$plusargs("debug=%d", debug)) debug = 1'b0;
    if (!$value$plusargs("tail=%d", tail_on)) tail_on = 1'b1;
    passed = 0;
    hold_slots = 0;
    failed = 0;
    slots = 0;
    head = 0;
    cycle_count = 0;
    read_busy = 1'b0;
    read_done = 0;
    read_answered = 1'b0;
    read_worst = 0;
    stopped = 1'b0;
    stopped_bound = StoppedBoundCycles;
    tdr_check_next = 1'b0;
    reset_cycles = 0;
    front_muted = 1'b0;
    reset_slot = -1;
    reset_cycle = 0;
    tdr_seen_valid = 1'b0;
    tdr_expected_valid = 1'b0;
    loaded_slot = -1;
    tdr_slot = -1;
    clip_planned = 1'b0;
    clip_checks = 0;
    model_live = 1'b0;
    model_enable = 1'b0;
    model_pole = 0;
    model_unit = 0;
    model_gain[0] = 0;
    model_gain[1] = 0;
    tail_checks = 0;
    tail_updates = 0;
    tail_saturations = 0;
    tail_clamped_updates = 0;
    tail_step_next = -1;
    quiet_entry_next = 1'b0;
    for (int tap = 0; tap < NumEcTaps; tap++) word[tap] = 0;
    for (int tap = 0; tap < 2 * EcSpan; tap++) begin
      echo_tap[tap] = tap < 12 ? 14 - tap : 0;
    end
    echo_tap[2*60+1] = -9;

    cfg = CfgReset;
    cfg.conv_latency = LatencyWidth'(latency);
    cfg.tdr_start = 8'(16 + draw(16));
    cfg.clip_limit = 16'(draw(8));
    cfg.ec_gears.g0 = '{dur: 4'd3, shift: 4'd6};
    cfg.ec_gears.g1 = '{dur: 4'd4, shift: 4'd12};
    cfg.ec_gears.g2 = '{dur: 4'd5, shift: 4'd15};
    cfg.check_shift = 4'd1;
    cfg.tail_en = tail_on;
    ctl = '0;
    ctl.conv_latency = LatencyWidth'(latency);
    ctl.phase = PhIdle;
    slot = '0;
    tx = '0;
    sample = '0;
    resid = '0;
    resid_next = '0;
    coef_req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a readback straight after reset, with no slot seen yet, returns the cleared word
    stopped = 1'b1;
    stopped_bound = ClearBoundCycles;
    request_read(5, 1'b1);
    run_stopped(0);
    stopped_bound = StoppedBoundCycles;
    check_banks("after the clear at reset");

    // a few idle slots, then the attempt
    for (int index = 0; index < 4; index++) begin
      run_slot(0, PhIdle, pick_length(), 1'b0, 1'b0);
    end
    // The long attempt runs the tail with a coarse step, which moves k_p by whole LSB, and
    // the third one with a step above 18, which must act as 18.
    hold_slots = 9;
    tail_step_next = draw(3);
    run_attempt(60, 40, 500);
    hold_slots = 0;
    run_slot(0, PhIdle, 10, 1'b0, 1'b0);
    check_banks("end of the attempt");
    run_stopped(16);

    // a second attempt at another latency, cut by a reset in the middle of a filter pass,
    // with a readback of a cleared word in the first cycle after the reset
    latency = (latency + 3) % 8;
    cfg.conv_latency = LatencyWidth'(latency);
    ctl.conv_latency = LatencyWidth'(latency);
    cfg.tdr_start = 8'(draw(40));
    for (int index = 0; index < 3; index++) run_slot(0, PhIdle, pick_length(), 1'b0, 1'b0);
    reset_slot  = slots + 32891 + latency + 30 - (window > 0 ? 32864 - 2 - 99 - window : 0);
    reset_cycle = 1 + draw(6);
    run_attempt(20, 10, 20);
    check(reset_slot < slots, "the reset landed inside the second attempt");
    reset_slot = -1;
    for (int index = 0; index < 3; index++) run_slot(0, PhIdle, pick_length(), 1'b0, 1'b0);
    run_stopped(0);

    // a third attempt after the reset must come out exact again
    latency = (latency + 2) % 8;
    cfg.conv_latency = LatencyWidth'(latency);
    ctl.conv_latency = LatencyWidth'(latency);
    hold_slots = 3;
    tail_step_next = 19 + draw(13);
    run_attempt(30, 20, 60);
    hold_slots = 0;
    run_slot(0, PhIdle, 10, 1'b0, 1'b0);
    check_banks("end of the third attempt");
    run_stopped(4);

    // clip count below, at and above CLIP_LIMIT, in short windows
    begin
      int saved_window;
      int clips;
      saved_window = window;
      window = 160;
      run_clip_attempt(0, 0);
      run_clip_attempt(1, 0);
      run_clip_attempt(1, 1);
      for (int size = 0; size < 2; size++) begin
        clips = size == 0 ? 2 + draw(20) : 257 + draw(60);
        run_clip_attempt(clips, clips - 1);
        run_clip_attempt(clips, clips);
        run_clip_attempt(clips, clips + 1);
      end
      window = saved_window;
    end
    run_slot(0, PhIdle, 10, 1'b0, 1'b0);
    check_banks("end of the clip attempts");
    check(clip_checks >= 12, $sformatf("%0d clip checks", clip_checks));

    $display("ec: readbacks %0d, worst wait %0d slots", read_done, read_worst);
    $display("ec: tail gains checked in %0d slots, %0d LMS steps, %0d of them saturated",
             tail_checks, tail_updates, tail_saturations);
    $display("ec: %0d LMS steps with TAIL_STEP above %0d", tail_clamped_updates,
             TailShiftSmallest);
    check(!tail_on || tail_updates > 0, "the tail's LMS took steps");
    check(!tail_on || tail_clamped_updates > 0, "the tail's LMS took steps above 18");
    $display("ec: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "ec unit test failed");
    $finish;
  end


  // cycle watchdog: a run that outlasts it has hung
  localparam int unsigned WatchdogCycles = 50000000;
  int unsigned watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles)
      $fatal(1, "watchdog: no verdict after %0d cycles", WatchdogCycles);
  end

endmodule
