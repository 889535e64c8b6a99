// Recursive echo tail beyond the 96-symbol span of the lanes.
// A unit state u, fed with the TX symbol that has just left the span, starts warm from the
// PN symbols that precede the lead-in. Over the correlation window we project each phase's
// raw samples on u with the FFE's idle multipliers, which after the sum pass gives the
// gain k_p, and one more product sets the estimate t_p = k_p * u. From then on t_p follows
// u with adds only, starts the lanes' accumulators in every filter pass, and k_p and t_p
// adapt by sign-sign LMS. All sums go through one adder, at most one per cycle.
module hek_ectail
  import hek_pkg::*;
  import hek_ec_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  hek_slot_t                         slot_i,
    input  hek_ctl_t                          ctl_i,
    input  hek_cfg_t                          cfg_i,
    input  hek_tail_ctl_t                     tail_ctl_i,
    input  hek_resid_t                        resid_i,
    input  logic                              loaded_i,
    input  logic signed     [MulSumWidth-1:0] mul_sum_i,
    output hek_mul_req_t                      mul_req_o,
    output hek_tail_start_t                   start_o,
    output hek_tail_gain_t                    gain_o
);

  `include "hek_assert.svh"

  localparam int unsigned AluWidth = TailSumWidth + 3;
  localparam int unsigned VRoundBit = 9;
  localparam int unsigned VShift = 10;
  localparam int unsigned KRoundBit = 15;
  localparam int unsigned KShift = 16;
  localparam int unsigned NormShift = 3;
  localparam int unsigned GainReadShift = TailGainQWidth - TailGainWidth;
  localparam int unsigned WarmSteps = 512;
  localparam int unsigned WarmCountWidth = $clog2(2 * WarmSteps);
  localparam int unsigned ShiftMin = 4;
  localparam logic [PnWidth-1:0] ZeroSeedState = 15'h4000;
  localparam logic signed [TailSumWidth-1:0] UnitLimit = TailSumWidth'({
    1'b0, {(TailUnitWidth - 1) {1'b1}}
  });
  localparam logic signed [TailSumWidth-1:0] StateLimit = TailSumWidth'({
    1'b0, {(TailStateWidth - 1) {1'b1}}
  });
  localparam logic signed [TailSumWidth-1:0] SumLimit = {1'b0, {(TailSumWidth - 1) {1'b1}}};

  // t_p = ((k_p >>> 2) * v) >>> 6 from three products, v split at bit 11 and k_p >>> 2 at bit 13
  localparam int unsigned VSplit = 11;
  localparam int unsigned KSplit = 13;
  localparam int unsigned ProductShift = 6;
  localparam int unsigned MidShift = VSplit - ProductShift;
  localparam int unsigned HighShift = VSplit + KSplit - ProductShift;

  // slot cycles
  localparam logic [3:0] Cycle0 = 4'd0;
  localparam logic [3:0] Cycle1 = 4'd1;
  localparam logic [3:0] Cycle2 = 4'd2;
  localparam logic [3:0] Cycle3 = 4'd3;
  localparam logic [3:0] Cycle4 = 4'd4;
  localparam logic [3:0] Cycle5 = 4'd5;
  localparam logic [3:0] Cycle6 = 4'd6;
  localparam logic [3:0] Cycle7 = 4'd7;
  localparam logic [3:0] Cycle8 = 4'd8;
  localparam logic [3:0] CycleUncut = 4'(PassCycles);

  // saturate to a width, which is always a constant here, from the bits above it
  function automatic logic signed [AluWidth-1:0] clamp(logic signed [AluWidth-1:0] value,
                                                       int unsigned width);
    logic signed [AluWidth-1:0] upper;
    logic signed [AluWidth-1:0] limit;
    upper = value >>> (width - 1);
    limit = (AluWidth'(1) <<< (width - 1)) - 1;
    if (upper != '0 && upper != '1) begin
      return value[AluWidth-1] ? -limit - 1 : limit;
    end
    return value;
  endfunction

  // settings of the attempt, sampled with PN_SEED at QUIET entry
  logic tail_en_q;
  logic [TailPoleWidth-1:0] pole_code_q;
  hek_tail_pole_t pole;
  logic [2:0] shift_first;
  logic [1:0] shift_gap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_en_q   <= 1'b0;
      pole_code_q <= TailPoleReset;
    end else if (ctl_i.quiet_entry) begin
      tail_en_q   <= cfg_i.tail_en;
      pole_code_q <= cfg_i.tail_pole;
    end
  end

  // Every pole of the table has A from 4 to 9 and B from A + 1 to A + 3 when present, so
  // the decay shifts by A - 4 after a fixed 4 and the B term shifts that by B - A.
  assign pole = tail_pole(pole_code_q);
  assign shift_first = 3'(pole.shift_a - 4'(ShiftMin));
  assign shift_gap = 2'(pole.shift_b - pole.shift_a);

  // slot and state
  logic slot_end;
  logic uncut;
  logic [3:0] cycle;
  logic unit_live_q;
  logic live;
  logic hold_count_q;
  hek_tail_state_e state_q;
  hek_tail_state_e state_d;

  assign slot_end = slot_i.strobe && slot_i.phase;
  assign uncut = slot_end && slot_i.slot_cycle >= CycleUncut;
  assign cycle = slot_i.slot_cycle;
  assign live = state_q == TailLive;

  // u[n] is formed in slot n from slot L + 97 on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_live_q <= 1'b0;
    end else if (slot_i.slot_start) begin
      unit_live_q <= ctl_i.phase inside {PhProbe, PhCorrelate, PhLoad, PhHold, PhConverge, PhData}
          && ctl_i.slot_index >= SlotIndexWidth'(EcSpan + 1) + SlotIndexWidth'(ctl_i.conv_latency);
    end
  end

  // One step per slot from the load pass on: the gain in slot L + 32867, the product over
  // slots L + 32870 and L + 32871, and the live tail from L + 32872.
  always_comb begin
    state_d = state_q;
    if (slot_end) begin
      case (state_q)
        TailLoaded: state_d = TailGain;
        TailGain: state_d = TailHold;
        TailHold: state_d = hold_count_q ? TailProductFirst : TailHold;
        TailProductFirst: state_d = TailProductSecond;
        TailProductSecond: state_d = TailLive;
        TailWait, TailLive: state_d = state_q;
        default: state_d = TailWait;
      endcase
    end
    // the load pulse comes in cycle 7 of the load pass slot
    if (loaded_i) begin
      state_d = TailLoaded;
    end
    if (ctl_i.attempt_start || ctl_i.quiet_entry) begin
      state_d = TailWait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TailWait;
      hold_count_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q != TailHold) begin
        hold_count_q <= 1'b0;
      end else if (slot_end) begin
        hold_count_q <= 1'b1;
      end
    end
  end

  // registers
  logic signed [TailUnitWidth-1:0] unit_q;
  logic signed [TailSumWidth-1:0] wide_q[2];
  logic signed [TailGainQWidth-1:0] gain_q[2];
  logic signed [TailGainQWidth-1:0] gain_next[2];
  logic gain_limited[2];
  logic [1:0] error_sign_q[2];
  logic error_live_q[2];
  logic [1:0] sigma_q[2];
  logic [TailStepWidth-1:0] step_q;

  // warm start of u from x[32255] to x[32766], the 512 PN symbols before x[0]: the PN
  // register first steps back 512 times from the seed, then forward through u
  logic warm_q;
  logic [WarmCountWidth-1:0] warm_count_q;
  logic [PnWidth-1:0] pn_q;
  logic warm_forward;
  logic pn_feedback;

  assign warm_forward = warm_q && warm_count_q[WarmCountWidth-1];
  assign pn_feedback  = pn_q[PnWidth-1] ^ pn_q[PnWidth-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= 1'b0;
      warm_count_q <= '0;
    end else if (ctl_i.quiet_entry) begin
      warm_q <= 1'b1;
      warm_count_q <= '0;
    end else if (warm_q) begin
      warm_q <= warm_count_q != '1;
      warm_count_q <= warm_count_q + 1'b1;
    end
  end

  // A zero seed sends +1 and then runs from state 1, as the state 0x4000 does.
  always_ff @(posedge clk_i) begin
    if (ctl_i.quiet_entry) begin
      pn_q <= cfg_i.pn_seed == '0 ? ZeroSeedState : cfg_i.pn_seed;
    end else if (warm_forward) begin
      pn_q <= {pn_q[PnWidth-2:0], pn_feedback};
    end else if (warm_q) begin
      pn_q <= {pn_q[0] ^ pn_q[PnWidth-1], pn_q[PnWidth-1:1]};
    end
  end

  // work of this cycle
  hek_tail_op_e op;
  logic op_phase;
  logic product_phase;
  logic [3:0] product_cycle;
  logic gain_phase;

  // phase 0 of the product runs from cycle 5 of its first slot, phase 1 from cycle 0 of
  // the second, while u still holds u[L + 32870]
  assign product_phase = state_q == TailProductSecond;
  assign product_cycle = product_phase ? cycle : cycle - 4'd5;
  assign gain_phase = cycle >= Cycle3;

  always_comb begin
    op = OpNone;
    op_phase = 1'b0;

    // u, in the warm start and then once per slot
    if (warm_forward || (unit_live_q && cycle == Cycle4)) begin
      op = OpUnit;
    end

    // correlation of the pair before this slot
    if (tail_ctl_i.correlate && cycle inside {Cycle2, Cycle3}) begin
      op = OpSum;
      op_phase = cycle == Cycle3;
    end

    // gain: 2C_p - (C_p >>> A) - (C_p >>> B), then K_p * NORM >>> 3 added to twice that
    if (state_q == TailGain) begin
      case (cycle)
        Cycle1, Cycle3: op = OpLoad;
        Cycle2, Cycle5: op = OpGain;
        default: ;
      endcase
      if (cycle != Cycle4) begin
        op_phase = gain_phase;
      end
    end

    // t_p[L + 32870] = (k_p * v) >>> 6
    if (state_q inside {TailProductFirst, TailProductSecond}) begin
      case (product_cycle)
        Cycle1:  op = OpProductLow;
        Cycle2:  op = OpProductMid;
        Cycle3:  op = OpProductHigh;
        default: ;
      endcase
      if (op != OpUnit) begin
        op_phase = product_phase;
      end
    end

    // LMS and the step of t_p, with one more step after the product
    if (live && cycle inside {Cycle5, Cycle6}) begin
      op = OpLms;
      op_phase = cycle == Cycle6;
    end
    if (state_q == TailProductSecond && cycle inside {Cycle5, Cycle6}) begin
      op = OpStateFirst;
      op_phase = cycle == Cycle6;
    end
    if (state_q inside {TailProductSecond, TailLive} && cycle inside {Cycle7, Cycle8}) begin
      op = OpState;
      op_phase = cycle == Cycle8;
    end
  end

  // loans: the correlation in cycles 1 and 2, K_p * NORM in cycles 1 and 3 of the gain
  // slot, and three products per phase for t_p
  logic signed [AluWidth-1:0] scaled_wide;
  logic signed [TailVWidth-1:0] scaled_sum;
  logic signed [AluWidth-1:0] v_wide;
  logic signed [TailVWidth-1:0] v_now;
  logic signed [TailLoadGainWidth-1:0] product_gain;
  logic signed [FfeCoefWidth-1:0] gain_low;
  logic signed [FfeCoefWidth-1:0] gain_high;
  logic signed [EqWidth-1:0] v_low;
  logic signed [EqWidth-1:0] v_high;

  assign v_wide = (AluWidth'(unit_q) + AluWidth'(1 << VRoundBit)) >>> VShift;
  assign v_now = TailVWidth'(clamp(v_wide, TailVWidth));
  assign scaled_wide = (AluWidth'(wide_q[gain_phase]) + AluWidth'(1 << KRoundBit)) >>> KShift;
  assign scaled_sum = TailVWidth'(clamp(scaled_wide, TailVWidth));
  assign product_gain = TailLoadGainWidth'(gain_q[product_phase] >>> TailGainExtraWidth);
  assign gain_low = $signed(FfeCoefWidth'(product_gain[KSplit-1:0]));
  assign gain_high = FfeCoefWidth'(product_gain >>> KSplit);
  assign v_low = $signed(EqWidth'(v_now[VSplit-1:0]));
  assign v_high = EqWidth'(v_now >>> VSplit);

  always_comb begin
    mul_req_o = '0;
    if (tail_ctl_i.correlate && cycle inside {Cycle1, Cycle2}) begin
      mul_req_o.valid = 1'b1;
      mul_req_o.a0 = v_now;
      mul_req_o.b0 = tail_ctl_i.sample;
    end
    if (state_q == TailGain && cycle inside {Cycle1, Cycle3}) begin
      mul_req_o.valid = 1'b1;
      mul_req_o.a0 = scaled_sum;
      mul_req_o.b0 = $signed(EqWidth'(pole.norm));
    end
    if (state_q inside {TailProductFirst, TailProductSecond}) begin
      case (product_cycle)
        Cycle0: begin
          mul_req_o.valid = 1'b1;
          mul_req_o.a0 = gain_low;
          mul_req_o.b0 = v_low;
        end
        Cycle1: begin
          mul_req_o.valid = 1'b1;
          mul_req_o.a0 = gain_high <<< (KSplit - VSplit);
          mul_req_o.b0 = v_low;
          mul_req_o.a1 = gain_low;
          mul_req_o.b1 = v_high;
        end
        Cycle2: begin
          mul_req_o.valid = 1'b1;
          mul_req_o.a0 = gain_high;
          mul_req_o.b0 = v_high;
        end
        default: ;
      endcase
    end
    if (!tail_en_q) begin
      mul_req_o = '0;
    end
  end

  // The adder: base - (base >>> A) - (base >>> B) when the op decays, plus the addend,
  // which goes in as its complement and a carry when negative.
  logic signed [AluWidth-1:0] base;
  logic signed [AluWidth-1:0] addend;
  logic signed [AluWidth-1:0] product;
  logic signed [AluWidth-1:0] sum;
  logic signed [TailStateWidth-1:0] decay_in;
  logic signed [TailStateWidth-1:0] decay_first;
  logic signed [TailStateWidth-1:0] decay_second;
  logic decay;
  logic negative;
  logic zero;
  hek_sym_t symbol;
  logic [1:0] sigma;
  logic signed [LoadConstWidth-1:0] load_constant;

  assign product = AluWidth'(mul_sum_i);
  assign load_constant = op_phase ? tail_ctl_i.load1 : tail_ctl_i.load0;
  assign sigma = sigma_q[op_phase];

  // The EC control shifts its history at the end of cycle 7, so the step of cycle 8 takes
  // x[s - 96 - L] from a copy made in cycle 7.
  hek_sym_t symbol_next_q;

  always_ff @(posedge clk_i) begin
    if (cycle == Cycle7) begin
      symbol_next_q <= tail_ctl_i.symbol_next;
    end
  end

  always_comb begin
    symbol = tail_ctl_i.symbol;
    if (op == OpState) begin
      symbol = cycle == Cycle8 ? symbol_next_q : tail_ctl_i.symbol_next;
    end
    if (warm_q) begin
      symbol = pn_feedback ? 2'sd1 : -2'sd1;
    end
  end

  always_comb begin
    base = AluWidth'(wide_q[op_phase]);
    addend = product;
    decay = 1'b0;
    negative = 1'b0;
    zero = 1'b0;
    case (op)
      OpUnit: begin
        base = AluWidth'(unit_q);
        addend = AluWidth'(1) <<< TailFracWidth;
        decay = 1'b1;
        negative = symbol < 0;
        zero = symbol == 2'sd0;
      end
      OpSum: begin
        if (tail_ctl_i.window_first) begin
          base = '0;
        end
      end
      OpLoad: begin
        base   = AluWidth'(load_constant);
        addend = AluWidth'(load_constant);
        decay  = 1'b1;
      end
      OpGain: begin
        base   = base <<< 1;
        addend = product >>> NormShift;
      end
      OpProductLow: begin
        base   = '0;
        addend = product >>> ProductShift;
      end
      OpProductMid: addend = product <<< MidShift;
      OpProductHigh: addend = product <<< HighShift;
      OpLms: begin
        addend = AluWidth'(unit_q >>> step_q);
        negative = sigma[0];
        zero = !sigma[1] || gain_limited[op_phase];
      end
      OpStateFirst, OpState: begin
        addend = AluWidth'(gain_next[op_phase] >>> TailGainExtraWidth);
        decay = 1'b1;
        negative = symbol < 0;
        zero = symbol == 2'sd0;
      end
      OpNone: ;
      default: ;
    endcase
    if (zero) begin
      addend   = '0;
      negative = 1'b0;
    end
  end

  assign decay_in = TailStateWidth'(base);
  always_comb begin
    decay_first  = '0;
    decay_second = '0;
    if (decay) begin
      decay_first = (decay_in >>> ShiftMin) >>> shift_first;
    end
    if (pole.shift_b != '0) begin
      decay_second = decay_first >>> shift_gap;
    end
  end
  // The decay of u and t_p rounds each shift, (z + 2^(A-1)) >>> A being (z >>> A) plus bit
  // A - 1 of z, so that bit only takes the place of the +1 that completes the subtraction.
  // The load's shifts of C_p floor.
  logic rounding;
  logic keep_first;
  logic keep_second;

  assign rounding = op inside {OpUnit, OpStateFirst, OpState};
  logic [TailStateWidth-1:0] bit_first;
  logic [TailStateWidth-1:0] bit_second;

  // one-hot masks rather than indexed reads, so that an A or B of 0 reads a defined 0
  assign bit_first = TailStateWidth'(1'b1) << (5'(pole.shift_a) - 5'd1);
  assign bit_second = TailStateWidth'(1'b1) << (5'(pole.shift_b) - 5'd1);
  assign keep_first = !(rounding && |($unsigned(decay_in) & bit_first));
  assign keep_second = !(rounding && pole.shift_b != '0 && |($unsigned(decay_in) & bit_second));
  assign sum = base + ~AluWidth'(decay_first) + ~AluWidth'(decay_second) + (addend ^ $signed(
      {AluWidth{negative}}
  )) + $signed(
      AluWidth'(keep_first)
  ) + $signed(
      AluWidth'(keep_second)
  ) + $signed(
      AluWidth'(negative)
  );

  // One saturation for every op: u and the loaded gain to 24 bits in one arm, t_p to 28 and
  // the rest to 32, where the sums of the load and the product always fit.
  if (TailLoadGainWidth != TailUnitWidth) begin : g_gain_width
    $error("the loaded gain shares the saturation of u and must be as wide");
  end
  logic signed [TailSumWidth-1:0] result;
  logic signed [TailSumWidth-1:0] sat_limit;
  logic over;

  always_comb begin
    case (op)
      OpUnit, OpGain: begin
        over = sum[AluWidth-1:TailUnitWidth-1] != '0 && sum[AluWidth-1:TailUnitWidth-1] != '1;
        sat_limit = UnitLimit;
      end
      OpProductHigh, OpLms, OpStateFirst, OpState: begin
        over = sum[AluWidth-1:TailStateWidth-1] != '0 && sum[AluWidth-1:TailStateWidth-1] != '1;
        sat_limit = StateLimit;
      end
      OpNone, OpSum, OpLoad, OpProductLow, OpProductMid: begin
        over = sum[AluWidth-1:TailSumWidth-1] != '0 && sum[AluWidth-1:TailSumWidth-1] != '1;
        sat_limit = SumLimit;
      end
      default: begin
        over = 1'b0;
        sat_limit = '0;
      end
    endcase
    result = TailSumWidth'(sum);
    if (over) begin
      result = sum[AluWidth-1] ? ~sat_limit : sat_limit;
    end
  end

  // u and the phase registers; TAIL_EN clear keeps t_p at 0
  always_ff @(posedge clk_i) begin
    if (ctl_i.quiet_entry) begin
      unit_q <= '0;
    end else if (op == OpUnit) begin
      unit_q <= TailUnitWidth'(result);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (op_phase == p[0] && !(op inside {OpNone, OpUnit})) begin
        wide_q[p] <= result;
        if (op inside {OpStateFirst, OpState} && !tail_en_q) begin
          wide_q[p] <= '0;
        end
      end
    end
  end

  // k_p after the slot's LMS. The step 2^(18 - shift) flips bit m = 18 - shift and every
  // bit above it up to the first 0 (up) or 1 (down), so each phase needs only a prefix
  // AND from bit m, and the sign bit's flip in the wrong direction saturates.
  logic [TailGainQWidth-1:0] step_mask;

  for (genvar i = 0; i < TailGainQWidth; i++) begin : g_step_mask
    localparam logic [4:0] BitIndex = 5'(i);
    assign step_mask[i] = BitIndex >= 5'(TailGainFracWidth) - step_q;
  end

  for (genvar p = 0; p < 2; p++) begin : g_gain
    logic step_down;
    logic [TailGainQWidth-2:0] pass;
    logic [TailGainQWidth-1:0] flip;
    logic [TailGainQWidth-1:0] limit;
    logic over_limit;

    assign step_down = sigma_q[p][0];
    assign pass = (gain_q[p][TailGainQWidth-2:0] ^ {(TailGainQWidth - 1) {step_down}})
        | ~step_mask[TailGainQWidth-2:0];
    assign flip[0] = sigma_q[p][1] && step_mask[0];
    for (genvar i = 1; i < TailGainQWidth; i++) begin : g_flip
      assign flip[i] = sigma_q[p][1] && step_mask[i] && &pass[i-1:0];
    end
    assign over_limit = flip[TailGainQWidth-1] && gain_q[p][TailGainQWidth-1] == step_down;
    assign limit = {step_down, {(TailGainQWidth - 1) {!step_down}}};
    assign gain_next[p] = $signed(over_limit ? limit : $unsigned(gain_q[p]) ^ flip);
    assign gain_limited[p] = over_limit;
  end

  // The gain of the load, kept in wide_q, and the LMS step are written at the end of the
  // slot, because k_p is read back and changes only at slot boundaries. A cut slot writes
  // nothing, and an update whose slot lost its strobes lands at the next boundary.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q[0] <= '0;
      gain_q[1] <= '0;
    end else if (ctl_i.attempt_start) begin
      gain_q[0] <= '0;
      gain_q[1] <= '0;
    end else if (uncut && tail_en_q && state_q == TailGain) begin
      gain_q[0] <= $signed({wide_q[0][TailLoadGainWidth-1:0], {TailGainExtraWidth{1'b0}}});
      gain_q[1] <= $signed({wide_q[1][TailLoadGainWidth-1:0], {TailGainExtraWidth{1'b0}}});
    end else if (uncut && (sigma_q[0][1] || sigma_q[1][1])) begin
      gain_q[0] <= gain_next[0];
      gain_q[1] <= gain_next[1];
    end
  end

  // Error signs {nonzero, negative} of the pair before the slot. In cycle 3, before u[s]
  // is formed, they become sigma_p = sgn(res[s-1][p]) * sgn(u[s-1]), and TAIL_STEP and
  // EC_FREEZE are read for the slot. A TAIL_STEP above 18 acts as 18.
  logic lms;
  logic unit_nonzero;

  assign unit_nonzero = unit_q != '0;
  assign lms = live && tail_en_q && !cfg_i.ec_freeze && ctl_i.phase inside {PhConverge, PhData};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_sign_q[0] <= '0;
      error_sign_q[1] <= '0;
      error_live_q[0] <= 1'b0;
      error_live_q[1] <= 1'b0;
      sigma_q[0] <= '0;
      sigma_q[1] <= '0;
      step_q <= '0;
    end else begin
      if (resid_i.valid) begin
        error_sign_q[resid_i.phase] <= {resid_i.value != '0, resid_i.value[ResidWidth-1]};
        error_live_q[resid_i.phase] <= resid_i.pair_phase inside {PhConverge, PhData};
      end
      if (slot_i.slot_start) begin
        sigma_q[0] <= '0;
        sigma_q[1] <= '0;
      end else if (cycle == Cycle3) begin
        step_q <= cfg_i.tail_step > TailStepWidth'(TailShiftMax) ? TailStepWidth'(TailShiftMax)
            : cfg_i.tail_step;
        for (int unsigned p = 0; p < 2; p++) begin
          sigma_q[p] <= {
            lms && error_live_q[p] && error_sign_q[p][1] && unit_nonzero,
            error_sign_q[p][0] ^ unit_q[TailUnitWidth-1]
          };
        end
      end
    end
  end

  // outputs
  for (genvar p = 0; p < 2; p++) begin : g_out
    logic signed [TailStartWidth-1:0] start;
    assign start = live ? TailStartWidth'($signed(
        wide_q[p][TailStateWidth-1:0]
    ) >>> 8) : TailStartWidth'(0);
    if (p == 0) begin : g_phase0
      assign start_o.t0 = start;
    end else begin : g_phase1
      assign start_o.t1 = start;
    end
  end

  assign gain_o.k0 = TailGainWidth'(gain_q[0] >>> GainReadShift);
  assign gain_o.k1 = TailGainWidth'(gain_q[1] >>> GainReadShift);

  // assertions
`ifndef SYNTHESIS
  // With TAIL_EN clear the product steps run on whatever the FFE's sum holds, and of the
  // adder's results only u is kept. A cut product slot ends the attempt, so t_p is in range
  // while the attempt runs, or with the tail on.
  logic kept;
  logic attempt_running;

  assign kept = tail_en_q || op == OpUnit;
  assign attempt_running = ctl_i.phase inside {
      PhProbe, PhCorrelate, PhLoad, PhHold, PhConverge, PhData
  };
`endif

  // the loan never meets the equalizer, which only runs in CONVERGE and DATA
  `HEK_ASSERT(a_loan_phase, mul_req_o.valid |-> !(ctl_i.phase inside {PhConverge, PhData}))
  // The warm start is over before u is first formed from a slot, no state step meets it, and
  // its forward steps have the adder. A START after a window slot leaves the correlation flag
  // up in cycle 0 of the first QUIET slot, where only a backward step runs.
  `HEK_ASSERT(a_warm_in_time, unit_live_q && cycle == Cycle4 |-> !warm_q)
  `HEK_ASSERT(a_warm_alone, warm_q |-> state_q == TailWait && (!warm_forward || op == OpUnit))
  // residuals of the pair before the slot are in before its LMS decision
  `HEK_ASSERT(a_error_in_time,
              resid_i.valid && live && ctl_i.phase inside {PhConverge, PhData} |-> cycle != Cycle3)
  // t_p and the decays stay within 28 bits
  `HEK_ASSERT(a_decay_fits, decay && kept |-> AluWidth'(decay_in) == base)

  // The adder is wide enough to be exact before it saturates.
`ifndef SYNTHESIS
  longint exact;
  always_comb begin
    exact = longint'(base) + (negative ? -longint'(addend) : longint'(addend));
    if (decay && rounding) begin
      exact -= (longint'(base) + (64'sd1 <<< (pole.shift_a - 1))) >>> pole.shift_a;
      if (pole.shift_b != '0) begin
        exact -= (longint'(base) + (64'sd1 <<< (pole.shift_b - 1))) >>> pole.shift_b;
      end
    end else if (decay) begin
      exact -= longint'(base) >>> pole.shift_a;
      if (pole.shift_b != '0) begin
        exact -= longint'(base) >>> pole.shift_b;
      end
    end
  end
`endif
  `HEK_ASSERT(a_sum_exact, op != OpNone && kept |-> longint'(sum) == exact)
  // saturation lands on the limit on the side of the exact value
  `HEK_ASSERT(a_unit_sat_high, op == OpUnit && exact > 64'sd8388607 |=> unit_q == 24'sh7FFFFF)
  `HEK_ASSERT(a_unit_sat_low, op == OpUnit && exact < -64'sd8388608 |=> unit_q == 24'sh800000)
  `HEK_ASSERT(a_sum_sat_high, op == OpSum && exact > 64'sd2147483647 |=> wide_q[$past(op_phase)
                              ] == 32'sh7FFFFFFF)
  `HEK_ASSERT(a_sum_sat_low, op == OpSum && exact < -64'sd2147483648 |=> wide_q[$past(op_phase)
                             ] == 32'sh80000000)
  `HEK_ASSERT(
      a_state_sat_high,
      op inside {OpState, OpStateFirst, OpLms} && tail_en_q && exact > 64'sd134217727 |=> wide_q[$past
      (op_phase)] == 32'sd134217727)
  `HEK_ASSERT(
      a_state_sat_low,
      op inside {OpState, OpStateFirst, OpLms} && tail_en_q && exact < -64'sd134217728 |=> wide_q[$past
      (op_phase)] == -32'sd134217728)
  // k_p: the load fits the upper 24 bits, and an LMS step lands on sat26 of the exact sum
  // and counts as clipped exactly when that differs from the sum
`ifndef SYNTHESIS
  localparam longint GainMax = (64'sd1 <<< (TailGainQWidth - 1)) - 1;
  localparam longint GainMin = -(64'sd1 <<< (TailGainQWidth - 1));
  logic load_fits[2];
  logic gain_step_exact[2];
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      longint step;
      longint gain_exact;
      longint gain_clipped;
      load_fits[p] = $signed(wide_q[p][TailSumWidth-1:TailLoadGainWidth-1]) inside {-1, 0};
      step = 64'sd1 <<< (TailGainFracWidth - 32'(step_q));
      gain_exact = longint'(gain_q[p]) + (sigma_q[p][0] ? -step : step);
      gain_clipped = gain_exact > GainMax ? GainMax : gain_exact < GainMin ? GainMin : gain_exact;
      gain_step_exact[p] = longint'(gain_next[p]) == gain_clipped
          && gain_limited[p] == (gain_clipped != gain_exact);
    end
  end
`endif
  `HEK_ASSERT(a_shift_range, step_q <= TailStepWidth'(TailShiftMax))
  `HEK_ASSERT(a_load_fits,
              uncut && tail_en_q && state_q == TailGain |-> load_fits[0] && load_fits[1])
  `HEK_ASSERT(a_gain_step0, sigma_q[0][1] |-> gain_step_exact[0])
  `HEK_ASSERT(a_gain_step1, sigma_q[1][1] |-> gain_step_exact[1])
  // from the product on t_p is a 28-bit value in its 32-bit register
`ifndef SYNTHESIS
  logic signed [TailSumWidth-TailStateWidth:0] state_top[2];
  logic state_fits;

  assign state_top[0] = $signed(wide_q[0][TailSumWidth-1:TailStateWidth-1]);
  assign state_top[1] = $signed(wide_q[1][TailSumWidth-1:TailStateWidth-1]);
  assign state_fits   = state_top[0] inside {-1, 0} && state_top[1] inside {-1, 0};
`endif
  `HEK_ASSERT(a_state_range, live && (tail_en_q || attempt_running) |-> state_fits)
  `HEK_ASSERT_KNOWN(a_loan_known, mul_req_o.valid)
  `HEK_ASSERT_KNOWN(a_gain_known, gain_o)
  `HEK_ASSERT_KNOWN(a_start_known, live && (tail_en_q || attempt_running) ? start_o : '0)
  `HEK_COVER(c_unit_saturated, op == OpUnit && clamp(sum, TailUnitWidth) != sum)
  `HEK_COVER(c_gain_step, uncut && live && sigma_q[0][1])
  `HEK_COVER(c_cut_lms_slot, slot_end && !uncut && live && sigma_q[0][1])

endmodule
