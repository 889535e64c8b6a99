// Phase interpolator steps from firmware requests and from the slave-mode timing loop.
// A Gardner detector on the equalizer input drives a second-order loop once per symbol,
// and each 2^(14 + KI_SHIFT) of accumulated phase becomes one step in cycle 2 of the
// second slot after the symbol's own. hek_ffe forms the detector product on one of its
// multipliers in the cycle that its pair arrives, and the loop spends the next four cycles
// on the update, so that each cycle holds only a short adder.
module hek_timing
  import hek_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hek_slot_t     slot_i,
    input  hek_ctl_t      ctl_i,
    input  hek_cfg_t      cfg_i,
    input  hek_cmd_t      cmd_i,
    input  hek_detector_t detector_i,
    output hek_sym_t      measure_sign_o,
    output logic          pi_step_o,
    output logic          pi_dir_o
);

  `include "hek_assert.svh"

  localparam int unsigned DetectorWidth = $bits(hek_detector_t) - 3;
  localparam int unsigned IntegWidth = 22;
  localparam int unsigned PaccWidth = 32;
  localparam int unsigned GainMax = 15;
  localparam int unsigned ShiftedWidth = DetectorWidth + GainMax;
  localparam int unsigned TermWidth = PaccWidth + 1;
  localparam int unsigned LowWidth = 17;
  localparam int unsigned HighWidth = PaccWidth + 3 - LowWidth;
  localparam int unsigned CarryWidth = 2;
  localparam int unsigned StepExpBase = 14;
  localparam logic DirLater = 1'b0;
  localparam logic DirEarlier = 1'b1;

  typedef logic signed [DetectorWidth-1:0] detector_t;
  typedef logic signed [IntegWidth-1:0] integ_t;
  typedef logic signed [PaccWidth-1:0] pacc_t;
  typedef logic signed [ShiftedWidth-1:0] shifted_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [HighWidth-1:0] high_t;

  localparam integ_t IntegMax = integ_t'(2 ** (IntegWidth - 1) - 1);
  localparam integ_t IntegMin = integ_t'(-(2 ** (IntegWidth - 1)));
  localparam pacc_t PaccMax = $signed({1'b0, {(PaccWidth - 1) {1'b1}}});
  localparam pacc_t PaccMin = $signed({1'b1, {(PaccWidth - 1) {1'b0}}});

  logic step_cycle;
  logic slot_end;
  logic loop_update;

  assign step_cycle  = slot_i.slot_cycle == 4'(DacCycle);
  assign slot_end    = slot_i.strobe && slot_i.phase;
  assign loop_update = detector_i.valid;

  // Loop configuration
  // The freeze bit and the gains are taken at the phase-1 strobe that completes the pair,
  // which comes before the update of its symbol and after that of the symbol before.
  logic [3:0] gain;
  logic run_q;
  logic [3:0] gain_q;
  logic [3:0] ki_shift_q;

  assign gain = cfg_i.ki_shift > cfg_i.kp_shift ? cfg_i.ki_shift - cfg_i.kp_shift : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      gain_q     <= CfgReset.ki_shift - CfgReset.kp_shift;
      ki_shift_q <= CfgReset.ki_shift;
    end else if (slot_end) begin
      run_q      <= !cfg_i.timing_freeze;
      gain_q     <= gain;
      ki_shift_q <= cfg_i.ki_shift;
    end
  end

  // Loop filter
  // An update runs in four cycles inside slot m + 1. The first updates integ and keeps
  // the detector value, the next two add the three terms in a low and a high half,
  // and the last takes off the step threshold. Between the halves pacc_q holds the new
  // low bits above the old high bits.
  logic loop_run;
  logic measure_run;
  logic low_q;
  logic high_q;
  logic adjust_q;
  logic loop_fire;
  logic loop_later;
  logic loop_earlier;
  logic [4:0] step_exp;
  detector_t detector;
  integ_t integ_q;
  integ_t integ_d;
  pacc_t pacc_q;
  pacc_t pacc_d;
  logic [PaccWidth-1:0] step_mask;
  logic [PaccWidth-1:0] pacc_bits;
  pacc_t step_adjust;
  logic signed [IntegWidth:0] integ_full;
  shifted_t shifted;
  logic shifted_over;
  detector_t detector_q;
  term_t term;
  logic [LowWidth+CarryWidth-1:0] low_full;
  logic [CarryWidth-1:0] carry_q;
  high_t high_sum;
  pacc_t pacc_sum;

  assign loop_run = loop_update && ctl_i.role && run_q;
  assign measure_run = detector_i.measure && !ctl_i.role;
  assign detector = detector_i.value;
  assign step_exp = 5'(StepExpBase) + 5'(ki_shift_q);
  // ones from the step bit up, which is -2^(14 + KI_SHIFT)
  assign step_mask = {PaccWidth{1'b1}} << step_exp;

  // integrator
  always_comb begin
    integ_full = (IntegWidth + 1)'(integ_q) + (IntegWidth + 1)'(detector)
        + (IntegWidth + 1)'($signed({1'b0, detector_i.carry}));
    if (integ_full > (IntegWidth + 1)'(IntegMax)) begin
      integ_d = IntegMax;
    end else if (integ_full < (IntegWidth + 1)'(IntegMin)) begin
      integ_d = IntegMin;
    end else begin
      integ_d = integ_t'(integ_full);
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_run) begin
      detector_q <= detector;
    end
  end

  // proportional term
  // A term of 2^32 or more saturates pacc whatever the other two terms are, so the halves
  // take it clipped to 33 bits, sign included, and a flag.
  always_comb begin
    shifted = shifted_t'(detector_q) <<< gain_q;
    shifted_over = $unsigned(shifted[ShiftedWidth-1:PaccWidth]) !=
        {(ShiftedWidth - PaccWidth) {shifted[ShiftedWidth-1]}};
    term = $signed({shifted[ShiftedWidth-1], shifted[TermWidth-2:0]});
  end

  // low half of the sum
  assign low_full = {{CarryWidth{1'b0}}, pacc_q[LowWidth-1:0]}
      + {{CarryWidth{1'b0}}, term[LowWidth-1:0]} + {{CarryWidth{1'b0}}, integ_q[LowWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (low_q) begin
      carry_q <= low_full[LowWidth+:CarryWidth];
    end
  end

  // high half and saturation
  // The low half is below 2^17, so the high half alone shows whether the sum leaves the
  // 32-bit range.
  always_comb begin
    high_sum = high_t'($signed(pacc_q[PaccWidth-1:LowWidth])) +
        high_t'($signed(term[TermWidth-1:LowWidth])) +
        high_t'($signed(integ_q[IntegWidth-1:LowWidth])) + high_t'($signed({1'b0, carry_q}));
    if (shifted_over) begin
      pacc_sum = term[TermWidth-1] ? PaccMin : PaccMax;
    end else if (high_sum > high_t'(PaccMax >>> LowWidth)) begin
      pacc_sum = PaccMax;
    end else if (high_sum < high_t'(PaccMin >>> LowWidth)) begin
      pacc_sum = PaccMin;
    end else begin
      pacc_sum = $signed({high_sum[PaccWidth-LowWidth-1:0], pacc_q[LowWidth-1:0]});
    end
  end

  // threshold
  // pacc >= 2^e has a one from bit e up, and pacc <= -2^e a zero there or equals -2^e
  always_comb begin
    pacc_bits = $unsigned(pacc_q);
    loop_later = !pacc_bits[PaccWidth-1] && (pacc_bits & step_mask) != '0;
    loop_earlier = pacc_bits[PaccWidth-1] && ((~pacc_bits & step_mask) != '0
        || (pacc_bits & ~step_mask) == '0);
    if (loop_later) begin
      step_adjust = $signed(step_mask);
    end else if (loop_earlier) begin
      step_adjust = -$signed(step_mask);
    end else begin
      step_adjust = '0;
    end
    loop_fire = adjust_q && (loop_later || loop_earlier);

    pacc_d = pacc_q + step_adjust;
    if (low_q) begin
      pacc_d = $signed({pacc_q[PaccWidth-1:LowWidth], low_full[LowWidth-1:0]});
    end else if (high_q) begin
      pacc_d = pacc_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q    <= 1'b0;
      high_q   <= 1'b0;
      adjust_q <= 1'b0;
    end else begin
      low_q    <= loop_run;
      high_q   <= low_q;
      adjust_q <= high_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      pacc_q  <= '0;
    end else if (ctl_i.converge_start) begin
      integ_q <= '0;
      pacc_q  <= '0;
    end else begin
      if (loop_run || measure_run) begin
        integ_q <= integ_d;
      end
      if (low_q || high_q || adjust_q) begin
        pacc_q <= pacc_d;
      end
    end
  end

  // In master mode the loop never runs, so the integrator sums the main tap measurement
  // of hek_ffe instead.
  always_comb begin
    if (integ_q == '0) begin
      measure_sign_o = 2'sd0;
    end else if (integ_q < 0) begin
      measure_sign_o = -2'sd1;
    end else begin
      measure_sign_o = 2'sd1;
    end
  end

  // Loop steps
  // The phase-0 sample of pair m comes at least two cycles after its strobe, so its update
  // lands after slot m + 1 has started, and the step waits for the next slot start.
  logic loop_wait_q;
  logic loop_armed_q;
  logic loop_dir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_wait_q  <= 1'b0;
      loop_armed_q <= 1'b0;
      loop_dir_q   <= DirLater;
    end else begin
      if (slot_i.slot_start) begin
        loop_wait_q  <= 1'b0;
        loop_armed_q <= loop_wait_q;
      end else begin
        if (loop_fire) begin
          loop_wait_q <= 1'b1;
        end
        if (step_cycle) begin
          loop_armed_q <= 1'b0;
        end
      end
      if (loop_fire) begin
        loop_dir_q <= loop_earlier ? DirEarlier : DirLater;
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

  `HEK_ASSERT_KNOWN(a_step_known, {pi_step_o, pi_dir_o})
  `HEK_ASSERT(a_step_one_cycle, pi_step_o |=> !pi_step_o)
  `HEK_ASSERT(a_dir_held, !pi_step_o |=> $stable(pi_dir_o) || pi_step_o)
  `HEK_ASSERT(a_master_fixed, !ctl_i.role |-> !loop_fire)
  // a step is fired before its slot starts
  `HEK_ASSERT(a_loop_step_in_time, loop_fire |-> !loop_wait_q && !loop_armed_q)

`ifndef SYNTHESIS
  // slot numbers mod 4, to check that the update of pair m comes in slot m + 1, after the
  // configuration was taken at its own phase-1 strobe, so its step goes out in slot m + 2
  logic [1:0] slot_count_q;
  logic [1:0] snapshot_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      snapshot_slot_q <= '0;
    end else begin
      if (slot_i.slot_start) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      if (slot_end) begin
        snapshot_slot_q <= slot_count_q + 2'(slot_i.slot_start);
      end
    end
  end

  // pacc and the terms at full width, kept from the first cycle of an update
  logic signed [ShiftedWidth+1:0] partial_exact_q;
  pacc_t pacc_before_q;
  logic integ_moves_right;
  logic pacc_moves_right;
  logic signed [ShiftedWidth+1:0] pacc_exact;
  pacc_t threshold;
  logic pacc_sum_exact;

  always_ff @(posedge clk_i) begin
    if (loop_run) begin
      partial_exact_q <= (ShiftedWidth + 2)'(pacc_q)
          + (ShiftedWidth + 2)'(shifted_t'(detector) <<< gain_q) + (ShiftedWidth + 2)'(integ_d);
      pacc_before_q <= pacc_q;
    end
  end

  // the saturated sum against the full-width one, and the steps against the plain threshold
  assign pacc_exact = partial_exact_q;
  assign pacc_sum_exact = pacc_exact > (ShiftedWidth + 2)'(PaccMax) ? pacc_sum == PaccMax :
      pacc_exact < (ShiftedWidth + 2)'(PaccMin) ? pacc_sum == PaccMin :
      (ShiftedWidth + 2)'(pacc_sum) == pacc_exact;
  assign threshold = $signed(PaccWidth'(1'b1) << step_exp);
  assign integ_moves_right = (detector < 0 || integ_d >= integ_q) &&
      (detector > 0 || integ_d <= integ_q);
  assign pacc_moves_right =
      (pacc_exact < (ShiftedWidth + 2)'(pacc_before_q) || pacc_sum >= pacc_before_q) &&
      (pacc_exact > (ShiftedWidth + 2)'(pacc_before_q) || pacc_sum <= pacc_before_q);
`endif

  `HEK_ASSERT(a_update_in_slot,
              loop_run |-> slot_count_q == snapshot_slot_q + 2'd1 && !slot_i.slot_start)
  `HEK_ASSERT(a_integ_saturates, !loop_run || integ_moves_right)
  `HEK_ASSERT(a_pacc_saturates, !high_q || pacc_moves_right)
  `HEK_ASSERT(a_pacc_clip_exact, !high_q || pacc_sum_exact)
  `HEK_ASSERT(a_step_later, !adjust_q || loop_later == (pacc_q >= threshold))
  `HEK_ASSERT(a_step_earlier, !adjust_q || loop_earlier == (pacc_q <= -threshold))
  `HEK_ASSERT(a_update_stages, $onehot0({loop_run, low_q, high_q, adjust_q}))
  // the gains and a new CONVERGE change only at a slot start
  `HEK_ASSERT(a_update_done_in_slot, low_q || high_q || adjust_q |-> !slot_i.slot_start)
  `HEK_COVER(c_loop_step, pi_step_o && !armed_q)
  `HEK_COVER(c_loop_step_lost, step_cycle && armed_q && loop_armed_q)
  `HEK_COVER(c_integ_saturates, loop_run && (integ_d == IntegMax || integ_d == IntegMin))
  `HEK_COVER(c_pacc_saturates, high_q && (pacc_sum == PaccMax || pacc_sum == PaccMin))
  `HEK_COVER(c_term_over, high_q && shifted_over)
  `HEK_COVER(c_manual_replaces, cmd_i.step && armed_q)

endmodule
