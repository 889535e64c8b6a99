// Echo canceller control: the slot scheduler and every operand hek_lanes needs.
// Each slot runs at most one eight-cycle pass (correlate, sum, load, TDR scan or filter)
// chosen from the attempt's slot index, then the LMS update cycles. We keep the TX
// history, the period sums and load constants, the LMS error with its gear, the TDR
// peak search and the coefficient readback, which reads a head through the tree.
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
    output hek_ec_status_t status_o,
    output hek_dc_seed_t   dc_seed_o,
    output hek_coef_rsp_t  coef_rsp_o
);

  `include "hek_assert.svh"

  // TX history: pre-delay of 7 symbols, then the 97 symbols the lanes pick from
  localparam int unsigned PreDepth = 7;
  localparam int unsigned HistDepth = EcSpan + 1;
  localparam int unsigned SymPerLane = BankDepth / 2;
  localparam int unsigned PickWidth = 3;

  // attempt slots, less the converter latency
  localparam int unsigned AttemptWidth = SlotIndexWidth + 1;
  localparam int unsigned CorrFirstSlot = CorrFirstPair + 1;
  localparam int unsigned CorrLastSlot = CorrFirstPair + PnPeriod;
  localparam int unsigned TdrLastSlot = FilterFirstSlot - 1;

  // widths of the period sums, load constants and LMS error
  localparam int unsigned SumWidth = WordWidth;
  localparam int unsigned LoadWidth = 19;
  localparam int unsigned ScaleWidth = 45;
  localparam int unsigned ScaleShift = 25;
  localparam int unsigned SeedShift = 7;
  localparam int unsigned ClipWidth = 16;
  localparam int unsigned ErrorWidth = ResidWidth + 8;
  // the far end is in the residual from CONVERGE on, so those gears start at 2^-8
  localparam logic [4:0] GearShiftOffset = 5'd8;
  localparam int unsigned StopCycles = PairGapMax;
  localparam logic [7:0] NoLag = 8'd255;

  localparam logic signed [AdcWidth-1:0] AdcCodeMax = $signed({1'b0, {(AdcWidth - 1) {1'b1}}});
  localparam logic signed [AdcWidth-1:0] AdcCodeMin = $signed({1'b1, {(AdcWidth - 1) {1'b0}}});
  localparam logic signed [ScaleWidth-1:0] ScaleRound = ScaleWidth'(1) <<< (ScaleShift - 1);
  localparam logic signed [SumWidth:0] SumMax = (SumWidth + 1)'((1 << (SumWidth - 1)) - 1);
  localparam logic signed [SumWidth:0] SumMin = -(SumWidth + 1)'(1 << (SumWidth - 1));
  localparam logic signed [ErrorWidth-1:0] ErrorMax = ErrorWidth'((1 << (WordWidth - 1)) - 1);
  localparam logic signed [ErrorWidth-1:0] ErrorMin = -ErrorWidth'(1 << (WordWidth - 1));
  localparam logic signed [DcWidth+1:0] SeedMax = (DcWidth + 2)'((1 << (DcWidth - 1)) - 1);
  localparam logic signed [DcWidth+1:0] SeedMin = -(DcWidth + 2)'(1 << (DcWidth - 1));

  // slot plan
  logic [AttemptWidth-1:0] attempt_slot;
  logic attempt_valid;
  logic startup_phase;
  logic filter_phase;
  hek_pass_e plan;
  logic window_first;
  logic [LaneIndexWidth-1:0] tdr_lane;
  logic in_pass;
  logic filter_pass;
  logic seed_step;
  logic pass_cycle0;
  logic pass_cycle1;
  logic slot_end;
  logic slot_seen_q;
  logic filter_q;
  logic prev_filter_q;
  logic echo_late_q;

  // banks
  logic [WordIndexWidth-1:0] head_q;
  logic shift;
  logic word_phase;
  logic update;
  logic lms_slot;

  // TX history
  hek_sym_t tx_pending_q;
  hek_sym_t pre_q[PreDepth];
  hek_sym_t hist_q[HistDepth];
  hek_sym_t hist_entry;
  logic [PickWidth-1:0] pick;

  // samples
  logic signed [AdcWidth-1:0] sample_next_q;
  logic signed [AdcWidth-1:0] sample_q[2];
  logic signed [AdcWidth-1:0] sample_now;
  logic sample_clip;

  // period sums, load constants, seed
  logic signed [SumWidth-1:0] sum_q[2];
  logic signed [SumWidth-1:0] sum_a;
  logic signed [SumWidth-1:0] sum_b;
  logic signed [SumWidth:0] sum_total;
  logic signed [SumWidth-1:0] sum_sat;
  logic sum_en;
  logic sum_index;
  logic signed [LoadWidth-1:0] load_q[2];
  logic scale_en;
  logic scale_phase;
  logic signed [ScaleWidth-1:0] scale_s;
  logic signed [ScaleWidth-1:0] scale_t;
  logic signed [ScaleWidth-1:0] scale;
  logic signed [LoadWidth-1:0] load_next;
  logic signed [DcWidth+1:0] seed_wide;
  logic [ClipWidth-1:0] clip_q;

  // LMS error and gear
  logic signed [ResidWidth-1:0] resid_q[2];
  logic check_q;
  logic hold_q;
  logic frozen;
  logic [GearAgeWidth-1:0] age_q;
  logic age_counting_q;
  logic [4:0] gear_shift_now;
  logic signed [ErrorWidth-1:0] error_wide;
  logic signed [ErrorWidth-1:0] error_shifted;
  logic signed [WordWidth-1:0] error;

  // TDR scan
  logic tdr_pass;
  logic tdr_check_q;
  logic [7:0] tdr_tap;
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
  logic read_capture_q;
  logic read_target_q;
  logic read_capture;
  logic read_target;
  logic tree_busy;
  logic strobes_stopped;
  logic spin_q;
  logic [WordIndexWidth-1:0] spin_count_q;
  logic spin_begin;
  logic spinning;

  // plan of the current slot; ctl_i is stable from slot cycle 0
  assign attempt_slot = AttemptWidth'(ctl_i.slot_index) - AttemptWidth'(ctl_i.conv_latency);
  assign attempt_valid = ctl_i.slot_index >= SlotIndexWidth'(ctl_i.conv_latency);
  assign startup_phase = ctl_i.phase inside {PhCorrelate, PhLoad};
  assign filter_phase = ctl_i.phase inside {PhLoad, PhHold, PhConverge, PhData};
  assign window_first = attempt_slot == AttemptWidth'(CorrFirstSlot);
  assign tdr_lane = LaneIndexWidth'(attempt_slot - AttemptWidth'(TdrFirstSlot));

  always_comb begin
    plan = PassNone;
    if (attempt_valid) begin
      if (filter_phase && attempt_slot >= AttemptWidth'(FilterFirstSlot)) begin
        plan = PassFilter;
      end else if (startup_phase) begin
        if (attempt_slot >= AttemptWidth'(CorrFirstSlot)
            && attempt_slot <= AttemptWidth'(CorrLastSlot)) begin
          plan = PassCorrelate;
        end else if (attempt_slot == AttemptWidth'(SumPassSlot)) begin
          plan = PassSum;
        end else if (attempt_slot == AttemptWidth'(LoadPassSlot)) begin
          plan = PassLoad;
        end else if (attempt_slot >= AttemptWidth'(TdrFirstSlot)
            && attempt_slot <= AttemptWidth'(TdrLastSlot)) begin
          plan = PassTdr;
        end
      end
    end
  end

  assign in_pass = slot_seen_q && plan != PassNone && slot_i.slot_cycle < 4'(PassCycles);
  assign pass_cycle0 = in_pass && slot_i.slot_cycle == 4'd0;
  assign pass_cycle1 = in_pass && slot_i.slot_cycle == 4'd1;
  assign slot_end = slot_i.strobe && slot_i.phase;
  assign filter_pass = in_pass && plan == PassFilter;
  assign seed_step = in_pass && plan == PassLoad && slot_i.slot_cycle == 4'd2;

  // slot flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen_q <= 1'b0;
      filter_q <= 1'b0;
      prev_filter_q <= 1'b0;
      echo_late_q <= 1'b0;
    end else begin
      if (slot_i.slot_start) begin
        slot_seen_q <= 1'b1;
        filter_q <= plan == PassFilter;
        prev_filter_q <= filter_q;
      end
      echo_late_q <= slot_seen_q && slot_i.slot_cycle == 4'(PassCycles);
    end
  end

  // LMS slot: this slot and the one before filter. EC_FREEZE, a HOLD slot and an error from
  // a HOLD pair keep the update cycles as plain rotations, so h advances as usual.
  assign lms_slot = filter_q && prev_filter_q;
  assign frozen = cfg_i.ec_freeze || ctl_i.phase == PhHold || hold_q;
  assign update = lms_slot && !slot_i.slot_start
      && (slot_i.slot_cycle == 4'(PassCycles) || slot_i.slot_cycle == 4'(PassCycles + 1));

  // head index
  assign word_phase = head_q[0];
  assign shift = in_pass || update || spinning;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (ctl_i.attempt_start) begin
      head_q <= WordIndexWidth'(shift);
    end else if (shift) begin
      head_q <= head_q + 1'b1;
    end
  end

  // TX history shifts in the last cycle of a slot, so that it is aligned at slot cycle 0
  always_comb begin
    hist_entry = tx_pending_q;
    for (int unsigned index = 1; index <= PreDepth; index++) begin
      if (ctl_i.conv_latency == LatencyWidth'(index)) begin
        hist_entry = pre_q[index-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_end) begin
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

  // per-lane symbol: the filter uses x[s-1-L-j], correlation and LMS x[s-2-L-j]
  assign pick = PickWidth'(head_q[WordIndexWidth-1:1]) + PickWidth'(!filter_pass);

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (plan == PassSum) begin
        lane_cmd_o.symbol[lane] = 2'sd1;
      end else begin
        lane_cmd_o.symbol[lane] = hist_q[SymPerLane*lane];
        for (int unsigned offset = 1; offset <= SymPerLane; offset++) begin
          if (pick == PickWidth'(offset)) begin
            lane_cmd_o.symbol[lane] = hist_q[SymPerLane*lane+offset];
          end
        end
      end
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

  assign sample_now  = sample_q[word_phase];
  assign sample_clip = sample_now == AdcCodeMin || sample_now == AdcCodeMax;

  // shared adder for the period sums, Q_p and the seed
  always_comb begin
    sum_en = 1'b0;
    sum_index = word_phase;
    sum_a = sum_q[word_phase];
    sum_b = SumWidth'(sample_now);
    if (plan == PassCorrelate && (pass_cycle0 || pass_cycle1)) begin
      sum_en = 1'b1;
      if (window_first) begin
        sum_a = '0;
      end
    end else if (plan == PassLoad && (pass_cycle0 || pass_cycle1)) begin
      sum_en = 1'b1;
      sum_b  = -SumWidth'(load_q[word_phase]);
    end else if (seed_step) begin
      sum_en = 1'b1;
      sum_index = 1'b0;
      sum_a = sum_q[0];
      sum_b = sum_q[1];
    end
  end

  assign sum_total = (SumWidth + 1)'(sum_a) + (SumWidth + 1)'(sum_b);
  assign sum_sat = sum_total > SumMax ? SumWidth'(SumMax)
      : sum_total < SumMin ? SumWidth'(SumMin) : SumWidth'(sum_total);

  // Load constant C_p = -floor((733*S_p + 2^24 - 262920*T_p) / 2^25), which equals S_p - Q_p.
  // The head index is 0 in the sum pass, so T_0 is complete in cycle 7 and T_1 in cycle 8,
  // and both constants are ready before the load pass needs them in the next slot.
  assign scale_en = plan == PassSum && slot_seen_q
      && (slot_i.slot_cycle == 4'(PassCycles - 1) || slot_i.slot_cycle == 4'(PassCycles));
  assign scale_phase = slot_i.slot_cycle == 4'(PassCycles);
  assign scale_s = ScaleWidth'(sum_q[scale_phase]);
  assign scale_t = ScaleWidth'(scale_phase ? lane_rsp_i.acc1 : lane_rsp_i.acc0);
  assign scale = (scale_s <<< 10) - (scale_s <<< 8) - (scale_s <<< 5) - (scale_s <<< 2) + scale_s
      + ScaleRound - (scale_t <<< 18) - (scale_t <<< 9) - (scale_t <<< 8) - (scale_t <<< 3);
  assign load_next = -LoadWidth'(scale >>> ScaleShift);

  // seed = sat20(((Q_0 + Q_1) >>> 7 + 1) >>> 1), the same as (Q_0 + Q_1 + 128) >>> 8
  assign seed_wide = ((DcWidth + 2)'(sum_q[0]) + (DcWidth + 2)'(1)) >>> 1;

  always_ff @(posedge clk_i) begin
    if (sum_en) begin
      if (seed_step) begin
        sum_q[0] <= SumWidth'(sum_total >>> SeedShift);
      end else begin
        sum_q[sum_index] <= sum_sat;
      end
    end else if (tdr_pass && slot_i.slot_cycle == 4'd0 && tdr_lane == '0) begin
      sum_q[0] <= $signed({NoLag, {CoefWidth{1'b0}}});
    end else if (tdr_replace) begin
      sum_q[0] <= $signed({tdr_tap, tdr_value});
    end
    if (scale_en) begin
      load_q[scale_phase] <= load_next;
    end
  end

  // clip count over the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_q <= '0;
    end else if (plan == PassCorrelate && (pass_cycle0 || pass_cycle1)) begin
      if (window_first && pass_cycle0) begin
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
      hold_q  <= resid_i.pair_phase == PhHold;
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

  always_comb begin
    if (check_q) begin
      gear_shift_now = {1'b0, cfg_i.check_shift};
    end else begin
      gear_shift_now = {1'b0, gear_shift(cfg_i.ec_gears, age_q)} + GearShiftOffset;
    end
  end

  assign error_wide = ErrorWidth'(resid_q[word_phase]) <<< 8;
  assign error_shifted = error_wide >>> gear_shift_now;
  assign error = error_shifted > ErrorMax ? WordWidth'(ErrorMax)
      : error_shifted < ErrorMin ? WordWidth'(ErrorMin) : WordWidth'(error_shifted);

  // TDR scan, one lane per slot, compared the cycle after its head is selected
  assign tdr_pass = in_pass && plan == PassTdr;
  assign best_lag = sum_q[0][WordWidth-1:CoefWidth];
  assign best_amplitude = $signed(sum_q[0][CoefWidth-1:0]);
  assign tdr_tap = {tdr_lane, head_q - 1'b1};
  assign tdr_value = $signed(lane_rsp_i.acc0[CoefWidth-1:0]);
  assign tdr_abs_value = $unsigned(tdr_value[CoefWidth-1] ? -tdr_value : tdr_value);
  assign tdr_abs_best = $unsigned(best_amplitude[CoefWidth-1] ? -best_amplitude : best_amplitude);
  assign tdr_replace = tdr_check_q && tdr_tap >= cfg_i.tdr_start
      && (best_lag == NoLag || tdr_abs_value > tdr_abs_best);
  assign tdr_last = tdr_check_q && tdr_tap == 8'(NumEcTaps - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdr_check_q <= 1'b0;
      tdr_lag_q <= NoLag;
      tdr_amplitude_q <= '0;
    end else begin
      tdr_check_q <= tdr_pass;
      if (tdr_last) begin
        tdr_lag_q <= tdr_replace ? tdr_tap : best_lag;
        tdr_amplitude_q <= tdr_replace ? tdr_value : best_amplitude;
      end
    end
  end

  // Readback: the word is captured through the tree when it is at the head and the tree
  // is free. In slots without a pass, and once strobes stop, the banks spin eight times.
  assign tree_busy = in_pass && plan inside {PassFilter, PassSum, PassTdr};
  assign read_capture = read_pending_q && head_q == read_index_q[WordIndexWidth-1:0]
      && (!tree_busy || (tdr_pass && tdr_lane == read_index_q[7:WordIndexWidth]));
  assign read_target = tdr_pass ? 1'b0 : slot_i.slot_cycle == 4'(PassCycles + 1);
  assign strobes_stopped = !slot_seen_q || slot_i.slot_cycle >= 4'(StopCycles);
  assign spin_begin = read_pending_q && !spin_q
      && ((slot_i.slot_start && plan == PassNone) || (strobes_stopped && !slot_i.slot_start));
  assign spinning = spin_q ? !(slot_i.slot_start && plan != PassNone) : spin_begin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_index_q <= '0;
      read_capture_q <= 1'b0;
      read_target_q <= 1'b0;
      spin_q <= 1'b0;
      spin_count_q <= '0;
    end else begin
      if (coef_req_i.start) begin
        read_pending_q <= coef_req_i.bank == BankEc && coef_req_i.index < 8'(NumEcTaps);
        read_index_q   <= coef_req_i.index;
      end else if (read_capture) begin
        read_pending_q <= 1'b0;
      end
      read_capture_q <= read_capture && !coef_req_i.start;
      if (read_capture) begin
        read_target_q <= read_target;
      end
      if (spinning) begin
        spin_q <= spin_count_q != '1;
        spin_count_q <= spin_count_q + 1'b1;
      end else begin
        spin_q <= 1'b0;
        spin_count_q <= '0;
      end
    end
  end

  assign coef_rsp_o.valid = read_capture_q;
  assign coef_rsp_o.data  = CoefWidth'(read_target_q ? lane_rsp_i.acc1 : lane_rsp_i.acc0);

  // lane command
  always_comb begin
    lane_cmd_o.shift = shift;
    lane_cmd_o.alu_op = AluHold;
    lane_cmd_o.operand = error;
    lane_cmd_o.tree_op = TreeOff;
    lane_cmd_o.lane = read_index_q[7:WordIndexWidth];
    lane_cmd_o.acc_phase = read_target;
    lane_cmd_o.acc_first = 1'b1;
    if (in_pass && plan == PassCorrelate) begin
      lane_cmd_o.alu_op  = window_first ? AluFirst : AluAdd;
      lane_cmd_o.operand = WordWidth'(sample_now);
    end else if (in_pass && plan == PassLoad) begin
      lane_cmd_o.alu_op  = AluLoad;
      lane_cmd_o.operand = WordWidth'(load_q[word_phase]);
    end else if (update && !frozen) begin
      lane_cmd_o.alu_op = AluAdd;
    end
    if (in_pass && plan inside {PassFilter, PassSum}) begin
      lane_cmd_o.tree_op   = TreeProduct;
      lane_cmd_o.acc_phase = word_phase;
      lane_cmd_o.acc_first = slot_i.slot_cycle < 4'd2;
    end else if (tdr_pass) begin
      lane_cmd_o.tree_op = TreeSelect;
      lane_cmd_o.lane = tdr_lane;
    end else if (read_capture) begin
      lane_cmd_o.tree_op = TreeSelect;
    end
    lane_cmd_o.echo_valid = (slot_seen_q && slot_i.slot_cycle == 4'(PassCycles)) || echo_late_q;
    lane_cmd_o.echo_phase = echo_late_q;
    lane_cmd_o.echo_zero  = !filter_q;
  end

  // status
  assign status_o.clip_over = clip_q > cfg_i.clip_limit;
  assign status_o.loaded = in_pass && plan == PassLoad && slot_i.slot_cycle == 4'(PassCycles - 1);
  assign status_o.tdr_done = tdr_last;
  assign status_o.tdr_lag = tdr_lag_q;
  assign status_o.tdr_amplitude = tdr_amplitude_q;

  assign dc_seed_o.valid = status_o.loaded;
  assign dc_seed_o.value = seed_wide > SeedMax ? DcWidth'(SeedMax)
      : seed_wide < SeedMin ? DcWidth'(SeedMin) : DcWidth'(seed_wide);

  // assertions
  `HEK_ASSERT(a_sum_no_wrap, sum_en && !seed_step |-> (sum_total <= SumMax && sum_total >= SumMin))
  `HEK_ASSERT(a_clip_no_wrap, clip_q == '1 && !(window_first && pass_cycle0) |=> clip_q == '1)
  `HEK_ASSERT(a_error_no_wrap, update |-> (error[WordWidth-1] == error_shifted[ErrorWidth-1]))
  `HEK_ASSERT(a_age_no_wrap,
              age_q == '1 && slot_i.slot_start && !ctl_i.converge_start |=> age_q == '1)
  `HEK_ASSERT(a_hold_frozen, update && ctl_i.phase == PhHold |-> lane_cmd_o.alu_op == AluHold)
  `HEK_ASSERT(a_head_zero_before_filter, pass_cycle0 && plan != PassFilter |-> head_q == '0)
  `HEK_ASSERT(a_resid_not_in_update,
              update && slot_i.slot_cycle == 4'(PassCycles) |-> !resid_i.valid)
  `HEK_ASSERT(a_resid1_early,
              resid_i.valid && resid_i.phase && lms_slot |-> slot_i.slot_cycle < 4'(PassCycles))
  `HEK_ASSERT(a_load_known, plan == PassLoad && in_pass |-> !$isunknown(load_q[word_phase]))
  `HEK_ASSERT_KNOWN(a_status_known, {status_o.loaded, status_o.tdr_done, status_o.clip_over})
  `HEK_ASSERT_KNOWN(a_rsp_known, coef_rsp_o.valid)
  `HEK_COVER(c_capture_in_update, read_capture && update)
  `HEK_COVER(c_capture_in_tdr, read_capture && tdr_pass)
  `HEK_COVER(c_spin_stopped, spin_begin && strobes_stopped)

endmodule
