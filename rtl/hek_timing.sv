// Phase interpolator steps from firmware requests and from the slave-mode timing loop.
// A Mueller-Mueller detector on the slicer input and the decisions drives a second-order
// loop once per symbol, and each 2^(14 + KI_SHIFT) of accumulated phase becomes one step
// in cycle 2 of the first slot that starts 18 cycles or more after the symbol's pair.
// The proportional gain is KI_SHIFT until the mse has stayed below GATE_THR for 1,024
// symbols in a row, and KI_SHIFT - KP_SHIFT from then to the end of the attempt.
module hek_timing
  import hek_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hek_slot_t                       slot_i,
    input  hek_ctl_t                        ctl_i,
    input  hek_cfg_t                        cfg_i,
    input  hek_cmd_t                        cmd_i,
    // the loop reads q, d and their valid
    /* verilator lint_off UNUSEDSIGNAL */
    input  hek_slicer_t                     slicer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [GearAgeWidth-1:0] age_i,
    input  hek_measure_t                    measure_i,
    input  logic                            mse_below_i,
    output hek_sym_t                        measure_sign_o,
    output logic                            pi_step_o,
    output logic                            pi_dir_o
);

  `include "hek_assert.svh"

  localparam int unsigned DetectorWidth = SlicerWidth;
  localparam int unsigned IntegWidth = 22;
  localparam int unsigned PaccWidth = 32;
  localparam int unsigned GainMax = 15;
  localparam int unsigned ShiftedWidth = SlicerWidth + GainMax;
  localparam int unsigned TermWidth = PaccWidth + 1;
  localparam int unsigned SumWidth = PaccWidth + 3;
  localparam int unsigned StepExpBase = 14;
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned AcquireWidth = $clog2(TimingAcquireSymbols) + 1;
  // abs(r) over the measured pairs of one phase less that of the other
  localparam int unsigned MeasureWidth = EqWidth + unsigned'($clog2(MasterMeasurePairs)) + 1;
  localparam int unsigned AgeWidth = 5;
  localparam logic [AgeWidth-1:0] AgeStep = AgeWidth'(TimingStepCycles);
  localparam logic [AgeWidth-1:0] AgeFirstStep = AgeWidth'(TimingStepCycles - 2);
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(TimingStepCycles + DacCycle);
  localparam logic DirLater = 1'b0;
  localparam logic DirEarlier = 1'b1;

  typedef logic signed [DetectorWidth-1:0] detector_t;
  typedef logic signed [IntegWidth-1:0] integ_t;
  typedef logic signed [PaccWidth-1:0] pacc_t;
  typedef logic signed [ShiftedWidth-1:0] shifted_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [MeasureWidth-1:0] measure_t;

  localparam integ_t IntegMax = integ_t'(2 ** (IntegWidth - 1) - 1);
  localparam integ_t IntegMin = integ_t'(-(2 ** (IntegWidth - 1)));
  localparam pacc_t PaccMax = $signed({1'b0, {(PaccWidth - 1) {1'b1}}});
  localparam pacc_t PaccMin = $signed({1'b1, {(PaccWidth - 1) {1'b0}}});

  logic step_cycle;
  logic slot_end;
  logic symbol_in;
  logic symbol_q;
  logic loop_run;
  logic run_q;
  logic adjust_q;

  assign step_cycle = slot_i.slot_cycle == 4'(DacCycle);
  assign slot_end   = slot_i.strobe && slot_i.phase;
  assign symbol_in  = slicer_i.valid;

  // Loop configuration
  // ROLE, TIMING_FREEZE and the gains of symbol m are those at the phase-1 strobe of its
  // pair, but the symbol reaches the loop only after the strobe of the next pair. The
  // settings of each equalizer pair therefore wait in a queue, oldest at the head, until
  // its symbol is done with them. Three places are needed when an extra strobe ends a
  // slot early, before the symbol two pairs back is done.
  typedef struct packed {
    logic run;
    logic [3:0] gain;
    logic [3:0] ki_shift;
  } loop_cfg_t;

  logic pair_end;
  logic symbol_done;
  logic [1:0] queued_q;
  logic [1:0] queued_left;
  loop_cfg_t pair_cfg;
  loop_cfg_t symbol_cfg;
  loop_cfg_t cfg_queue_q[QueueDepth];

  assign pair_end = slot_end && (ctl_i.phase == PhConverge || ctl_i.phase == PhData);
  assign pair_cfg.run = ctl_i.role && !cfg_i.timing_freeze;
  assign pair_cfg.gain = cfg_i.ki_shift > cfg_i.kp_shift ? cfg_i.ki_shift - cfg_i.kp_shift : '0;
  assign pair_cfg.ki_shift = cfg_i.ki_shift;

  // a symbol whose loop does not run is done a cycle after it arrives, else after its step
  assign symbol_done = (symbol_q && !run_q) || adjust_q;
  assign queued_left = queued_q - 2'(symbol_done);
  assign symbol_cfg = cfg_queue_q[0];

  // Every queued pair has its symbol before the next first CONVERGE slot, which
  // a_queue_empty_at_start checks. The queue is emptied there all the same, so that a
  // symbol lost upstream cannot hand its place and settings to the next attempt.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      cfg_queue_q <= '{default: '0};
    end else begin
      queued_q <= ctl_i.converge_start ? '0 : queued_left + 2'(pair_end);
      if (symbol_done) begin
        cfg_queue_q[0] <= cfg_queue_q[1];
        cfg_queue_q[1] <= cfg_queue_q[2];
      end
      if (pair_end) begin
        cfg_queue_q[queued_left] <= pair_cfg;
      end
    end
  end

  // pair ages
  // Each queued pair counts the cycles since its phase-1 strobe, up to AgeMax, for the
  // slot of its step.
  logic [AgeWidth-1:0] age_queue_q[QueueDepth];
  logic [AgeWidth-1:0] age_moved  [QueueDepth];
  logic [AgeWidth-1:0] pair_age;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      age_moved[i] = (symbol_done && i < QueueDepth - 1) ? age_queue_q[(i + 1) % QueueDepth]
                                                         : age_queue_q[i];
      if (age_moved[i] != AgeMax) begin
        age_moved[i] = age_moved[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_queue_q <= '{default: '0};
    end else begin
      age_queue_q <= age_moved;
      if (pair_end) begin
        age_queue_q[queued_left] <= AgeWidth'(1);
      end
    end
  end

  assign pair_age = age_queue_q[0];

  // Acquisition
  // A slave judges every symbol from m_c, frozen loop or not, with the mse after it.
  // The judgment comes a cycle after the symbol leaves the slicer, so the gain of the
  // next symbol already follows it. The top bit of the count is the tracking state.
  logic [AcquireWidth-1:0] below_q;
  logic tracking;
  logic [3:0] loop_gain;

  assign tracking = below_q[AcquireWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_q <= '0;
    end else if (ctl_i.converge_start) begin
      below_q <= '0;
    end else if (symbol_q && ctl_i.role && !tracking) begin
      below_q <= mse_below_i ? below_q + 1'b1 : '0;
    end
  end

  assign loop_gain = tracking ? symbol_cfg.gain : symbol_cfg.ki_shift;

  // Loop stages
  // The integrator takes u in the cycle that symbol m leaves the slicer, the phase sum
  // follows in the next cycle and the step in the third. age_i counts m + 1 - m_c then.
  logic started;

  assign started  = age_i > GearAgeWidth'(TimingStartSymbols);
  assign loop_run = symbol_in && symbol_cfg.run && started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_q <= 1'b0;
      run_q    <= 1'b0;
      adjust_q <= 1'b0;
    end else begin
      symbol_q <= symbol_in;
      run_q    <= loop_run;
      adjust_q <= run_q;
    end
  end

  // Detector
  // u = d[m-1] * q[m] - d[m] * q[m-1], each product a selection with its negation taken as
  // the complement and a carry. A decision is nonzero only beyond half the slicer level, so
  // abs(u) stays below 2^19 and u fits the word that holds q[m-1]. That word keeps u for the
  // phase sum and takes q[m] at its end, which the slicer holds until the next symbol at
  // least nine cycles on. The phase-sum adder is idle in the cycle the symbol arrives, so
  // it forms u there.
  logic signed [SlicerWidth-1:0] held_q;
  hek_sym_t d_before_q;
  logic signed [SlicerWidth-1:0] late_term;
  logic signed [SlicerWidth-1:0] early_term;
  logic late_carry;
  logic early_carry;
  detector_t detector;
  pacc_t sum_pacc;
  sum_t pacc_full;

  always_comb begin
    late_term  = '0;
    late_carry = 1'b0;
    if (d_before_q == 2'sd1) begin
      late_term = slicer_i.q;
    end else if (d_before_q == -2'sd1) begin
      late_term  = ~slicer_i.q;
      late_carry = 1'b1;
    end
    early_term  = '0;
    early_carry = 1'b0;
    if (slicer_i.d == 2'sd1) begin
      early_term  = ~held_q;
      early_carry = 1'b1;
    end else if (slicer_i.d == -2'sd1) begin
      early_term = held_q;
    end
  end

  assign detector = detector_t'(pacc_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      d_before_q <= 2'sd0;
    end else begin
      if (loop_run) begin
        held_q <= detector;
      end else if (symbol_q) begin
        held_q <= slicer_i.q;
      end
      if (symbol_q) begin
        d_before_q <= slicer_i.d;
      end
    end
  end

  // Loop filter
  // In the step cycle the adder of the phase sum takes 2^e off pacc towards zero.
  logic measure_run;
  measure_t measure_sum_q;
  integ_t integ_base;
  logic loop_fire;
  logic loop_later;
  logic loop_earlier;
  logic [4:0] step_exp;
  detector_t integ_term;
  integ_t integ_q;
  integ_t integ_d;
  pacc_t pacc_q;
  logic [PaccWidth-1:0] step_mask;
  logic pacc_negative;
  logic [PaccWidth-1:0] pacc_bits;
  logic signed [IntegWidth:0] integ_full;
  shifted_t shifted;
  logic shifted_over;
  term_t term;
  term_t sum_term;
  integ_t sum_integ;
  pacc_t pacc_sum;

  assign measure_run = measure_i.valid;
  assign step_exp = 5'(StepExpBase) + 5'(symbol_cfg.ki_shift);
  // ones from the step bit up, which is -2^(14 + KI_SHIFT)
  assign step_mask = {PaccWidth{1'b1}} << step_exp;

  // integrator
  // The FFE sends its main tap measurement in pass cycles, which never meet a symbol
  // of the loop, so the measurement borrows the integrator's adder and keeps its own sum.
  always_comb begin
    integ_term = measure_run ? DetectorWidth'(measure_i.value) : detector;
    integ_base = measure_run ? IntegWidth'(measure_sum_q) : integ_q;
    integ_full = (IntegWidth + 1)'(integ_base) + (IntegWidth + 1)'(integ_term)
        + (IntegWidth + 1)'($signed({1'b0, measure_run && measure_i.carry}));
    if (integ_full > (IntegWidth + 1)'(IntegMax)) begin
      integ_d = IntegMax;
    end else if (integ_full < (IntegWidth + 1)'(IntegMin)) begin
      integ_d = IntegMin;
    end else begin
      integ_d = integ_t'(integ_full);
    end
  end

  // phase sum and step
  // A term of 2^32 or more saturates pacc whatever the other two terms are, so the sum
  // takes it clipped to 33 bits, sign included, and a flag. For the step, -2^e is the
  // mask and +2^e its complement plus one.
  always_comb begin
    shifted = shifted_t'(held_q) <<< loop_gain;
    shifted_over = run_q && $unsigned(shifted[ShiftedWidth-1:PaccWidth]) !=
        {(ShiftedWidth - PaccWidth) {shifted[ShiftedWidth-1]}};
    term = $signed({shifted[ShiftedWidth-1], shifted[TermWidth-2:0]});
    pacc_negative = pacc_q < 0;
    sum_term = run_q ? term : TermWidth'($signed(step_mask ^ {PaccWidth{pacc_negative}}));
    sum_integ = run_q ? integ_q : IntegWidth'($signed({1'b0, pacc_negative}));
    sum_pacc = pacc_q;
    if (!run_q && !adjust_q) begin
      sum_pacc = PaccWidth'(late_term);
      sum_term = TermWidth'(early_term);
      sum_integ =
          IntegWidth'($signed({1'b0, late_carry && early_carry, late_carry != early_carry}));
    end
    pacc_full = SumWidth'(sum_pacc) + SumWidth'(sum_term) + SumWidth'(sum_integ);
    if (shifted_over) begin
      pacc_sum = term[TermWidth-1] ? PaccMin : PaccMax;
    end else if (pacc_full > SumWidth'(PaccMax)) begin
      pacc_sum = PaccMax;
    end else if (pacc_full < SumWidth'(PaccMin)) begin
      pacc_sum = PaccMin;
    end else begin
      pacc_sum = pacc_t'(pacc_full);
    end
  end

  // pacc >= 2^e has a one from bit e up, and pacc <= -2^e a zero there or equals -2^e
  always_comb begin
    pacc_bits = $unsigned(pacc_q);
    loop_later = !pacc_negative && (pacc_bits & step_mask) != '0;
    loop_earlier = pacc_negative && ((~pacc_bits & step_mask) != '0
        || (pacc_bits & ~step_mask) == '0);
    loop_fire = adjust_q && (loop_later || loop_earlier);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      pacc_q <= '0;
      measure_sum_q <= '0;
    end else if (ctl_i.converge_start) begin
      integ_q <= '0;
      pacc_q <= '0;
      measure_sum_q <= '0;
    end else begin
      if (loop_run) begin
        integ_q <= integ_d;
      end
      if (measure_run) begin
        measure_sum_q <= measure_t'(integ_full);
      end
      if (run_q || loop_fire) begin
        pacc_q <= pacc_sum;
      end
    end
  end

  always_comb begin
    if (measure_sum_q == '0) begin
      measure_sign_o = 2'sd0;
    end else if (measure_sum_q < 0) begin
      measure_sign_o = -2'sd1;
    end else begin
      measure_sign_o = 2'sd1;
    end
  end

  // Loop steps
  // The step of symbol m falls due 16 cycles or more after the phase-1 strobe of pair m,
  // normally in slot m + 2. It is armed at once when the slot under way already started
  // 18 cycles after that strobe, else it waits for the next slot start, one cycle as
  // young if it is 16 cycles old. Two steps meet only after a cut slot or missing
  // strobes, and the earlier one goes out while the later one is dropped, as is an armed
  // step whose slot ends before its step cycle.
  logic slot_ready;
  logic loop_now;
  logic loop_young;
  logic young_q;
  logic young_dir_q;
  logic ready_q;
  logic ready_dir_q;
  logic loop_armed_q;
  logic loop_dir_q;
  logic fire_dir;

  assign fire_dir = loop_earlier ? DirEarlier : DirLater;
  assign slot_ready = slot_i.slot_cycle < 4'(DacCycle)
      && pair_age >= AgeStep + AgeWidth'(slot_i.slot_cycle);
  assign loop_now = loop_fire && slot_ready;
  assign loop_young = pair_age < AgeStep - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      young_q      <= 1'b0;
      young_dir_q  <= DirLater;
      ready_q      <= 1'b0;
      ready_dir_q  <= DirLater;
      loop_armed_q <= 1'b0;
      loop_dir_q   <= DirLater;
    end else begin
      young_q <= loop_fire && !loop_now && loop_young;
      if (loop_fire) begin
        young_dir_q <= fire_dir;
      end

      if (slot_i.slot_start) begin
        ready_q <= 1'b0;
      end
      if (young_q && (slot_i.slot_start || !ready_q)) begin
        ready_q     <= 1'b1;
        ready_dir_q <= young_dir_q;
      end else if (loop_fire && !loop_now && !loop_young && (slot_i.slot_start || !ready_q)) begin
        ready_q     <= 1'b1;
        ready_dir_q <= fire_dir;
      end

      if (slot_i.slot_start) begin
        loop_armed_q <= ready_q || loop_now;
        loop_dir_q   <= ready_q ? ready_dir_q : fire_dir;
      end else if (step_cycle) begin
        loop_armed_q <= 1'b0;
      end else if (loop_now && !loop_armed_q) begin
        loop_armed_q <= 1'b1;
        loop_dir_q   <= fire_dir;
      end
    end
  end

  // Firmware requests
  // A request waits for the next slot start and is then armed for that slot's step
  // cycle. A new request replaces an armed one, which then goes out no more.
  logic request_q;
  logic request_dir_q;
  logic armed_q;
  logic dir_q;
  logic issue_dir;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      request_dir_q <= DirLater;
      armed_q       <= 1'b0;
    end else begin
      if (cmd_i.step) begin
        request_q     <= 1'b1;
        request_dir_q <= cmd_i.step_dir;
      end else if (slot_i.slot_start) begin
        request_q <= 1'b0;
      end

      if (cmd_i.step) begin
        armed_q <= 1'b0;
      end else if (slot_i.slot_start) begin
        armed_q <= request_q;
      end else if (step_cycle) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Step output
  // A firmware step takes the step cycle and the loop's step of that slot is lost.
  assign pi_step_o = (armed_q || loop_armed_q) && step_cycle;
  assign issue_dir = armed_q ? request_dir_q : loop_dir_q;
  assign pi_dir_o  = pi_step_o ? issue_dir : dir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_q <= DirLater;
    end else if (pi_step_o) begin
      dir_q <= issue_dir;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // symbols since the first CONVERGE slot and steps in this slot, counted apart from the
  // design's own age and step flags
  int unsigned symbols_seen_q;
  int unsigned slot_steps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbols_seen_q <= 0;
      slot_steps_q   <= 0;
    end else begin
      if (ctl_i.converge_start) begin
        symbols_seen_q <= 0;
      end else if (symbol_in) begin
        symbols_seen_q <= symbols_seen_q + 1;
      end
      if (slot_i.slot_start) begin
        slot_steps_q <= 0;
      end else if (pi_step_o) begin
        slot_steps_q <= slot_steps_q + 1;
      end
    end
  end

  // acquisition counted apart from the design's own count
  int unsigned below_run_q;
  logic acquired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_run_q <= 0;
      acquired_q  <= 1'b0;
    end else if (ctl_i.converge_start) begin
      below_run_q <= 0;
      acquired_q  <= 1'b0;
    end else if (symbol_q && ctl_i.role) begin
      below_run_q <= mse_below_i ? below_run_q + 1 : 0;
      if (mse_below_i && below_run_q + 1 >= TimingAcquireSymbols) begin
        acquired_q <= 1'b1;
      end
    end
  end

  // The step rule with exact cycle counts. Each loop step keeps the cycle of its pair's
  // phase-1 strobe, and at a slot start the oldest step whose strobe lies 18 or more
  // cycles back is expected in that slot while the others that qualify are lost. A step
  // that falls due after its slot started, but before cycle 2, belongs to that slot.
  localparam int unsigned CheckDepth = 8;
  longint cycle_q;
  longint slot_start_at_q;
  longint strobe_at_q[CheckDepth];
  int unsigned strobes_q;
  longint wait_at_q[CheckDepth];
  logic wait_dir_q[CheckDepth];
  int unsigned waits_q;
  logic expect_q;
  logic expect_dir_q;
  logic late_q;
  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      slot_start_at_q <= 0;
      strobe_at_q <= '{default: 0};
      strobes_q <= 0;
      wait_at_q <= '{default: 0};
      wait_dir_q <= '{default: 1'b0};
      waits_q <= 0;
      expect_q <= 1'b0;
      expect_dir_q <= 1'b0;
      late_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      longint strobes[CheckDepth];
      int unsigned count;
      longint waiting[CheckDepth];
      logic waiting_dir[CheckDepth];
      int unsigned waits;
      int unsigned kept;
      longint fired_at;
      longint slot_at;
      logic expected;
      logic expected_dir;
      logic late;
      logic overflow;
      strobes = strobe_at_q;
      count = strobes_q;
      waiting = wait_at_q;
      waiting_dir = wait_dir_q;
      waits = waits_q;
      expected = expect_q;
      expected_dir = expect_dir_q;
      slot_at = slot_i.slot_start ? cycle_q : slot_start_at_q;
      late = 1'b0;
      overflow = 1'b0;
      fired_at = count > 0 ? strobes[0] : cycle_q;

      if (step_cycle) begin
        expected = 1'b0;
      end
      if (loop_fire) begin
        if (waits < CheckDepth) begin
          waiting[waits] = fired_at;
          waiting_dir[waits] = fire_dir;
          waits++;
        end else begin
          overflow = 1'b1;
        end
      end
      if (slot_i.slot_start) begin
        expected = 1'b0;
      end
      if (slot_i.slot_start || (loop_fire && cycle_q - slot_at < longint'(DacCycle))) begin
        kept = 0;
        for (int unsigned i = 0; i < CheckDepth; i++) begin
          if (i < waits) begin
            if (slot_at - waiting[i] >= longint'(TimingStepCycles)) begin
              if (!expected) begin
                expected = 1'b1;
                expected_dir = waiting_dir[i];
              end
            end else begin
              waiting[kept] = waiting[i];
              waiting_dir[kept] = waiting_dir[i];
              kept++;
            end
          end
        end
        waits = kept;
      end
      if (loop_fire && cycle_q - slot_at >= longint'(DacCycle)
          && slot_at - fired_at >= longint'(TimingStepCycles)) begin
        late = 1'b1;
      end

      if (symbol_done && count > 0) begin
        for (int unsigned i = 0; i < CheckDepth - 1; i++) begin
          strobes[i] = strobes[i+1];
        end
        count--;
      end
      if (pair_end) begin
        if (count < CheckDepth) begin
          strobes[count] = cycle_q;
          count++;
        end else begin
          overflow = 1'b1;
        end
      end

      cycle_q <= cycle_q + 1;
      slot_start_at_q <= slot_at;
      strobe_at_q <= strobes;
      strobes_q <= count;
      wait_at_q <= waiting;
      wait_dir_q <= waiting_dir;
      waits_q <= waits;
      expect_q <= expected;
      expect_dir_q <= expected_dir;
      late_q <= late;
      overflow_q <= overflow;
    end
  end

  // u, the integrator and the phase sum at full width
  logic signed [SlicerWidth+1:0] detector_exact;
  logic signed [IntegWidth+1:0] integ_exact;
  logic signed [ShiftedWidth+1:0] pacc_exact;
  pacc_t threshold;

  assign detector_exact = (SlicerWidth + 2)'(late_term) + (SlicerWidth + 2)'(early_term)
      + (SlicerWidth + 2)'($signed(
      {1'b0, late_carry}
  )) + (SlicerWidth + 2)'($signed(
      {1'b0, early_carry}
  ));
  assign integ_exact = (IntegWidth + 2)'(integ_base) + (IntegWidth + 2)'(integ_term)
      + (IntegWidth + 2)'($signed(
      {1'b0, measure_run && measure_i.carry}
  ));
  assign pacc_exact = (ShiftedWidth + 2)'(pacc_q) + (ShiftedWidth + 2)'(shifted)
      + (ShiftedWidth + 2)'(integ_q);
  assign threshold = $signed(PaccWidth'(1'b1) << step_exp);
`endif

  `HEK_ASSERT_KNOWN(a_step_known, {pi_step_o, pi_dir_o})
  `HEK_ASSERT(a_step_one_cycle, pi_step_o |=> !pi_step_o)
  `HEK_ASSERT(a_step_in_step_cycle, pi_step_o |-> step_cycle)
  `HEK_ASSERT(a_dir_held, !pi_step_o |=> $stable(pi_dir_o) || pi_step_o)
  `HEK_ASSERT(a_master_fixed, !ctl_i.role |-> !loop_fire)
  // detector is u only while the phase-sum adder is free
  `HEK_ASSERT(a_detector_zero,
              !run_q && !adjust_q && d_before_q == 2'sd0 && slicer_i.d == 2'sd0 |-> detector == '0)
  `HEK_ASSERT(a_loop_from_start, loop_run |-> symbols_seen_q >= TimingStartSymbols)
  `HEK_ASSERT(a_one_step_per_slot, pi_step_o |-> slot_steps_q == 0 && !slot_i.slot_start)
  `HEK_ASSERT(a_loop_or_measure, !(loop_run && measure_run))
  // q[m] and d[m] are read again up to two cycles after they arrive
  `HEK_ASSERT(a_slicer_held, symbol_q |-> $stable(slicer_i.q) && $stable(slicer_i.d))
  `HEK_ASSERT(a_detector_fits, symbol_in |-> detector_exact == (SlicerWidth + 2)'(detector))
  `HEK_ASSERT(a_update_stages, $onehot0({symbol_in, symbol_q, adjust_q}))
  `HEK_ASSERT(a_queue_in_step, symbol_in |-> queued_q != '0)
  `HEK_ASSERT(a_queue_room, pair_end |-> queued_left < 2'(QueueDepth))
  `HEK_ASSERT(a_queue_empty_at_start, ctl_i.converge_start |-> queued_q == '0)
  // the slot of each loop step, and the acquisition state and gain
  `HEK_ASSERT(
      a_loop_step_rule,
      step_cycle && !armed_q |-> pi_step_o == expect_q && (!pi_step_o || pi_dir_o == expect_dir_q))
  `HEK_ASSERT(a_loop_step_in_time, !late_q && !overflow_q)
  `HEK_ASSERT(a_pair_age_at_step, loop_fire |-> pair_age >= AgeFirstStep)
  `HEK_ASSERT(a_young_alone, young_q |-> !loop_fire)
  `HEK_ASSERT(a_tracks_after_acquire, tracking == acquired_q)
  `HEK_ASSERT(a_gain_while_acquiring, run_q && !tracking |-> loop_gain == symbol_cfg.ki_shift)
  `HEK_ASSERT(a_gain_while_tracking, run_q && tracking |-> loop_gain == symbol_cfg.gain)
  `HEK_ASSERT(
      a_integ_saturates,
      !loop_run || (integ_exact > (IntegWidth + 2)'(IntegMax) ? integ_d == IntegMax : integ_exact < (IntegWidth + 2)'(IntegMin) ? integ_d == IntegMin : (IntegWidth + 2)'(integ_d) == integ_exact))
  // the measurement never wraps its sum, whose terms are at most 2^(EqWidth - 1)
  `HEK_ASSERT(a_measure_exact,
              measure_run |-> (IntegWidth + 2)'(measure_t'(integ_full)) == integ_exact)
  `HEK_ASSERT(
      a_pacc_clip_exact,
      !run_q || (pacc_exact > (ShiftedWidth + 2)'(PaccMax) ? pacc_sum == PaccMax : pacc_exact < (ShiftedWidth + 2)'(PaccMin) ? pacc_sum == PaccMin : (ShiftedWidth + 2)'(pacc_sum) == pacc_exact))
  `HEK_ASSERT(a_step_taken_off,
              loop_fire |-> pacc_sum == pacc_q - (loop_later ? threshold : -threshold))
  `HEK_ASSERT(a_step_later, !adjust_q || loop_later == (pacc_q >= threshold))
  `HEK_ASSERT(a_step_earlier, !adjust_q || loop_earlier == (pacc_q <= -threshold))
  `HEK_COVER(c_loop_step, pi_step_o && !armed_q)
  `HEK_COVER(c_loop_step_lost, step_cycle && armed_q && loop_armed_q)
  `HEK_COVER(c_loop_step_armed_at_once, loop_now)
  `HEK_COVER(c_loop_step_young, young_q)
  `HEK_COVER(c_loop_step_meets_ready, loop_fire && ready_q && !slot_i.slot_start)
  `HEK_COVER(c_tracking, run_q && tracking)
  `HEK_COVER(c_loop_step_in_slot_start, loop_fire && slot_i.slot_start)
  `HEK_COVER(c_integ_saturates, loop_run && (integ_d == IntegMax || integ_d == IntegMin))
  `HEK_COVER(c_pacc_saturates, run_q && (pacc_sum == PaccMax || pacc_sum == PaccMin))
  `HEK_COVER(c_term_over, run_q && shifted_over)
  `HEK_COVER(c_manual_replaces, cmd_i.step && armed_q)

endmodule
