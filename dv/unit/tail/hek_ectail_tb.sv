// Unit testbench of hek_ectail against a reference of the echo tail written from the specification.
// Its ports are driven as hek_probe, hek_ecctl, hek_rxfront and hek_ffe drive them in hek_top:
// a slot starts in the cycle after a phase-1 strobe and ctl_i changes there, except quiet_entry,
// which pulses in the cycle before QUIET while cfg_i still holds the attempt's settings. In slot s
// tail_ctl_i holds x[s - 97 - L] and x[s - 96 - L] in cycles 0 to 7 and those of slot s + 1 from
// cycle 8, the window flags of pair s - 1 from cycle 1, and that pair's raw samples in cycles 1
// and 2. C_0 and C_1 change in cycles 8 and 9 of the sum pass, loaded_i pulses in cycle 7 of an
// uncut load pass, res[n][0] comes after cycle 3 of slot n and res[n][1] in cycles 0 to 2 of slot
// n + 1, and the FFE's sum of a valid request comes in the next cycle and holds until the next
// request or CONVERGE. gain_o must show k_p from the first cycle of the slot after the one that
// set it, and start_o t_0[n] >>> 8 in cycle 0 and t_1[n] >>> 8 in cycle 1 of filter slot n, where
// hek_lanes starts its accumulators.
`timescale 1ns / 1ps

module hek_ectail_tb;
  import hek_pkg::*;
  import hek_ec_pkg::*;

  // tail formats: u Q8.16, v Q8.6, k_p Q7.18, t_p Q11.16, est and HEK_TAIL_GAIN with 8 fraction bits
  localparam int UnitWidth = 24;
  localparam int UnitFrac = 16;
  localparam int VWidth = 14;
  localparam int VFrac = 6;
  localparam int ProductSumWidth = 32;
  localparam int ScaledWidth = 14;
  localparam int ScaledShift = 16;
  localparam int NormShift = 3;
  localparam int GainWidth = 26;
  localparam int GainFrac = 18;
  localparam int LoadGainWidth = 24;
  localparam int StateWidth = 28;
  localparam int StateFrac = 16;
  localparam int ReadFrac = 8;
  localparam int VShift = UnitFrac - VFrac;
  localparam int LoadShift = GainWidth - LoadGainWidth;
  localparam int GainDrop = GainFrac - StateFrac;
  localparam int StateFirstShift = GainFrac - GainDrop + VFrac - StateFrac;
  localparam int GainReadLsb = GainFrac - ReadFrac;
  localparam int StartLsb = StateFrac - ReadFrac;
  localparam int StepWidth = TailStepWidth;
  localparam int StepMax = GainFrac;
  localparam int ConstWidth = LoadConstWidth;

  // schedule of an attempt, in slots after the converter latency L
  localparam int PeriodLength = 32767;
  localparam int WarmSymbols = 512;
  localparam int LeadIn = 96;
  localparam int WarmSlot = 96;
  localparam int WindowFirst = 97;
  localparam int WindowLast = 32863;
  localparam int SumSlot = 32865;
  localparam int LoadSlot = 32866;
  localparam int GainSlot = 32867;
  localparam int StateSlot = 32870;
  localparam int FilterSlot = 32891;
  localparam int QuietMinSlots = 66;
  localparam int LmsCycle = 3;
  localparam int LoadedCycle = 7;
  localparam int PassLastCycle = 7;

  // A, B and NORM of each POLE
  localparam int PoleA[16] = '{4, 5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 8, 8, 9, 9};
  localparam int PoleB[16] = '{0, 6, 7, 8, 0, 7, 8, 9, 0, 8, 9, 0, 9, 0, 10, 0};
  localparam int PoleNorm[16] = '{
      1984, 1500, 1255, 1132, 1008, 759, 634, 571, 508, 382, 318, 255, 191, 128, 96, 64
  };

  localparam longint WatchdogCycles = 40_000_000;

  // raw samples of the window, PCS symbols and residuals
  typedef enum int {
    SampleNoise,
    SampleFull,
    SampleSteer
  } sample_mode_e;

  typedef enum int {
    SymbolRandom,
    SymbolRuns
  } symbol_mode_e;

  typedef enum int {
    ResidRandom,
    ResidPush
  } resid_mode_e;

  // TAIL_STEP in slot cycle 3: any value, mostly 0 to 2, or 16 to 31
  typedef enum int {
    StepAny,
    StepCoarse,
    StepFine
  } step_mode_e;

  // how an attempt ends
  typedef enum int {
    EndStop,
    EndRetrain,
    EndStrobeLoss,
    EndStopBetween,
    EndStartBetween
  } end_mode_e;

  typedef struct {
    int latency;
    int pole;
    bit enable;
    logic [14:0] pn_seed;
    bit role;
    int window;
    int load_slots;
    int hold_slots;
    int converge_slots;
    int data_slots;
    sample_mode_e samples;
    longint steer_target;
    symbol_mode_e symbols;
    resid_mode_e resid;
    step_mode_e steps;
    int cut_at;
    int cut_length;
    int reset_at;
    int start_at;
    end_mode_e ending;
    bit reenter_quiet;
  } attempt_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bit reset_release = 1'b0;

  hek_slot_t slot;
  hek_ctl_t ctl;
  hek_cfg_t cfg;
  hek_tail_ctl_t tail_ctl;
  hek_resid_t resid;
  logic loaded;
  logic signed [MulSumWidth-1:0] mul_sum = '0;
  hek_mul_req_t mul_req;
  hek_tail_start_t start;
  hek_tail_gain_t gain;

  always #5 clk = ~clk;

  hek_ectail u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .ctl_i     (ctl),
      .cfg_i     (cfg),
      .tail_ctl_i(tail_ctl),
      .resid_i   (resid),
      .loaded_i  (loaded),
      .mul_sum_i (mul_sum),
      .mul_req_o (mul_req),
      .start_o   (start),
      .gain_o    (gain)
  );

  // run settings and results
  int seed;
  bit debug;
  int passed = 0;
  int failed = 0;
  longint cycle_count = 0;

  // The FFE's sum of a valid request, from the next cycle until the next request. Its product
  // register has no reset and takes the FFE's own products in CONVERGE and DATA, so there
  // and through a reset it holds any value.
  function automatic logic signed [MulSumWidth-1:0] ffe_sum();
    logic [MulSumWidth-1:0] value;
    value = MulSumWidth'($urandom);
    // Half the values are near full scale with bits 16 to 13 at 0111 or 1000, which the
    // tail's product steps would shift to the top of their adder.
    if ($urandom_range(1) == 0) begin
      value[MulSumWidth-2:MulSumWidth-4] = {3{!value[MulSumWidth-1]}};
      value[16:13] = value[MulSumWidth-1] ? 4'b1000 : 4'b0111;
    end
    return $signed(value);
  endfunction

  always @(posedge clk) begin
    if (mul_req.valid) begin
      mul_sum <= MulSumWidth'(longint'(mul_req.a1) * longint'(mul_req.b1)
                              + longint'(mul_req.a0) * longint'(mul_req.b0));
    end else if (!rst_n || ctl.phase inside {PhConverge, PhData}) begin
      mul_sum <= ffe_sum();
    end
  end

  // assertions at the ports
  a_no_loan_in_eq :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_req.valid |-> !(ctl.phase inside {PhConverge, PhData}))
  else $error("multiplier request while the FFE runs (phase %0d)", ctl.phase);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mul_req.valid, gain}))
  else $error("unknown request valid or gain");

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !mul_req.valid && gain == '0)
  else $error("request or gain during reset");

  // ---------------------------------------------------------------------------------------------
  // reference arithmetic

  function automatic int draw(int range);
    seed = seed * 1103515245 + 12345;
    return ((seed >>> 8) & 32'h7fffff) % range;
  endfunction

  function automatic longint draw_signed(int width);
    longint value;
    value = (longint'(draw(1 << 15)) << 15) | longint'(draw(1 << 15));
    value = value & ((longint'(1) <<< width) - 1);
    if (value >= (longint'(1) <<< (width - 1))) value -= longint'(1) <<< width;
    return value;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint limit;
    limit = longint'(1) <<< (width - 1);
    if (value > limit - 1) return limit - 1;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint sign_of(longint value);
    return value > 0 ? 1 : value < 0 ? -1 : 0;
  endfunction

  function automatic longint decay(longint value, int pole);
    longint result;
    int a;
    int b;
    a = PoleA[pole];
    b = PoleB[pole];
    result = value - ((value + (longint'(1) <<< (a - 1))) >>> a);
    if (b != 0) result -= (value + (longint'(1) <<< (b - 1))) >>> b;
    return result;
  endfunction

  function automatic longint unit_next(longint unit, int symbol, int pole);
    return saturate(decay(unit, pole) + longint'(symbol) * (longint'(1) <<< UnitFrac), UnitWidth);
  endfunction

  function automatic longint v_of(longint unit);
    return saturate((unit + (longint'(1) <<< (VShift - 1))) >>> VShift, VWidth);
  endfunction

  function automatic bit pn_feedback(logic [14:0] state);
    return (state[14] ^ state[13]) || state == '0;
  endfunction

  // u at slot L + 96: the last 512 symbols of the period that starts with x[0]
  function automatic longint warm_unit(logic [14:0] pn_seed, int pole);
    logic [14:0] state;
    bit feedback;
    longint unit;
    state = pn_seed;
    unit = 0;
    for (int m = 0; m < PeriodLength; m++) begin
      feedback = pn_feedback(state);
      if (m >= PeriodLength - WarmSymbols) unit = unit_next(unit, feedback ? 1 : -1, pole);
      state = {state[13:0], feedback};
    end
    return unit;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // reference state

  // Settings taken at QUIET entry, which the model uses from the next attempt start. The
  // slot in which START takes effect still runs with the settings of its own attempt.
  int model_latency = 1;
  int model_pole = 0;
  bit model_on = 1'b0;
  logic [14:0] model_seed = '0;
  bit model_role = 1'b0;
  longint model_warm = 0;
  int ctl_latency = 1;
  int taken_latency = 1;
  int taken_pole = 0;
  bit taken_on = 1'b0;
  logic [14:0] taken_seed = '0;
  longint taken_warm = 0;

  bit attempt_on = 1'b0;
  longint unit = 0;
  longint unit_prev = 0;
  longint product_sum[2];
  longint gain_k[2];
  longint gain_shown_old[2];
  longint state[2];
  longint carry[2];
  longint gain_next[2];
  longint carry_next[2];
  longint load_const[2];
  bit state_valid = 1'b0;
  bit pending = 1'b0;
  int pending_step = 0;
  bit gain_undefined = 1'b0;
  logic [14:0] pn_state = '0;

  // slot timing as the probe derives it
  int slot_no = -1;
  int slot_cycle = 0;
  bit pair_bit = 1'b0;
  bit phase1_last = 1'b0;
  int index_counter = 16'hFFFF;
  int index_plan = -1;
  hek_phase_e phase_plan = PhIdle;
  bit quiet_now = 1'b0;
  bit quiet_was = 1'b0;
  bit restart_pairing = 1'b0;

  // the slot that runs and the one before it
  bit have_slot = 1'b0;
  int cur_index = 0;
  hek_phase_e cur_phase = PhIdle;
  bit cur_in_attempt = 1'b0;
  bit cur_cut = 1'b0;
  bit cur_cut_planned = 1'b0;
  bit cur_window = 1'b0;
  bit cur_first_cycle = 1'b0;
  int prev_index = 0;
  hek_phase_e prev_phase = PhIdle;
  bit prev_in_attempt = 1'b0;
  bit prev_cut = 1'b0;
  int x_hist[$];
  int y_cur[2];
  int y_prev[2];
  longint res_cur[2];
  longint res_prev[2];
  hek_phase_e pair_phase_cur = PhIdle;
  hek_phase_e pair_phase_prev = PhIdle;
  bit load1_due = 1'b0;
  longint load1_value = 0;

  // residual deliveries, by absolute cycle
  typedef struct {
    longint due;
    bit phase;
    hek_phase_e pair_phase;
    longint value;
  } delivery_t;
  delivery_t deliveries[$];

  // window products seen in the slot
  longint window_seen;
  int window_requests;

  // per-slot readings of EC_FREEZE and TAIL_STEP before, in and after slot cycle 3
  bit freeze_value[3];
  int step_value[3];

  // attempt-level stimulus
  sample_mode_e sample_mode = SampleNoise;
  longint steer_target = 0;
  symbol_mode_e symbol_mode = SymbolRandom;
  resid_mode_e resid_mode = ResidRandom;
  step_mode_e step_mode = StepAny;
  int run_symbol = 1;
  int run_left = 0;
  int push_sign = 1;

  // what the run reached
  int checks_gain = 0;
  int checks_start = 0;
  int checks_window = 0;
  int count_loads = 0;
  int count_sum_saturated = 0;
  int count_scaled_saturated = 0;
  int count_scaled_only = 0;
  int count_gain_saturated_at_load = 0;
  int count_state_first = 0;
  int count_state_saturated = 0;
  int count_unit_saturated = 0;
  int count_sigma[3];
  int count_step_used[1 << StepWidth];
  int count_fine_reads = 0;
  int count_clipped = 0;
  int count_clipped_high = 0;
  int count_clipped_low = 0;
  int count_held_high = 0;
  int count_held_low = 0;
  int count_lands = 0;
  int count_dropped = 0;
  int count_freeze_skip = 0;
  int count_freeze_only_at = 0;
  int count_run_only_at = 0;
  int count_step_differs = 0;
  int count_late_lands = 0;
  int count_undefined = 0;
  int count_attempts = 0;
  int count_pole_loaded[16];
  int count_seed_zero = 0;
  int count_old_gain_at_start = 0;
  int count_start_in_window = 0;
  int count_stale_products = 0;

  `define CHECK(cond, message) \
    if (cond) begin \
      passed++; \
    end else begin \
      failed++; \
      if (failed <= 30 || debug) $display("ERROR at %0t (slot %0d index %0d cycle %0d): %s", \
          $time, slot_no, cur_index, slot_cycle, $sformatf message); \
    end

  function automatic int x_of(int number);
    if (number < 0 || number >= x_hist.size()) return 0;
    return x_hist[number];
  endfunction

  function automatic bit is_attempt_phase(hek_phase_e phase);
    return phase inside {PhProbe, PhCorrelate, PhLoad, PhHold, PhConverge, PhData};
  endfunction

  function automatic bit is_filter(hek_phase_e phase, int index);
    return phase inside {PhLoad, PhHold, PhConverge, PhData} && index - model_latency >= FilterSlot;
  endfunction

  function automatic longint load_gain(longint sum, longint constant, int phase);
    longint scaled;
    longint result;
    int a;
    int b;
    a = PoleA[model_pole];
    b = PoleB[model_pole];
    scaled = saturate((sum + (longint'(1) <<< (ScaledShift - 1))) >>> ScaledShift, ScaledWidth);
    if (scaled != (sum + (longint'(1) <<< (ScaledShift - 1))) >>> ScaledShift) begin
      count_scaled_saturated++;
      if (sum != -(longint'(1) <<< (ProductSumWidth - 1))
          && sum != (longint'(1) <<< (ProductSumWidth - 1)) - 1) begin
        count_scaled_only++;
      end
    end
    result = ((scaled * longint'(PoleNorm[model_pole])) >>> NormShift) + 4 * constant
        - 2 * (constant >>> a);
    if (b != 0) result -= 2 * (constant >>> b);
    if (result != saturate(result, LoadGainWidth)) count_gain_saturated_at_load++;
    result = saturate(result, LoadGainWidth) <<< LoadShift;
    if (debug) $display("gain %0d: P %0d K %0d C %0d k %0d", phase, sum, scaled, constant, result);
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // slot starts

  function automatic int pcs_symbol();
    if (symbol_mode == SymbolRuns) begin
      if (run_left == 0) begin
        run_symbol = draw(2) == 0 ? 1 : -1;
        run_left = 150 + draw(250);
      end
      run_left--;
      return run_symbol;
    end
    return draw(3) - 1;
  endfunction

  function automatic longint pick_residual(int phase);
    longint magnitude;
    int roll;
    roll = draw(20);
    if (roll < 2) return 0;
    magnitude = roll < 4 ? (longint'(1) <<< (ResidWidth - 1)) - 1 : longint'(1 + draw(1 << 20));
    if (resid_mode == ResidPush) begin
      // steer sigma: phase 0 up and phase 1 down while push_sign is 1
      return (phase == 0 ? push_sign : -push_sign) * (unit < 0 ? -1 : 1) * magnitude;
    end
    if (roll == 4) return -(longint'(1) <<< (ResidWidth - 1));
    return draw(2) == 0 ? magnitude : -magnitude;
  endfunction

  function automatic int pick_sample(int phase);
    longint v;
    longint target;
    int direction;
    case (sample_mode)
      SampleFull: begin
        // the sample follows v, so the product sum runs into its limit
        v = v_of(unit);
        direction = (phase == 0 ? 1 : -1) * (v < 0 ? -1 : 1);
        return direction > 0 ? 2047 : -2048;
      end
      SampleSteer: begin
        // grow the product sum towards a level that saturates K_p but not P_p
        v = v_of(unit);
        target = phase == 0 ? steer_target : -steer_target;
        if ((target > 0 && product_sum[phase] < target) || (target < 0 && product_sum[phase] > target))
        begin
          direction = (target > 0 ? 1 : -1) * (v < 0 ? -1 : 1);
          return direction > 0 ? 2047 : -2048;
        end
        return draw(9) - 4;
      end
      default: begin
        if (draw(50) == 0) return draw(2) == 0 ? 2047 : -2048;
        return draw(801) - 400;
      end
    endcase
  endfunction

  function automatic void model_slot_start(bit attempt_start);
    int symbol;
    int latency;
    longint moved;

    // what the slot that ended leaves: its LMS update and, in slot L + 32867, the gain
    if (pending) begin
      if (!prev_cut) begin
        for (int phase = 0; phase < 2; phase++) begin
          if (pending_step > StepMax
              && (gain_next[phase] >>> GainReadLsb) != (gain_k[phase] >>> GainReadLsb)) begin
            count_fine_reads++;
          end
        end
        gain_k = gain_next;
        carry = carry_next;
        count_lands++;
        if (!prev_in_attempt || !is_attempt_phase(cur_phase)) count_late_lands++;
      end else begin
        count_dropped++;
      end
      pending = 1'b0;
    end
    if (prev_in_attempt && model_on && prev_phase == PhLoad
        && prev_index == model_latency + GainSlot) begin
      if (prev_cut) begin
        gain_undefined = 1'b1;
        count_undefined++;
      end else begin
        for (int phase = 0; phase < 2; phase++) begin
          gain_k[phase] = load_gain(product_sum[phase], load_const[phase], phase);
        end
        count_loads++;
        count_pole_loaded[model_pole]++;
      end
    end
    gain_shown_old = gain_k;

    // attempt start
    if (attempt_start) begin
      model_on = taken_on;
      model_pole = taken_pole;
      model_seed = taken_seed;
      model_latency = taken_latency;
      model_warm = taken_warm;
      gain_k = '{0, 0};
      state = '{0, 0};
      carry = '{0, 0};
      gain_undefined = 1'b0;
      state_valid = 1'b0;
      attempt_on = 1'b1;
      pn_state = model_seed;
      count_attempts++;
    end
    if (!is_attempt_phase(cur_phase)) attempt_on = 1'b0;
    cur_in_attempt = attempt_on;

    // TX symbol of the slot
    case (cur_phase)
      PhProbe, PhCorrelate, PhLoad: begin
        bit feedback;
        feedback = pn_feedback(pn_state);
        pn_state = {pn_state[13:0], feedback};
        symbol = feedback ? 1 : -1;
      end
      PhConverge, PhData: symbol = pcs_symbol();
      default: symbol = 0;
    endcase
    x_hist.push_back(symbol);

    cur_window = 1'b0;
    if (!attempt_on) return;
    latency = model_latency;

    // u[s]
    unit_prev = unit;
    if (cur_index == latency + WarmSlot) begin
      unit = model_warm;
    end else if (cur_index > latency + WarmSlot) begin
      moved = decay(unit, model_pole) + longint'(x_of(slot_no - 97 - latency)) * (longint'(1) <<< UnitFrac);
      unit = saturate(moved, UnitWidth);
      if (unit != moved) count_unit_saturated++;
    end

    // products of pair s - 1 of the window
    cur_window = (cur_phase inside {PhCorrelate, PhLoad}) && cur_index >= latency + WindowFirst + 1
        && cur_index <= latency + WindowLast + 1;
    if (cur_window) begin
      for (int phase = 0; phase < 2; phase++) begin
        longint product;
        product = longint'(y_prev[phase]) * v_of(unit_prev);
        if (cur_index == latency + WindowFirst + 1) begin
          product_sum[phase] = product;
        end else begin
          moved = product_sum[phase] + product;
          product_sum[phase] = saturate(moved, ProductSumWidth);
          if (product_sum[phase] != moved) count_sum_saturated++;
        end
      end
    end

    // t_p[s]
    if (model_on && cur_index == latency + StateSlot) begin
      for (int phase = 0; phase < 2; phase++) begin
        moved = ((gain_k[phase] >>> GainDrop) * v_of(unit)) >>> StateFirstShift;
        state[phase] = saturate(moved, StateWidth);
        if (state[phase] != moved) count_state_saturated++;
      end
      state_valid = 1'b1;
      count_state_first++;
    end else if (cur_index == latency + StateSlot && (mul_sum >= 2 ** 16 || mul_sum < -(2 ** 16)))
    begin
      // the tail off, with a large sum left in the FFE
      count_stale_products++;
    end else if (state_valid && cur_index > latency + StateSlot) begin
      for (int phase = 0; phase < 2; phase++) begin
        moved = decay(carry[phase], model_pole)
            + longint'(x_of(slot_no - 97 - latency)) * (gain_k[phase] >>> GainDrop);
        state[phase] = saturate(moved, StateWidth);
        if (state[phase] != moved) count_state_saturated++;
      end
    end
    carry = state;
  endfunction

  // the LMS decision of slot cycle 3, which lands at the next slot start
  function automatic void lms_decide();
    int step;
    int shift;
    bit moved_any;
    if (!attempt_on || !model_on || !prev_in_attempt) return;
    if (!is_filter(cur_phase, cur_index) || !is_filter(prev_phase, prev_index)) return;
    if (!(pair_phase_prev inside {PhConverge, PhData})) return;
    if (freeze_value[1] != freeze_value[0] || freeze_value[1] != freeze_value[2]) begin
      if (freeze_value[1]) count_freeze_only_at++;
      else count_run_only_at++;
    end
    if (cfg.ec_freeze) begin
      count_freeze_skip++;
      return;
    end
    step = int'(cfg.tail_step);
    shift = step < StepMax ? step : StepMax;
    if (step_value[1] != step_value[0] || step_value[1] != step_value[2]) count_step_differs++;
    moved_any = 1'b0;
    for (int phase = 0; phase < 2; phase++) begin
      longint sigma;
      longint moved;
      sigma = sign_of(res_prev[phase]) * sign_of(unit_prev);
      count_sigma[sigma+1]++;
      moved = gain_k[phase] + sigma * (longint'(1) <<< (GainFrac - shift));
      gain_next[phase] = saturate(moved, GainWidth);
      if (gain_next[phase] != moved) begin
        // a clipped step of k_p leaves t_p without its correction
        carry_next[phase] = state[phase];
        count_clipped++;
        if (moved > 0) count_clipped_high++;
        else count_clipped_low++;
        if (gain_k[phase] == gain_next[phase] && moved > 0) count_held_high++;
        if (gain_k[phase] == gain_next[phase] && moved < 0) count_held_low++;
      end else begin
        carry_next[phase] = saturate(
            state[phase] + sigma * ((unit <<< (StateFrac - UnitFrac)) >>> shift), StateWidth);
        if (sigma != 0) moved_any = 1'b1;
      end
    end
    if (moved_any) count_step_used[step]++;
    pending = 1'b1;
    pending_step = step;
  endfunction

  function automatic void begin_slot();
    bit attempt_start;
    hek_phase_e old_phase;

    if (have_slot) begin
      prev_index = cur_index;
      prev_phase = cur_phase;
      prev_in_attempt = cur_in_attempt;
      prev_cut = cur_cut;
      y_prev = y_cur;
      res_prev = res_cur;
      pair_phase_prev = pair_phase_cur;
    end else begin
      prev_in_attempt = 1'b0;
      prev_cut = 1'b0;
    end
    have_slot = 1'b1;
    slot_no++;

    // phase and slot index
    old_phase = ctl.phase;
    cur_phase = phase_plan;
    attempt_start = cur_phase == PhProbe && old_phase != PhProbe;
    if (attempt_start) begin
      index_counter = 0;
    end else if (index_plan >= 0) begin
      index_counter = index_plan;
    end else if (index_counter != 16'hFFFF) begin
      index_counter++;
    end
    index_plan = -1;
    cur_index = index_counter;
    cur_cut = 1'b0;
    cur_first_cycle = attempt_start;
    ctl.phase = cur_phase;
    ctl.slot_index = SlotIndexWidth'(cur_index);
    ctl.attempt_start = attempt_start;
    ctl.converge_start = cur_phase == PhConverge && old_phase != PhConverge;
    ctl.energy_restart = (cur_phase == PhQuiet && old_phase != PhQuiet)
        || (cur_phase == PhHold && old_phase != PhHold);

    // the pair of this slot
    model_slot_start(attempt_start);
    for (int phase = 0; phase < 2; phase++) begin
      y_cur[phase] = pick_sample(phase);
      res_cur[phase] = pick_residual(phase);
    end
    pair_phase_cur = cur_phase;
    window_seen = 0;
    window_requests = 0;

    // EC_FREEZE and TAIL_STEP before, in and after slot cycle 3
    for (int part = 0; part < 3; part++) begin
      freeze_value[part] = draw(4) == 0;
      step_value[part] = draw(1 << StepWidth);
    end
    if (cur_cut_planned) freeze_value[1] = 1'b0;
    if (resid_mode == ResidPush) freeze_value[1] = draw(10) == 0;
    case (step_mode)
      StepCoarse: step_value[1] = draw(4) == 0 ? draw(1 << StepWidth) : draw(3);
      StepFine: step_value[1] = 16 + draw(16);
      default: ;
    endcase
  endfunction

  // the window products of slot s against y[s - 1][p] * v[s - 1]
  function automatic void end_window_check();
    longint expected;
    if (!cur_window || !model_on || cur_cut) return;
    expected = v_of(unit_prev) * longint'(y_prev[0] + y_prev[1]);
    `CHECK(window_seen == expected, ("window products sum to %0d, expected %0d (v %0d, y %0d %0d)",
           window_seen, expected, v_of(unit_prev), y_prev[0], y_prev[1]))
    `CHECK(window_requests > 0 || (y_prev[0] == 0 && y_prev[1] == 0),
           ("no multiplier request in a window slot"))
    checks_window++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // one clock cycle: drive the inputs, compare the outputs, then let the edge come

  // One driver does every cycle that step asks for, so that its code is built once.
  bit request_strobe = 1'b0;
  bit request_quiet = 1'b0;
  bit driving = 1'b0;
  event cycle_done;

  task automatic step(bit strobe, bit quiet_entry = 1'b0);
    request_strobe = strobe;
    request_quiet = quiet_entry;
    driving = 1'b1;
    @(cycle_done);
  endtask

  always @(negedge clk) begin
    if (driving) begin
      driving = 1'b0;
      drive_cycle();
      #1;
      check_cycle();
      ->cycle_done;
    end
  end

  function automatic void drive_cycle();
    bit slot_start_now;
    bit strobe;
    bit quiet_entry;
    strobe = request_strobe;
    quiet_entry = request_quiet;
    cycle_count++;
    if (reset_release) begin
      rst_n = 1'b1;
      reset_release = 1'b0;
    end

    // slot timing and pairing
    slot_start_now = phase1_last;
    phase1_last = 1'b0;
    if (slot_start_now) begin
      if (have_slot) end_window_check();
      slot_cycle = 0;
      begin_slot();
    end else begin
      if (slot_cycle < 15) slot_cycle++;
      ctl.attempt_start = 1'b0;
      ctl.converge_start = 1'b0;
      ctl.energy_restart = 1'b0;
      cur_first_cycle = 1'b0;
    end
    if (restart_pairing) begin
      pair_bit = 1'b0;
      restart_pairing = 1'b0;
    end
    slot.slot_start = slot_start_now;
    slot.slot_cycle = 4'(slot_cycle);
    slot.strobe = strobe;
    slot.phase = pair_bit;
    if (strobe) begin
      if (pair_bit) begin
        phase1_last = 1'b1;
        cur_cut = slot_cycle < 8;
      end
      pair_bit = !pair_bit;
    end

    // QUIET entry: the settings are taken in this cycle, latency and role show from the next
    ctl.quiet_entry = quiet_entry;
    ctl.conv_latency = LatencyWidth'(ctl_latency);
    ctl.role = model_role;
    if (quiet_was) begin
      // the attempt holds what it took, whatever the register says now
      if (draw(2) == 0) begin
        cfg.tail_en = 1'(draw(2));
        cfg.tail_pole = TailPoleWidth'(draw(16));
        cfg.pn_seed = 15'(draw(1 << 15));
        cfg.conv_latency = LatencyWidth'(draw(8));
        cfg.role = 1'(draw(2));
      end
    end
    quiet_was = quiet_entry;
    if (quiet_entry) begin
      taken_on = cfg.tail_en;
      taken_pole = int'(cfg.tail_pole);
      taken_seed = cfg.pn_seed;
      taken_latency = int'(cfg.conv_latency);
      taken_warm = warm_unit(taken_seed, taken_pole);
      model_role = cfg.role;
      ctl_latency = taken_latency;
      restart_pairing = 1'b1;
      if (taken_seed == '0) count_seed_zero++;
      if (cur_window) count_start_in_window++;
    end

    // EC_FREEZE and TAIL_STEP around slot cycle 3
    begin
      int part;
      part = slot_cycle < LmsCycle ? 0 : slot_cycle == LmsCycle ? 1 : 2;
      cfg.ec_freeze = freeze_value[part];
      cfg.tail_step = StepWidth'(step_value[part]);
    end
    if (draw(50) == 0) begin
      cfg.agc_init = AgcCodeWidth'(draw(64));
      cfg.check_shift = 4'(draw(16));
      cfg.ec_gears = 24'(draw(1 << 24));
      cfg.ffe_freeze = 1'(draw(2));
    end

    // hek_ecctl's tail control
    if (slot_cycle <= PassLastCycle) begin
      tail_ctl.symbol = hek_sym_t'(x_of(slot_no - 97 - ctl_latency));
      tail_ctl.symbol_next = hek_sym_t'(x_of(slot_no - 96 - ctl_latency));
    end else begin
      tail_ctl.symbol = hek_sym_t'(x_of(slot_no - 96 - ctl_latency));
      tail_ctl.symbol_next = hek_sym_t'(x_of(slot_no - 95 - ctl_latency));
    end
    if (slot_cycle == 1) begin
      tail_ctl.correlate = cur_window;
      tail_ctl.window_first = cur_window && cur_index == model_latency + WindowFirst + 1;
    end
    case (slot_cycle)
      1: tail_ctl.sample = AdcWidth'(y_prev[0]);
      2: tail_ctl.sample = AdcWidth'(y_prev[1]);
      default: tail_ctl.sample = AdcWidth'(draw(1 << AdcWidth));
    endcase
    if (load1_due && (slot_cycle == 9 || slot_start_now)) begin
      tail_ctl.load1 = ConstWidth'(load1_value);
      load_const[1] = load1_value;
      load1_due = 1'b0;
    end
    if (cur_in_attempt && cur_index == model_latency + SumSlot && slot_cycle == 8) begin
      longint constant;
      for (int phase = 0; phase < 2; phase++) begin
        constant = draw(5) == 0 ? (draw(2) == 0 ? -(longint'(1) <<< (ConstWidth - 1))
            : (longint'(1) <<< (ConstWidth - 1)) - 1) : draw_signed(ConstWidth);
        if (phase == 0) begin
          tail_ctl.load0 = ConstWidth'(constant);
          load_const[0] = constant;
        end else begin
          load1_value = constant;
          load1_due = 1'b1;
        end
      end
    end
    loaded = cur_in_attempt && cur_phase == PhLoad && cur_index == model_latency + LoadSlot
        && slot_cycle == LoadedCycle && !cur_cut_planned;

    // hek_rxfront's residuals
    resid = '0;
    if (deliveries.size() > 0 && deliveries[0].due == cycle_count) begin
      resid.valid = 1'b1;
      resid.phase = deliveries[0].phase;
      resid.pair_phase = deliveries[0].pair_phase;
      resid.value = ResidWidth'(deliveries[0].value);
      void'(deliveries.pop_front());
    end

    if (slot_cycle == LmsCycle && have_slot) lms_decide();
  endfunction

  // outputs of this cycle
  function automatic void check_cycle();
    if (!gain_undefined) begin
      for (int phase = 0; phase < 2; phase++) begin
        logic signed [TailGainWidth-1:0] seen;
        longint expected;
        seen = phase == 0 ? gain.k0 : gain.k1;
        expected = gain_k[phase] >>> GainReadLsb;
        if (cur_first_cycle && longint'(seen) == (gain_shown_old[phase] >>> GainReadLsb)
            && gain_shown_old[phase] != gain_k[phase]) begin
          count_old_gain_at_start++;
        end else begin
          `CHECK(longint'(seen) == expected, ("k_%0d reads %0d, expected %0d", phase, seen, expected))
        end
      end
      checks_gain++;
    end
    // the lanes start their accumulators with t_0 in slot cycle 0 and with t_1 in cycle 1
    if (attempt_on && is_filter(cur_phase, cur_index) && !cur_cut_planned && slot_cycle <= 1) begin
      longint seen;
      longint expected;
      seen = slot_cycle == 0 ? longint'(start.t0) : longint'(start.t1);
      expected = state[slot_cycle] >>> StartLsb;
      `CHECK(seen == expected, ("start of phase %0d is %0d, expected t_p >>> 8 = %0d", slot_cycle, seen,
             expected))
      checks_start++;
    end
    if (mul_req.valid && cur_window && model_on && have_slot) begin
      longint a1;
      longint b1;
      longint a0;
      longint b0;
      longint v;
      a1 = longint'(mul_req.a1);
      b1 = longint'(mul_req.b1);
      a0 = longint'(mul_req.a0);
      b0 = longint'(mul_req.b0);
      v = v_of(unit_prev);
      window_requests++;
      window_seen += a1 * b1 + a0 * b0;
      `CHECK((a1 == v || a1 == 0 || b1 == 0) && (a0 == v || a0 == 0 || b0 == 0),
             ("window request %0d*%0d + %0d*%0d does not multiply by v = %0d", a1, b1, a0, b0, v))
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // slots, gaps and resets

  function automatic int pick_length();
    int roll;
    roll = draw(10);
    if (roll < 3) return 9;
    if (roll < 5) return 11;
    return 10;
  endfunction

  // a slot of the given phase and length; a length below 9 cuts it
  task automatic run_slot(hek_phase_e phase, int length, bit quiet_after = 1'b0, int index = -1,
                          int reset_cycle = -1);
    int first_strobe;
    int res0_cycle;
    int res1_cycle;
    longint start_cycle;
    delivery_t delivery;
    if (!phase1_last) $fatal(1, "a slot must follow a phase-1 strobe");
    phase_plan = phase;
    index_plan = index;
    cur_cut_planned = length < 9;
    case (length)
      9: first_strobe = 3 + draw(2);
      10: first_strobe = 3 + draw(3);
      11: first_strobe = 4 + draw(2);
      default: first_strobe = length < 3 ? 0 : 1 + draw(length - 2);
    endcase
    start_cycle = cycle_count + 1;

    // residuals of this pair: phase 0 after slot cycle 3, phase 1 in cycles 0 to 2 of the next slot
    res0_cycle = length - 1;
    if (draw(4) == 0 && length - 1 > 4) begin
      res0_cycle = (first_strobe + 2 > 4 ? first_strobe + 2 : 4);
      if (res0_cycle < length - 1) res0_cycle += draw(length - res0_cycle);
    end
    if (draw(8) == 0 || res0_cycle <= LmsCycle) res0_cycle = length;
    res1_cycle = draw(3) == 0 ? draw(3) : 1;
    if (res0_cycle == length && res1_cycle == 0) res1_cycle = 1 + draw(2);

    for (int cycle = 0; cycle < length; cycle++) begin
      step(cycle == first_strobe || cycle == length - 1, quiet_after && cycle == length - 1);
      if (cycle == 0) begin
        delivery.due = start_cycle + res0_cycle;
        delivery.phase = 1'b0;
        delivery.pair_phase = pair_phase_cur;
        delivery.value = res_cur[0];
        deliveries.push_back(delivery);
        delivery.due = start_cycle + length + res1_cycle;
        delivery.phase = 1'b1;
        delivery.value = res_cur[1];
        deliveries.push_back(delivery);
      end
      if (cycle == reset_cycle) begin
        do_reset();
        return;
      end
    end
    cur_cut_planned = 1'b0;
  endtask

  // cycles without a strobe
  task automatic run_silent(int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) step(1'b0);
  endtask

  // A phase change between slots, as strobe loss, STOP and START make one. QUIET entry there
  // restarts the pairing.
  task automatic change_phase_between_slots(hek_phase_e phase);
    if (phase == PhQuiet) begin
      step(1'b0, 1'b1);
    end
    ctl.phase = phase;
    phase_plan = phase;
    if (!is_attempt_phase(phase)) begin
      attempt_on = 1'b0;
      cur_in_attempt = 1'b0;
    end
    step(1'b0);
  endtask

  // strobes after a reset or a gap until the first slot starts
  task automatic realign(hek_phase_e phase);
    phase_plan = phase;
    run_silent(draw(4));
    if (pair_bit) step(1'b1);
    run_silent(4 + draw(3));
    step(1'b1);
    run_silent(4 + draw(3));
    step(1'b1);
  endtask

  // hek_ecctl's data fields hold anything after a reset, its flags are cleared
  function automatic void scramble_tail_ctl();
    logic [63:0] noise;
    noise = {draw(1 << 30), draw(1 << 30), 4'(draw(16))};
    tail_ctl = noise[$bits(hek_tail_ctl_t)-1:0];
    tail_ctl.correlate = 1'b0;
    tail_ctl.window_first = 1'b0;
  endfunction

  // Reset asserted between clock edges for a few cycles, then released with a strobe and new
  // settings in the first cycle after it.
  task automatic do_reset();
    int cycles;
    cycles = 2 + draw(3);
    #2;
    rst_n = 1'b0;
    gain_k = '{0, 0};
    pending = 1'b0;
    gain_undefined = 1'b0;
    attempt_on = 1'b0;
    cur_in_attempt = 1'b0;
    state_valid = 1'b0;
    have_slot = 1'b0;
    cur_window = 1'b0;
    cur_cut_planned = 1'b0;
    cur_first_cycle = 1'b0;
    deliveries.delete();
    load1_due = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      cycle_count++;
      slot = '0;
      slot.strobe = 1'(draw(2));
      ctl = '0;
      ctl.phase = PhIdle;
      ctl.slot_index = '1;
      ctl.conv_latency = CfgReset.conv_latency;
      resid = '0;
      loaded = 1'b0;
      scramble_tail_ctl();
      @(posedge clk);
    end

    // the probe's reset state
    phase1_last = 1'b0;
    pair_bit = 1'b0;
    slot_cycle = 0;
    index_counter = 16'hFFFF;
    phase_plan = PhIdle;
    cur_phase = PhIdle;
    ctl_latency = int'(CfgReset.conv_latency);
    model_role = 1'b0;
    quiet_was = 1'b0;
    cfg.tail_step = StepWidth'(draw(1 << StepWidth));
    cfg.ec_freeze = 1'(draw(2));
    cfg.tail_en = 1'(draw(2));
    cfg.tail_pole = TailPoleWidth'(draw(16));
    scramble_tail_ctl();
    reset_release = 1'b1;
    step(1'b1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // attempts

  function automatic hek_phase_e phase_of(attempt_t a, int index);
    int base;
    base = a.latency + FilterSlot + a.load_slots;
    if (index < LeadIn) return PhProbe;
    if (index < LeadIn + PeriodLength) return PhCorrelate;
    if (index < base) return PhLoad;
    if (index < base + a.hold_slots) return PhHold;
    if (index < base + a.hold_slots + a.converge_slots) return PhConverge;
    return PhData;
  endfunction

  // the settings that the next QUIET entry takes
  attempt_t next_attempt;

  function automatic void load_settings(attempt_t a);
    cfg.tail_en = a.enable;
    cfg.tail_pole = TailPoleWidth'(a.pole);
    cfg.pn_seed = a.pn_seed;
    cfg.conv_latency = LatencyWidth'(a.latency);
    cfg.role = a.role;
  endfunction

  // QUIET entry at the end of the running slot, then the QUIET slots
  task automatic enter_quiet(attempt_t a, bit entered);
    load_settings(a);
    if (!entered) run_slot(cur_phase, pick_length(), 1'b1);
    if (a.reenter_quiet) begin
      // START during QUIET restarts it, here with another seed and pole first
      logic [14:0] first_seed;
      first_seed = a.pn_seed ^ 15'h5A5A;
      cfg.pn_seed = first_seed;
      cfg.tail_pole = TailPoleWidth'((a.pole + 7) % 16);
      run_slot(cur_phase, pick_length(), 1'b1);
      for (int slot_number = 0; slot_number < 5 + draw(20); slot_number++) begin
        run_slot(PhQuiet, pick_length());
      end
      load_settings(a);
      run_slot(PhQuiet, pick_length(), 1'b1);
    end
    for (int slot_number = 0; slot_number < QuietMinSlots + draw(10); slot_number++) begin
      run_slot(PhQuiet, pick_length());
    end
  endtask

  task automatic run_attempt(attempt_t a, inout bit entered);
    int index;
    int last;
    int length;
    bit jumped;
    hek_phase_e phase;
    if (debug) $display("attempt at %0t: L %0d pole %0d on %0d seed %h window %0d end %0d", $time, a.latency,
                        a.pole, a.enable, a.pn_seed, a.window, a.ending);
    sample_mode = a.samples;
    steer_target = a.steer_target;
    symbol_mode = a.symbols;
    resid_mode = a.resid;
    step_mode = a.steps;
    push_sign = 1;
    run_left = 0;
    enter_quiet(a, entered);
    entered = 1'b0;

    index = 0;
    jumped = 1'b0;
    last = a.latency + FilterSlot + a.load_slots + a.hold_slots + a.converge_slots + a.data_slots;
    while (index < last) begin
      phase = phase_of(a, index);
      length = pick_length();
      if (a.cut_at >= 0 && index - a.latency == a.cut_at) length = a.cut_length;
      if (resid_mode == ResidPush && phase inside {PhConverge, PhData}
          && index == last - a.data_slots / 2) begin
        push_sign = -1;
      end
      if (a.reset_at >= 0 && index - a.latency == a.reset_at) begin
        run_slot(phase, length, 1'b0, jumped ? index : -1, 1 + draw(length - 2));
        return;
      end
      if ((a.ending == EndRetrain && index == last - 1)
          || (a.start_at >= 0 && index - a.latency == a.start_at)) begin
        // START: QUIET at the next slot start, the settings of the next attempt taken
        load_settings(next_attempt);
        run_slot(phase, length, 1'b1, jumped ? index : -1);
        entered = 1'b1;
        return;
      end
      if (a.ending == EndStrobeLoss || a.ending == EndStopBetween || a.ending == EndStartBetween)
      begin
        if (index == last - 1) begin
          end_between_slots(a.ending);
          entered = a.ending == EndStartBetween;
          return;
        end
      end
      run_slot(phase, length, 1'b0, jumped ? index : -1);
      jumped = 1'b0;
      if (a.cut_at >= 0 && index - a.latency == a.cut_at) begin
        // the spacing violation ends the attempt at the next slot start
        phase_plan = PhBackoff;
        for (int slot_number = 0; slot_number < 1 + draw(3); slot_number++) begin
          run_slot(PhBackoff, pick_length());
        end
        return;
      end
      if (a.window > 0 && index == a.latency + WindowFirst + a.window) begin
        index = a.latency + WindowLast - 1;
        jumped = 1'b1;
      end else begin
        index++;
      end
    end

    // STOP at a slot start
    for (int slot_number = 0; slot_number < 2 + draw(3); slot_number++) begin
      run_slot(PhIdle, pick_length());
    end
  endtask

  // The last DATA slot decides an update in cycle 3, and its phase-1 strobe never comes.
  task automatic end_between_slots(end_mode_e ending);
    int first_strobe;
    phase_plan = PhData;
    cur_cut_planned = 1'b0;
    first_strobe = 3 + draw(3);
    for (int cycle = 0; cycle < first_strobe + 3; cycle++) step(cycle == first_strobe);
    case (ending)
      EndStrobeLoss: begin
        // no strobe for 32 cycles is strobe loss, FAIL in the next cycle, and STOP later
        run_silent(32 - 3);
        change_phase_between_slots(PhFail);
        run_silent(20 + draw(40));
        change_phase_between_slots(PhIdle);
        run_silent(10 + draw(20));
        realign(PhIdle);
      end
      EndStopBetween: begin
        run_silent(3 + draw(10));
        change_phase_between_slots(PhIdle);
        run_silent(10 + draw(30));
        realign(PhIdle);
      end
      default: begin
        // START with the strobes stopped enters QUIET 12 cycles after the write
        load_settings(next_attempt);
        run_silent(12 + draw(10));
        change_phase_between_slots(PhQuiet);
        run_silent(5 + draw(30));
        realign(PhQuiet);
      end
    endcase
  endtask

  function automatic attempt_t default_attempt();
    attempt_t a;
    a.latency = draw(8);
    a.pole = draw(16);
    a.enable = 1'b1;
    a.pn_seed = 15'(draw(1 << 15));
    a.role = draw(2);
    a.window = 200 + draw(600);
    a.load_slots = 10 + draw(30);
    a.hold_slots = a.role ? 0 : 2 + draw(8);
    a.converge_slots = 60 + draw(120);
    a.data_slots = 60 + draw(120);
    a.samples = SampleNoise;
    a.steer_target = 0;
    a.symbols = SymbolRandom;
    a.resid = ResidRandom;
    a.steps = StepAny;
    a.cut_at = -1;
    a.cut_length = 9;
    a.reset_at = -1;
    a.start_at = -1;
    a.ending = EndStop;
    a.reenter_quiet = 1'b0;
    return a;
  endfunction

  // ---------------------------------------------------------------------------------------------

  attempt_t plan[$];

  initial begin
    attempt_t a;
    int starts[14];
    int poles[16];
    logic [14:0] seeds[$];
    bit entered;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("debug=%d", debug)) debug = 1'b0;
    count_sigma = '{0, 0, 0};
    foreach (count_step_used[step]) count_step_used[step] = 0;
    for (int pole = 0; pole < 16; pole++) count_pole_loaded[pole] = 0;
    product_sum = '{0, 0};
    gain_k = '{0, 0};
    state = '{0, 0};
    carry = '{0, 0};
    load_const = '{0, 0};
    y_cur = '{0, 0};
    y_prev = '{0, 0};
    res_cur = '{0, 0};
    res_prev = '{0, 0};
    freeze_value = '{0, 0, 0};
    step_value = '{0, 0, 0};

    cfg = CfgReset;
    ctl = '0;
    ctl.phase = PhIdle;
    ctl.slot_index = '1;
    ctl.conv_latency = CfgReset.conv_latency;
    slot = '0;
    resid = '0;
    loaded = 1'b0;
    scramble_tail_ctl();
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    realign(PhIdle);
    for (int slot_number = 0; slot_number < 3; slot_number++) run_slot(PhIdle, pick_length());

    // every pole once, in an order drawn from the seed
    for (int pole = 0; pole < 16; pole++) poles[pole] = pole;
    for (int pole = 15; pole > 0; pole--) begin
      int other;
      int held;
      other = draw(pole + 1);
      held = poles[pole];
      poles[pole] = poles[other];
      poles[other] = held;
    end
    seeds = '{15'h0000, 15'h0089, 15'h4000, 15'h7FFF, 15'h0001};

    // the first attempt out of reset with the tail off, on the FFE's sum as reset left it
    a = default_attempt();
    a.enable = 1'b0;
    plan.push_back(a);

    // the whole window once
    a = default_attempt();
    a.latency = 7;
    a.pole = 5;
    a.pn_seed = 15'h0089;
    a.window = 0;
    a.role = 1'b0;
    a.hold_slots = 4;
    a.ending = EndRetrain;
    plan.push_back(a);

    // every pole in an attempt that reaches its load
    for (int number = 0; number < 16; number++) begin
      a = default_attempt();
      a.pole = poles[number];
      if (number < seeds.size()) a.pn_seed = seeds[number];
      case (number)
        0: begin
          // P_p into its limit, so K_p saturates too
          a.samples = SampleFull;
          a.window = 8000 + draw(500);
        end
        1: begin
          // K_p at its limit with P_p short of its own
          a.samples = SampleSteer;
          a.steer_target = 1_200_000_000 + draw(400_000_000);
          a.window = 3000 + draw(500);
        end
        2: begin
          // k_p pushed into its limit and held there, then back, with slow symbol runs
          a.resid = ResidPush;
          a.steps = StepCoarse;
          a.symbols = SymbolRuns;
          a.converge_slots = 400;
          a.data_slots = 500;
        end
        3: a.ending = EndStrobeLoss;
        4: a.ending = EndStopBetween;
        5: a.ending = EndStartBetween;
        6: begin
          a.cut_at = FilterSlot + a.load_slots + a.hold_slots + 20 + draw(40);
          a.cut_length = 4 + draw(5);
        end
        7: a.reset_at = FilterSlot + a.load_slots + a.hold_slots + 10 + draw(40);
        8: a.reenter_quiet = 1'b1;
        9: a.ending = EndRetrain;
        default: ;
      endcase
      plan.push_back(a);
    end

    // cuts and a reset before the load, and an attempt with the tail off
    for (int number = 0; number < 5; number++) begin
      a = default_attempt();
      case (number)
        0: begin
          a.cut_at = GainSlot;
          a.cut_length = 4 + draw(4);
        end
        1: begin
          a.cut_at = LoadSlot;
          a.cut_length = 4 + draw(4);
        end
        2: begin
          a.cut_at = WindowFirst + 1 + draw(a.window);
          a.cut_length = 4 + draw(5);
        end
        3: a.reset_at = WindowFirst + 1 + draw(a.window);
        default: a.enable = 1'b0;
      endcase
      plan.push_back(a);
    end

    // k_p pushed against its limit at the slowest pole, where the symbol runs also fill u
    a = default_attempt();
    a.pole = 15;
    a.resid = ResidPush;
    a.steps = StepCoarse;
    a.symbols = SymbolRuns;
    a.converge_slots = 500;
    a.data_slots = 600;
    plan.push_back(a);

    // k_p pushed by the smallest steps until they show in the readback, TAIL_STEP 16 to 31
    a = default_attempt();
    a.resid = ResidPush;
    a.steps = StepFine;
    a.converge_slots = 3000;
    a.data_slots = 2000;
    plan.push_back(a);

    // START at the end of each slot that runs a step of the tail, from slot L + 96 to the first
    // filter slot, each attempt followed by a whole one, with the tail on and off. The -1 is a
    // slot drawn from the window.
    starts = '{WindowFirst - 1, WindowFirst, WindowFirst + 1, -1, WindowLast, WindowLast + 1,
               SumSlot, LoadSlot, GainSlot, GainSlot + 1, StateSlot, StateSlot + 1,
               StateSlot + 2, FilterSlot};
    foreach (starts[number]) begin
      a = default_attempt();
      a.enable = number % 3 != 2;
      a.start_at = starts[number] >= 0 ? starts[number] : WindowFirst + 2 + draw(a.window - 1);
      plan.push_back(a);
      a = default_attempt();
      a.enable = number % 2 == 0;
      plan.push_back(a);
    end

    // A cut in each product slot, after the middle product of its phase. The tail is off
    // after the FFE's sum of the last DATA, then on with P_p at its limit.
    for (int number = 0; number < 4; number++) begin
      a = default_attempt();
      a.enable = number >= 2;
      if (a.enable) begin
        a.samples = SampleFull;
        a.window = 8000 + draw(500);
      end
      a.cut_at = StateSlot + number % 2;
      a.cut_length = number % 2 == 0 ? 8 : 3;
      plan.push_back(a);
      plan.push_back(default_attempt());
    end

    // a reset while the warm start runs in QUIET, then an attempt
    entered = 1'b0;
    foreach (plan[number]) begin
      next_attempt = number + 1 < plan.size() ? plan[number+1] : default_attempt();
      if (number == 3 && !entered) begin
        a = default_attempt();
        cfg.tail_en = 1'b1;
        cfg.pn_seed = 15'h2AAA;
        run_slot(cur_phase, pick_length(), 1'b1);
        run_slot(PhQuiet, 10, 1'b0, -1, 3);
        realign(PhIdle);
        run_slot(PhIdle, pick_length());
      end
      run_attempt(plan[number], entered);
      if (!rst_n || phase1_last == 1'b0) begin
        realign(PhIdle);
      end
    end
    run_slot(PhIdle, pick_length());
    run_slot(PhIdle, pick_length());

    $display("tail: %0d attempts, %0d gain loads, %0d window slots, %0d start and %0d gain checks",
             count_attempts, count_loads, checks_window, checks_start, checks_gain);
    $display("tail: LMS sigma -1/0/+1 %0d/%0d/%0d, %0d clipped, %0d landed (%0d after the attempt), %0d dropped by a cut",
             count_sigma[0], count_sigma[1], count_sigma[2], count_clipped, count_lands,
             count_late_lands, count_dropped);
    $display("tail: clipped high %0d (%0d at the limit), low %0d (%0d at the limit), readback moved by TAIL_STEP 19 to 31 %0d",
             count_clipped_high, count_held_high, count_clipped_low, count_held_low, count_fine_reads);
    $write("tail: updates by TAIL_STEP");
    foreach (count_step_used[step]) $write(" %0d", count_step_used[step]);
    $display("");
    $display("tail: freeze in cycle 3 only %0d, clear in cycle 3 only %0d, frozen %0d, TAIL_STEP differing at cycle 3 %0d",
             count_freeze_only_at, count_run_only_at, count_freeze_skip, count_step_differs);
    $display("tail: P saturated %0d, K saturated %0d (%0d with P below its limit), k at the load %0d, t saturated %0d, u saturated %0d",
             count_sum_saturated, count_scaled_saturated, count_scaled_only,
             count_gain_saturated_at_load, count_state_saturated, count_unit_saturated);
    $display("tail: gain undefined after a cut %0d, old gain in cycle 0 of slot 0 %0d, seed 0 %0d",
             count_undefined, count_old_gain_at_start, count_seed_zero);
    $display("tail: START after a window slot %0d, products with the tail off on a large FFE sum %0d",
             count_start_in_window, count_stale_products);

    // what the run must have reached
    for (int pole = 0; pole < 16; pole++) begin
      `CHECK(count_pole_loaded[pole] > 0, ("no gain loaded at pole %0d", pole))
    end
    `CHECK(count_sigma[0] > 0 && count_sigma[1] > 0 && count_sigma[2] > 0, ("an LMS sign missing"))
    `CHECK(count_clipped_high > 0 && count_clipped_low > 0, ("no clipped step of k_p at one of its limits"))
    `CHECK(count_held_high > 0 && count_held_low > 0, ("k_p not held at one of its limits"))
    `CHECK(count_clipped_high > count_held_high && count_clipped_low > count_held_low,
           ("no step of k_p cut short by one of its limits"))
    foreach (count_step_used[step]) begin
      `CHECK(count_step_used[step] > 0, ("no update of k_p with TAIL_STEP %0d", step))
    end
    `CHECK(count_fine_reads > 0, ("HEK_TAIL_GAIN never moved by a TAIL_STEP of 19 to 31"))
    `CHECK(count_dropped > 0, ("no update dropped by a cut slot"))
    `CHECK(count_late_lands > 0, ("no update landed after its attempt"))
    `CHECK(count_freeze_only_at > 0 && count_run_only_at > 0, ("EC_FREEZE not taken in cycle 3"))
    `CHECK(count_step_differs > 0, ("TAIL_STEP not taken in cycle 3"))
    `CHECK(count_sum_saturated > 0 && count_scaled_saturated > 0 && count_scaled_only > 0,
           ("P_p or K_p not saturated"))
    `CHECK(count_state_saturated > 0 && count_unit_saturated > 0, ("t_p or u not saturated"))
    `CHECK(count_undefined > 0 && count_seed_zero > 0, ("no cut gain slot or no seed 0"))
    `CHECK(checks_window > 1000 && checks_start > 5000, ("too few window or start checks"))
    `CHECK(count_start_in_window >= 4, ("START after %0d window slots only", count_start_in_window))
    `CHECK(count_stale_products >= 2, ("the tail off met a large FFE sum %0d times only",
           count_stale_products))

    $display("tail: %0d passed, %0d failed, %0d cycles", passed, failed, cycle_count);
    if (failed > 0) $fatal(1, "tail unit test failed");
    $finish;
  end

  // cycle watchdog
  longint watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      $fatal(1, "watchdog: no verdict after %0d cycles", WatchdogCycles);
    end
  end

endmodule
