// Echo canceller control: the slot scheduler and every operand hek_lanes needs.
// Each slot runs at most one eight-cycle pass (correlate, sum, load, TDR scan or filter)
// chosen from the attempt's slot index, then the LMS update cycles. The lane command is
// built a cycle ahead and registered, so the lanes start every cycle from flops. We also
// keep the TX history, the period sums and load constants, the LMS error with its gear,
// the TDR peak search and the coefficient readback, which reads a head through the tree.
module hek_ecctl
  import hek_pkg::*;
  import hek_ec_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  hek_slot_t      slot_i,
    input  hek_ctl_t       ctl_i,
    input  hek_cfg_t       cfg_i,
    input  hek_tx_t        tx_i,
    input  hek_sample_t    sample_i,
    input  hek_resid_t     resid_i,
    input  hek_coef_req_t  coef_req_i,
    input  hek_lane_rsp_t  lane_rsp_i,
    output hek_lane_cmd_t  lane_cmd_o,
    output hek_tail_ctl_t  tail_ctl_o,
    output hek_ec_status_t status_o,
    output hek_dc_seed_t   dc_seed_o,
    output hek_coef_rsp_t  coef_rsp_o
);

  `include "hek_assert.svh"

  // TX history: pre-delay of 7 symbols, then the 98 symbols the lanes pick from
  localparam int unsigned PreDepth = 7;
  localparam int unsigned HistDepth = EcSpan + 2;
  localparam int unsigned SymPerLane = BankDepth / 2;
  localparam int unsigned PickWidth = 3;

  // attempt slots, less the converter latency
  localparam int unsigned AttemptWidth = SlotIndexWidth + 1;
  localparam int unsigned CorrFirstSlot = CorrFirstPair + 1;
  localparam int unsigned CorrLastSlot = CorrFirstPair + PnPeriod;
  localparam int unsigned TdrLastSlot = FilterFirstSlot - 1;

  // widths of the period sums, load constants and LMS error
  localparam int unsigned SumWidth = WordWidth;
  localparam int unsigned LoadWidth = LoadConstWidth;
  localparam int unsigned ScaleShift = 25;
  localparam int unsigned ScaleWidth = ScaleShift + LoadWidth;
  localparam int unsigned SeedShift = 7;
  localparam int unsigned ClipWidth = 16;
  localparam int unsigned ErrorWidth = ResidWidth + 8;
  // the far end is in the residual from CONVERGE on, so those gears start at 2^-8
  localparam logic [4:0] GearShiftOffset = 5'd8;
  localparam int unsigned StopCycles = PairGapMax;
  localparam logic [7:0] NoLag = 8'd255;

  localparam logic signed [AdcWidth-1:0] AdcCodeMax = $signed({1'b0, {(AdcWidth - 1) {1'b1}}});
  localparam logic signed [AdcWidth-1:0] AdcCodeMin = $signed({1'b1, {(AdcWidth - 1) {1'b0}}});
  localparam logic [ScaleWidth-1:0] ScaleRound = (ScaleWidth'(1'b1) << (ScaleShift - 1)) - 1'b1;
  localparam logic signed [SumWidth:0] SumMax = (SumWidth + 1)'((1 << (SumWidth - 1)) - 1);
  localparam logic signed [SumWidth:0] SumMin = -(SumWidth + 1)'(1 << (SumWidth - 1));
  localparam logic signed [ErrorWidth-1:0] ErrorMax = ErrorWidth'((1 << (WordWidth - 1)) - 1);
  localparam logic signed [ErrorWidth-1:0] ErrorMin = -ErrorWidth'(1 << (WordWidth - 1));
  localparam logic signed [DcWidth+1:0] SeedMax = (DcWidth + 2)'((1 << (DcWidth - 1)) - 1);
  localparam logic signed [DcWidth+1:0] SeedMin = -(DcWidth + 2)'(1 << (DcWidth - 1));

  // pass of a slot from its phase and slot index
  function automatic hek_pass_e plan_of(hek_phase_e phase, logic [SlotIndexWidth-1:0] index,
                                        logic [LatencyWidth-1:0] latency);
    logic [AttemptWidth-1:0] attempt;
    attempt = AttemptWidth'(index) - AttemptWidth'(latency);
    if (index < SlotIndexWidth'(latency)) begin
      return PassNone;
    end
    if (phase inside {PhLoad, PhHold, PhConverge, PhData}
        && attempt >= AttemptWidth'(FilterFirstSlot)) begin
      return PassFilter;
    end
    if (!(phase inside {PhCorrelate, PhLoad})) begin
      return PassNone;
    end
    if (attempt >= AttemptWidth'(CorrFirstSlot) && attempt <= AttemptWidth'(CorrLastSlot)) begin
      return PassCorrelate;
    end
    if (attempt == AttemptWidth'(SumPassSlot)) begin
      return PassSum;
    end
    if (attempt == AttemptWidth'(LoadPassSlot)) begin
      return PassLoad;
    end
    if (attempt >= AttemptWidth'(TdrFirstSlot) && attempt <= AttemptWidth'(TdrLastSlot)) begin
      return PassTdr;
    end
    return PassNone;
  endfunction

  // slot plan
  logic [SlotIndexWidth-1:0] next_index;
  hek_pass_e plan;
  hek_pass_e plan_q;
  hek_pass_e plan_next_q;
  logic window_first_q;
  logic [AttemptWidth-1:0] attempt_slot;
  logic window_first;
  logic [LaneIndexWidth-1:0] tdr_lane;
  logic slot_end;
  logic slot_seen_q;
  logic filter_q;
  logic prev_filter_q;
  logic lms_slot;
  logic frozen;

  // next cycle of the lanes
  hek_lane_step_t step_d;
  hek_lane_step_t step_q;
  hek_pass_e next_pass;
  logic [2:0] next_cycle;
  logic on_time_first;
  logic on_time_more;
  logic lagged;
  logic update_next;
  logic echo0_next;
  logic echo1_next;
  logic [LaneIndexWidth-1:0] lane_next;
  logic [WordIndexWidth-1:0] head_q;
  logic [WordIndexWidth-1:0] head_now;
  logic [WordIndexWidth-1:0] head_next;
  logic phase_next;
  logic [PickWidth-1:0] pick;
  hek_sym_t symbol[NumLanes];

  // TX history
  hek_sym_t tx_pending_q;
  hek_sym_t pre_q[PreDepth];
  hek_sym_t hist_q[HistDepth];
  hek_sym_t hist_entry;
  logic hist_shift;
  logic hist_moved;

  // samples
  logic signed [AdcWidth-1:0] sample_next_q;
  logic signed [AdcWidth-1:0] sample_q[2];
  logic signed [AdcWidth-1:0] sample_now;
  logic sample_clip;

  // period sums, load constants, seed
  hek_pass_e plan_now;
  logic sum_correlate_q;
  logic sum_load_q;
  logic sum_first_q;
  logic sum_index_q;
  logic seed_step_q;
  logic signed [SumWidth-1:0] sum_q[2];
  logic signed [SumWidth-1:0] sum_a;
  logic signed [SumWidth-1:0] sum_b;
  logic signed [SumWidth:0] sum_total;
  logic sum_en;
  logic sum_subtract;
  logic signed [LoadWidth-1:0] load_q[2];
  logic scale0_q;
  logic scale1_q;
  logic [ScaleWidth-1:0] scale_s;
  logic [ScaleWidth-1:0] scale_t;
  logic [ScaleWidth-1:0] scale;
  logic signed [LoadWidth-1:0] load_next;
  logic signed [DcWidth+1:0] seed_wide;
  logic [ClipWidth-1:0] clip_q;

  // LMS error and gear
  logic signed [ResidWidth-1:0] resid_q[2];
  logic check_q;
  logic hold_q;
  logic [GearAgeWidth-1:0] age_q;
  logic age_counting_q;
  logic [4:0] gear_shift_now;
  logic signed [ErrorWidth-1:0] error_wide;
  logic signed [ErrorWidth-1:0] error_shifted;
  logic signed [WordWidth-1:0] error;

  // TDR scan
  logic tdr_start;
  logic tdr_check_q;
  logic tdr_cut_q;
  logic [7:0] tdr_tap_q;
  logic signed [CoefWidth-1:0] tdr_value;
  logic [CoefWidth-1:0] tdr_abs_value;
  logic [CoefWidth-1:0] tdr_abs_best;
  logic [7:0] best_lag;
  logic signed [CoefWidth-1:0] best_amplitude;
  logic tdr_replace;
  logic tdr_last;
  logic [7:0] tdr_lag_q;
  logic signed [CoefWidth-1:0] tdr_amplitude_q;

  // readback
  logic read_pending_q;
  logic [7:0] read_index_q;
  logic read_done_q;
  logic read_target_q;
  logic read_capture;
  logic read_target;
  logic tree_busy;
  logic strobes_stopped;
  logic spin_q;
  logic [WordIndexWidth-1:0] spin_count_q;
  logic spin_begin;
  logic spinning;
  logic [WordIndexWidth-1:0] spin_from;
  logic first_q;
  logic wrong_first;

  // bank clear after reset
  logic cleared_q;

  // plan of the current slot; ctl_i is stable from slot cycle 0
  assign plan = plan_of(ctl_i.phase, ctl_i.slot_index, ctl_i.conv_latency);
  assign next_index = ctl_i.slot_index + SlotIndexWidth'(ctl_i.slot_index != '1);
  assign attempt_slot = AttemptWidth'(ctl_i.slot_index) - AttemptWidth'(ctl_i.conv_latency);
  assign window_first = attempt_slot == AttemptWidth'(CorrFirstSlot);
  assign tdr_lane = LaneIndexWidth'(attempt_slot - AttemptWidth'(TdrFirstSlot));
  assign slot_end = slot_i.strobe && slot_i.phase;

  // The next slot's plan is only needed in the cycle of its phase-1 strobe, which never falls
  // on slot cycle 0, so a register in step with ctl_i is in time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_next_q <= PassNone;
    end else begin
      plan_next_q <= plan_of(ctl_i.phase, next_index, ctl_i.conv_latency);
    end
  end

  // slot flags, and the plan again for the work that starts in slot cycle 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen_q <= 1'b0;
      filter_q <= 1'b0;
      prev_filter_q <= 1'b0;
      plan_q <= PassNone;
      window_first_q <= 1'b0;
    end else if (slot_i.slot_start) begin
      slot_seen_q <= 1'b1;
      filter_q <= plan == PassFilter;
      prev_filter_q <= filter_q;
      plan_q <= plan;
      window_first_q <= window_first;
    end
  end

  // LMS slot: this slot and the one before filter. EC_FREEZE, a HOLD slot and an error from
  // a HOLD pair keep the update cycles as plain rotations, so h advances as usual. Like the
  // gear, EC_FREEZE is read a cycle before the update cycle.
  assign lms_slot = filter_q && prev_filter_q;
  assign frozen = cfg_i.ec_freeze || ctl_i.phase == PhHold || hold_q;

  // Pass schedule of the next cycle. Filter, sum and TDR passes run in slot cycles 0 to 7,
  // so their first cycle is planned in the phase-1 strobe cycle from the predicted plan. A
  // phase change at that slot start can only end the passes, and such a wrong first cycle
  // writes no word. Correlation and load passes write every word, so they wait for the
  // slot's own plan and run one cycle late, in slot cycles 1 to 8.
  assign on_time_first = slot_end && plan_next_q inside {PassFilter, PassSum, PassTdr};
  assign on_time_more = slot_seen_q && !slot_end && plan inside {PassFilter, PassSum, PassTdr}
      && slot_i.slot_cycle < 4'(PassCycles - 1);
  assign lagged = slot_seen_q && plan inside {PassCorrelate, PassLoad}
      && slot_i.slot_cycle < 4'(PassCycles);
  assign update_next = lms_slot && !slot_end
      && slot_i.slot_cycle inside {4'(PassCycles - 1), 4'(PassCycles)};

  always_comb begin
    next_pass  = PassNone;
    next_cycle = 3'(slot_i.slot_cycle + 1'b1);
    lane_next  = tdr_lane;
    if (on_time_first) begin
      next_pass  = plan_next_q;
      next_cycle = '0;
      lane_next  = tdr_lane + 1'b1;
    end else if (lagged) begin
      next_pass  = plan;
      next_cycle = 3'(slot_i.slot_cycle);
    end else if (on_time_more) begin
      next_pass = plan;
    end
  end

  // head index, relabelled to 0 at the first PROBE slot
  assign head_now   = ctl_i.attempt_start ? '0 : head_q;
  assign head_next  = head_now + WordIndexWidth'(step_q.cmd.shift);
  assign phase_next = head_next[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= head_next;
    end
  end

  // echo estimates leave in the cycles after the pass
  assign echo0_next = slot_seen_q && !slot_end && slot_i.slot_cycle == 4'(PassCycles - 1);
  assign echo1_next = step_q.cmd.echo_valid && !step_q.cmd.echo_phase;

  // The TX history shifts at the end of slot cycle 7, once the lane commands of cycles 0 to 7
  // are out, so the next slot's first cycle reads it aligned, whatever the slot length. A
  // slot cut before cycle 7 shifts at its end. The second update cycle picks one lower.
  assign hist_shift = slot_i.slot_cycle == 4'(PassCycles - 1)
      || (slot_end && slot_i.slot_cycle < 4'(PassCycles - 1));
  assign hist_moved = slot_i.slot_cycle >= 4'(PassCycles);

  always_comb begin
    hist_entry = tx_pending_q;
    for (int unsigned index = 1; index <= PreDepth; index++) begin
      if (ctl_i.conv_latency == LatencyWidth'(index)) begin
        hist_entry = pre_q[index-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hist_shift) begin
      tx_pending_q <= '0;
      pre_q[0] <= tx_pending_q;
      for (int unsigned index = 1; index < PreDepth; index++) begin
        pre_q[index] <= pre_q[index-1];
      end
      hist_q[0] <= hist_entry;
      for (int unsigned index = 1; index < HistDepth; index++) begin
        hist_q[index] <= hist_q[index-1];
      end
    end else if (tx_i.valid) begin
      tx_pending_q <= tx_i.symbol;
    end
  end

  // raw samples: the pass of slot s uses pair s-1, phase 0 is handed over at the slot end
  always_ff @(posedge clk_i) begin
    if (sample_i.valid && !sample_i.phase) begin
      sample_next_q <= sample_i.data;
    end
    if (slot_end) begin
      sample_q[0] <= sample_next_q;
    end
    if (sample_i.valid && sample_i.phase) begin
      sample_q[1] <= sample_i.data;
    end
  end

  // The period sums and Q_p are taken in slot cycles 1 and 2, phase 0 first, and the seed
  // in cycle 3. Both samples of the pair are there by then.
  assign plan_now = slot_i.slot_start ? plan : plan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_correlate_q <= 1'b0;
      sum_load_q <= 1'b0;
      sum_first_q <= 1'b0;
      sum_index_q <= 1'b0;
      seed_step_q <= 1'b0;
    end else begin
      sum_correlate_q <= !slot_end && slot_i.slot_cycle < 4'd2 && plan_now == PassCorrelate;
      sum_load_q <= !slot_end && slot_i.slot_cycle < 4'd2 && plan_now == PassLoad;
      sum_first_q <= slot_i.slot_start ? window_first : window_first_q;
      sum_index_q <= slot_i.slot_cycle == 4'd1;
      seed_step_q <= !slot_end && slot_i.slot_cycle == 4'd2 && plan_q == PassLoad;
    end
  end

  assign sample_now  = sample_q[sum_index_q];
  assign sample_clip = sample_now == AdcCodeMin || sample_now == AdcCodeMax;

  // shared adder for the period sums, Q_p and the seed
  always_comb begin
    sum_en = 1'b0;
    sum_subtract = 1'b0;
    sum_a = sum_q[sum_index_q];
    sum_b = SumWidth'(sample_now);
    if (sum_correlate_q) begin
      sum_en = 1'b1;
      if (sum_first_q) begin
        sum_a = '0;
      end
    end else if (sum_load_q) begin
      sum_en = 1'b1;
      sum_subtract = 1'b1;
      sum_b = ~SumWidth'(load_q[sum_index_q]);
    end else if (seed_step_q) begin
      sum_en = 1'b1;
      sum_a  = sum_q[0];
      sum_b  = sum_q[1];
    end
  end

  assign sum_total = (SumWidth + 1)'(sum_a) + (SumWidth + 1)'(sum_b) + $signed(
      (SumWidth + 1)'(sum_subtract)
  );

  // Load constant C_p = floor((262920*T_p - 733*S_p + 2^24 - 1) / 2^25), which equals
  // S_p - Q_p. C_p fits in 19 bits, so the sum is formed modulo 2^44. The head index is 0 in the sum
  // pass, so T_0 is complete in cycle 7 and T_1 in cycle 8, and both constants are ready
  // before the load pass needs them in the next slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale0_q <= 1'b0;
      scale1_q <= 1'b0;
    end else begin
      scale0_q <= slot_seen_q && plan_q == PassSum && slot_i.slot_cycle == 4'(PassCycles - 2);
      scale1_q <= scale0_q;
    end
  end

  assign scale_s = $unsigned(ScaleWidth'(sum_q[scale1_q]));
  assign scale_t = $unsigned(ScaleWidth'(scale1_q ? lane_rsp_i.acc1 : lane_rsp_i.acc0));
  assign scale = (scale_t << 18) + (scale_t << 9) + (scale_t << 8) + (scale_t << 3)
      - (scale_s << 10) + (scale_s << 8) + (scale_s << 5) + (scale_s << 2) - scale_s + ScaleRound;
  assign load_next = $signed(LoadWidth'(scale >> ScaleShift));

  // seed = sat20(((Q_0 + Q_1) >>> 7 + 1) >>> 1), the same as (Q_0 + Q_1 + 128) >>> 8
  assign seed_wide = ((DcWidth + 2)'(sum_q[0]) + (DcWidth + 2)'(1)) >>> 1;

  // the TDR scan keeps its best tap in sum_q[0], from its first select on
  assign tdr_start = next_pass == PassTdr && next_cycle == '0 && lane_next == '0;

  always_ff @(posedge clk_i) begin
    if (sum_en) begin
      if (seed_step_q) begin
        sum_q[0] <= SumWidth'(sum_total >>> SeedShift);
      end else begin
        sum_q[sum_index_q] <= SumWidth'(sum_total);
      end
    end else if (tdr_start) begin
      sum_q[0] <= $signed({NoLag, {CoefWidth{1'b0}}});
    end else if (tdr_replace) begin
      sum_q[0] <= $signed({tdr_tap_q, tdr_value});
    end
    if (scale0_q || scale1_q) begin
      load_q[scale1_q] <= load_next;
    end
  end

  // clip count over the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_q <= '0;
    end else if (sum_correlate_q) begin
      if (sum_first_q && !sum_index_q) begin
        clip_q <= ClipWidth'(sample_clip);
      end else if (sample_clip && clip_q != '1) begin
        clip_q <= clip_q + 1'b1;
      end
    end
  end

  // residual of the previous pair and its gear
  always_ff @(posedge clk_i) begin
    if (resid_i.valid) begin
      resid_q[resid_i.phase] <= resid_i.value;
      check_q <= resid_i.pair_phase == PhLoad;
      hold_q <= resid_i.pair_phase == PhHold;
    end
  end

  // Age of the previous slot's pair, whose residual drives the update. It stays 0 for the
  // first two slots of CONVERGE, because the first one updates from a LOAD or HOLD pair.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      age_counting_q <= 1'b0;
    end else if (ctl_i.converge_start) begin
      age_q <= '0;
      age_counting_q <= 1'b0;
    end else if (slot_i.slot_start) begin
      age_counting_q <= 1'b1;
      if (age_counting_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // The error is formed a cycle before its update cycle, so a gear written in slot cycle 7
  // or 8 applies from the next slot.
  always_comb begin
    if (check_q) begin
      gear_shift_now = {1'b0, cfg_i.check_shift};
    end else begin
      gear_shift_now = {1'b0, gear_shift(cfg_i.ec_gears, age_q)} + GearShiftOffset;
    end
  end

  assign error_wide = ErrorWidth'(resid_q[phase_next]) <<< 8;
  assign error_shifted = error_wide >>> gear_shift_now;
  assign error = error_shifted > ErrorMax ? WordWidth'(ErrorMax)
      : error_shifted < ErrorMin ? WordWidth'(ErrorMin) : WordWidth'(error_shifted);

  // Readback: the word is captured through the tree when it is at the head and the tree
  // is free. In slots without a pass, and once strobes stop, the banks spin eight times.
  assign tree_busy = next_pass inside {PassFilter, PassSum, PassTdr};
  assign read_capture = cleared_q && read_pending_q && head_next == read_index_q[WordIndexWidth-1:0]
      && (!tree_busy || (next_pass == PassTdr && lane_next == read_index_q[7:WordIndexWidth]));
  assign read_target = next_pass != PassTdr && !slot_end && slot_i.slot_cycle == 4'(PassCycles);
  assign strobes_stopped = !slot_end
      && (!(slot_seen_q || slot_i.slot_start) || slot_i.slot_cycle >= 4'(StopCycles - 1));
  assign spin_begin = read_pending_q && !spin_q
      && ((slot_end && plan_next_q == PassNone) || strobes_stopped);
  assign spinning = spin_q ? !(slot_end && plan_next_q != PassNone) : spin_begin || wrong_first;

  // A first pass cycle whose slot turns out to have no pass rotated the banks once, so seven
  // more rotations bring h back to where the slot started.
  assign wrong_first = first_q && slot_i.slot_start && plan == PassNone;
  assign spin_from = wrong_first ? WordIndexWidth'(1) : spin_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_index_q <= '0;
      spin_q <= 1'b0;
      spin_count_q <= '0;
      first_q <= 1'b0;
    end else begin
      first_q <= on_time_first;
      if (coef_req_i.start) begin
        read_pending_q <= coef_req_i.bank == BankEc && coef_req_i.index < 8'(NumEcTaps);
        read_index_q   <= coef_req_i.index;
      end else if (read_capture) begin
        read_pending_q <= 1'b0;
      end
      if (spinning) begin
        spin_q <= spin_from != '1;
        spin_count_q <= spin_from + 1'b1;
      end else begin
        spin_q <= 1'b0;
        spin_count_q <= '0;
      end
    end
  end

  // per-lane symbol: the filter uses x[s-1-L-j], correlation and LMS x[s-2-L-j]
  assign pick = PickWidth'(head_next[WordIndexWidth-1:1]) + PickWidth'(next_pass != PassFilter)
      + PickWidth'(update_next && hist_moved);

  // lane command of the next cycle
  always_comb begin
    step_d = '0;
    step_d.cmd.shift = next_pass != PassNone || update_next || spinning;
    step_d.cmd.acc_phase = read_target;
    step_d.cmd.acc_first = 1'b1;
    step_d.cmd.lane = read_index_q[7:WordIndexWidth];
    case (next_pass)
      PassCorrelate: begin
        step_d.cmd.alu_op  = window_first ? AluFirst : AluAdd;
        step_d.cmd.operand = WordWidth'(sample_q[phase_next]);
        step_d.cmd.first   = window_first;
      end
      PassLoad: begin
        step_d.cmd.alu_op  = AluLoad;
        step_d.cmd.operand = WordWidth'(load_q[phase_next]) <<< 1;
      end
      PassFilter, PassSum: begin
        step_d.cmd.tree_op   = TreeProduct;
        step_d.cmd.acc_phase = phase_next;
        step_d.cmd.acc_first = next_cycle < 3'd2;
        step_d.cmd.acc_tail  = next_pass == PassFilter;
      end
      PassTdr: begin
        step_d.cmd.tree_op   = TreeSelect;
        step_d.cmd.lane      = lane_next;
        step_d.cmd.acc_phase = 1'b0;
        step_d.tdr           = 1'b1;
      end
      PassNone: ;
      default:  ;
    endcase
    if (update_next && !frozen) begin
      step_d.cmd.alu_op  = AluAdd;
      step_d.cmd.operand = error;
    end
    if (read_capture && !tree_busy) begin
      step_d.cmd.tree_op = TreeSelect;
    end
    step_d.capture = read_capture && !coef_req_i.start;

    // the symbol of lane l is hist_q[4l + pick]
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      symbol[lane] = '0;
      for (int unsigned offset = 0; offset <= SymPerLane + 1; offset++) begin
        if (pick == PickWidth'(offset)) begin
          symbol[lane] = hist_q[SymPerLane*lane+offset];
        end
      end
      if (next_pass == PassSum) begin
        symbol[lane] = 2'sd1;
      end
      step_d.cmd.plus[lane] = step_d.cmd.alu_op == AluLoad
          || ((step_d.cmd.alu_op != AluHold || step_d.cmd.tree_op == TreeProduct)
              && symbol[lane] == 2'sd1);
      step_d.cmd.minus[lane] = step_d.cmd.alu_op != AluLoad
          && (step_d.cmd.alu_op != AluHold || step_d.cmd.tree_op == TreeProduct)
          && symbol[lane] == -2'sd1;
    end

    step_d.cmd.echo_valid = echo0_next || echo1_next;
    step_d.cmd.echo_phase = echo1_next;
    step_d.cmd.echo_zero  = !filter_q;

    // The bank words have no reset, so the first eight cycles shift zeros in through the ALU
    // to give a readback before the first correlation pass a defined value.
    if (!cleared_q) begin
      step_d.cmd.shift = 1'b1;
      step_d.cmd.first = 1'b1;
    end
  end

  // the head index counts the clear shifts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b0;
    end else if (head_next == '1) begin
      cleared_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_d;
    end
  end

  assign lane_cmd_o = step_q.cmd;

  // TDR scan, compared the cycle after the lanes select its head
  assign best_lag = sum_q[0][WordWidth-1:CoefWidth];
  assign best_amplitude = $signed(sum_q[0][CoefWidth-1:0]);
  assign tdr_value = $signed(lane_rsp_i.acc0[CoefWidth-1:0]);
  assign tdr_abs_value = $unsigned(tdr_value[CoefWidth-1] ? -tdr_value : tdr_value);
  assign tdr_abs_best = $unsigned(best_amplitude[CoefWidth-1] ? -best_amplitude : best_amplitude);
  assign tdr_replace = tdr_check_q && tdr_tap_q >= cfg_i.tdr_start
      && (best_lag == NoLag || tdr_abs_value > tdr_abs_best);
  assign tdr_last = tdr_check_q && tdr_tap_q == 8'(NumEcTaps - 1) && !tdr_cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdr_check_q <= 1'b0;
      tdr_cut_q <= 1'b0;
      tdr_tap_q <= '0;
      tdr_lag_q <= NoLag;
      tdr_amplitude_q <= '0;
      read_done_q <= 1'b0;
      read_target_q <= 1'b0;
    end else begin
      tdr_check_q <= step_q.tdr;

      // An 8-cycle slot still reads its eight words, but as a cut slot it publishes nothing.
      if (tdr_start) begin
        tdr_cut_q <= 1'b0;
      end else if (slot_end && plan_q == PassTdr && slot_i.slot_cycle < 4'(PassCycles)) begin
        tdr_cut_q <= 1'b1;
      end

      tdr_tap_q <= {step_q.cmd.lane, head_q};
      if (tdr_last) begin
        tdr_lag_q <= tdr_replace ? tdr_tap_q : best_lag;
        tdr_amplitude_q <= tdr_replace ? tdr_value : best_amplitude;
      end
      read_done_q   <= step_q.capture && !coef_req_i.start;
      read_target_q <= step_q.cmd.acc_phase;
    end
  end

  assign coef_rsp_o.valid = read_done_q;
  assign coef_rsp_o.data = CoefWidth'(read_target_q ? lane_rsp_i.acc1 : lane_rsp_i.acc0);

  // echo tail
  assign tail_ctl_o.symbol = hist_q[EcSpan];
  assign tail_ctl_o.symbol_next = hist_q[EcSpan-1];
  assign tail_ctl_o.correlate = plan_q == PassCorrelate;
  assign tail_ctl_o.window_first = window_first_q;
  assign tail_ctl_o.sample = sample_now;
  assign tail_ctl_o.load0 = load_q[0];
  assign tail_ctl_o.load1 = load_q[1];

  // status
  assign status_o.clip_over = clip_q > cfg_i.clip_limit;
  assign status_o.loaded = slot_seen_q && plan_q == PassLoad
      && slot_i.slot_cycle == 4'(PassCycles - 1);
  assign status_o.tdr_done = tdr_last;
  assign status_o.tdr_lag = tdr_lag_q;
  assign status_o.tdr_amplitude = tdr_amplitude_q;

  assign dc_seed_o.valid = status_o.loaded;
  assign dc_seed_o.value = seed_wide > SeedMax ? DcWidth'(SeedMax)
      : seed_wide < SeedMin ? DcWidth'(SeedMin) : DcWidth'(seed_wide);

  // assertions
  // S_p stays within 27 bits and Q_p within 28, so the shared adder needs no saturation
  `HEK_ASSERT(a_sum_no_wrap,
              sum_en && !seed_step_q |-> (sum_total <= SumMax && sum_total >= SumMin))
  `HEK_ASSERT(a_clip_no_wrap,
              clip_q == '1 && !(sum_first_q && sum_correlate_q && !sum_index_q) |=> clip_q == '1)
  `HEK_ASSERT(a_error_no_wrap, update_next |-> (error[WordWidth-1] == error_shifted[ErrorWidth-1]))
  `HEK_ASSERT(a_age_no_wrap,
              age_q == '1 && slot_i.slot_start && !ctl_i.converge_start |=> age_q == '1)
  `HEK_ASSERT(a_hold_frozen, update_next && ctl_i.phase == PhHold |-> step_d.cmd.alu_op == AluHold)
  // every startup pass starts at h = 0; a cut slot can leave another h, but fails the attempt
  `HEK_ASSERT(a_head_zero_lagged, lagged && slot_i.slot_start |-> head_next == '0)
  `HEK_ASSERT(a_head_zero_on_time,
              first_q && slot_i.slot_start && plan inside {PassSum, PassTdr} |-> head_q == '0)
  // the prediction of the next slot's plan is only ever wrong towards no pass
  `HEK_ASSERT(a_plan_predicted, slot_i.slot_start && slot_seen_q && plan != PassNone |-> $past
                                (plan_next_q) == plan)
  `HEK_ASSERT(a_update_alone, update_next |-> next_pass == PassNone)
  `HEK_ASSERT(a_clear_alone, !cleared_q |-> next_pass == PassNone && !update_next)
  // both update errors of a slot are formed from the same residuals
  `HEK_ASSERT(a_resid_not_before_update,
              resid_i.valid && lms_slot |-> slot_i.slot_cycle != 4'(PassCycles - 1))
  `HEK_ASSERT(a_load_known, step_d.cmd.alu_op == AluLoad |-> !$isunknown(step_d.cmd.operand))
  `HEK_ASSERT_KNOWN(a_step_known, {step_q.cmd.shift, step_q.cmd.alu_op, step_q.cmd.tree_op,
                                   step_q.capture})
  `HEK_ASSERT_KNOWN(a_status_known, {status_o.loaded, status_o.tdr_done, status_o.clip_over})
  `HEK_ASSERT_KNOWN(a_rsp_known, coef_rsp_o.valid)
  `HEK_COVER(c_capture_in_update, read_capture && update_next)
  `HEK_COVER(c_capture_in_tdr, read_capture && next_pass == PassTdr)
  `HEK_COVER(c_capture_in_correlate, read_capture && next_pass == PassCorrelate)
  `HEK_COVER(c_spin_stopped, spin_begin && strobes_stopped)
  `HEK_COVER(c_plan_wrong, slot_i.slot_start && slot_seen_q && $past(plan_next_q) != plan)

endmodule
