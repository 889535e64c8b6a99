// Timing recovery: manual phase steps and the slave-mode Mueller-Muller loop.
// A step request waits for the next slot to start and is issued in slot cycle 2 of
// that slot, so at most one step goes out per slot. In slave mode each slicer output
// feeds a proportional and integral path into a phase accumulator, and every 2^22
// of accumulated phase becomes one step request.
module hek_timing
  import hek_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // every unit takes the whole slot, control and configuration structs and reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input hek_slot_t slot_i,
    input hek_ctl_t ctl_i,
    input hek_cfg_t cfg_i,
    input hek_cmd_t cmd_i,
    input hek_slicer_t slicer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pi_step_o,
    output logic pi_dir_o
);

  `include "hek_assert.svh"

  localparam int unsigned DetectorWidth = SlicerWidth + 1;
  localparam int unsigned IntegWidth = 24;
  localparam int unsigned PhaseWidth = 24;
  localparam int unsigned StepPhaseShift = 22;
  localparam logic DirLater = 1'b0;
  localparam logic DirEarlier = 1'b1;

  typedef logic signed [SlicerWidth-1:0] slicer_word_t;
  typedef logic signed [DetectorWidth-1:0] detector_t;
  typedef logic signed [IntegWidth-1:0] integ_t;
  typedef logic signed [PhaseWidth-1:0] phase_t;
  // the accumulator leaves each update within +-2^22, one bit less than its sum
  typedef logic signed [PhaseWidth-2:0] phase_store_t;

  localparam phase_t StepPhase = phase_t'(1) <<< StepPhaseShift;
  localparam integ_t IntegMax = integ_t'(2 ** (IntegWidth - 1) - 1);
  localparam integ_t IntegMin = integ_t'(-(2 ** (IntegWidth - 1)));
  localparam phase_t PhaseMax = phase_t'(2 ** (PhaseWidth - 1) - 1);
  localparam phase_t PhaseMin = phase_t'(-(2 ** (PhaseWidth - 1)));

  function automatic detector_t sym_scale(hek_sym_t symbol, slicer_word_t value);
    if (symbol == 2'sd1) begin
      return detector_t'(value);
    end
    if (symbol == -2'sd1) begin
      return -detector_t'(value);
    end
    return '0;
  endfunction

  logic request_q;
  logic request_dir_q;
  logic armed_q;
  logic dir_q;
  logic loop_active;
  logic loop_step;
  logic loop_dir;
  logic new_request;
  logic new_dir;

  slicer_word_t q_prev_q;
  hek_sym_t d_prev_q;
  integ_t integ_q;
  integ_t integ_d;
  phase_store_t phase_q;
  phase_t phase_d;
  phase_t phase_sum;
  detector_t detector;
  integ_t integ_delta;
  logic signed [PhaseWidth:0] phase_delta;

  // Mueller-Muller detector and loop filter

  assign loop_active = ctl_i.role && !cfg_i.timing_freeze &&
      (ctl_i.phase == PhConverge || ctl_i.phase == PhData) && slicer_i.valid;

  assign detector = sym_scale(d_prev_q, slicer_i.q) - sym_scale(slicer_i.d, q_prev_q);
  assign integ_delta = integ_t'(detector) >>> cfg_i.ki_shift;
  assign phase_delta = (PhaseWidth + 1)'(phase_t'(detector) >>> cfg_i.kp_shift) +
      (PhaseWidth + 1)'(integ_d);

  always_comb begin
    logic signed [  IntegWidth:0] integ_full;
    logic signed [PhaseWidth+1:0] phase_full;
    integ_full = (IntegWidth + 1)'(integ_q) + (IntegWidth + 1)'(integ_delta);
    if (integ_full > (IntegWidth + 1)'(IntegMax)) begin
      integ_d = IntegMax;
    end else if (integ_full < (IntegWidth + 1)'(IntegMin)) begin
      integ_d = IntegMin;
    end else begin
      integ_d = integ_t'(integ_full);
    end

    phase_full = (PhaseWidth + 2)'(phase_q) + (PhaseWidth + 2)'(phase_delta);
    if (phase_full > (PhaseWidth + 2)'(PhaseMax)) begin
      phase_sum = PhaseMax;
    end else if (phase_full < (PhaseWidth + 2)'(PhaseMin)) begin
      phase_sum = PhaseMin;
    end else begin
      phase_sum = phase_t'(phase_full);
    end

    loop_step = 1'b0;
    loop_dir  = DirLater;
    phase_d   = phase_sum;
    if (phase_sum >= StepPhase) begin
      loop_step = loop_active;
      phase_d   = phase_sum - StepPhase;
    end else if (phase_sum < -StepPhase) begin
      loop_step = loop_active;
      loop_dir  = DirEarlier;
      phase_d   = phase_sum + StepPhase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_prev_q <= '0;
      d_prev_q <= 2'sd0;
      integ_q  <= '0;
      phase_q  <= '0;
    end else if (ctl_i.converge_start) begin
      q_prev_q <= '0;
      d_prev_q <= 2'sd0;
      integ_q  <= '0;
      phase_q  <= '0;
    end else if (slicer_i.valid) begin
      q_prev_q <= slicer_i.q;
      d_prev_q <= slicer_i.d;
      if (loop_active) begin
        integ_q <= integ_d;
        phase_q <= phase_d[PhaseWidth-2:0];
      end
    end
  end

  // Step requests
  // A firmware request replaces whatever is pending, even a step already due in this
  // slot. A loop request that finds another one waiting for the next slot is dropped.

  assign new_request = cmd_i.step || (loop_step && (!request_q || slot_i.slot_start));
  assign new_dir = cmd_i.step ? cmd_i.step_dir : loop_dir;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      request_dir_q <= 1'b0;
      armed_q       <= 1'b0;
      dir_q         <= 1'b0;
    end else begin
      if (new_request) begin
        request_q     <= 1'b1;
        request_dir_q <= new_dir;
      end else if (slot_i.slot_start) begin
        request_q <= 1'b0;
      end

      if (cmd_i.step) begin
        armed_q <= 1'b0;
      end else if (slot_i.slot_start) begin
        armed_q <= request_q;
      end else if (pi_step_o) begin
        armed_q <= 1'b0;
      end

      if (slot_i.slot_start && request_q && !cmd_i.step) begin
        dir_q <= request_dir_q;
      end
    end
  end

  assign pi_step_o = armed_q && (slot_i.slot_cycle == 4'(DacCycle));
  assign pi_dir_o  = dir_q;

  // Assertions

  `HEK_ASSERT_KNOWN(a_step_known, {pi_step_o, pi_dir_o})
  `HEK_ASSERT(a_step_one_cycle, pi_step_o |=> !pi_step_o)
  `HEK_ASSERT(a_master_fixed, !ctl_i.role |-> !loop_step)
`ifndef SYNTHESIS
  // the loop words move the way of their increment, so a wrap would show as a reversal
  logic integ_moves_right;
  logic phase_moves_right;
  assign integ_moves_right = (integ_delta < 0 || integ_d >= integ_q) &&
      (integ_delta > 0 || integ_d <= integ_q);
  assign phase_moves_right = (phase_delta < 0 || phase_sum >= phase_t'(phase_q)) &&
      (phase_delta > 0 || phase_sum <= phase_t'(phase_q));
`endif

  `HEK_ASSERT(a_integ_no_wrap, !loop_active || integ_moves_right)
  `HEK_ASSERT(a_phase_no_wrap, !loop_active || phase_moves_right)
  `HEK_ASSERT(a_phase_bound, !loop_active || ((phase_d < StepPhase) && (phase_d >= -StepPhase)))
  `HEK_COVER(c_loop_step, loop_step && !cmd_i.step)
  `HEK_COVER(c_integ_saturates, loop_active && (integ_d == IntegMax || integ_d == IntegMin))
  `HEK_COVER(c_manual_replaces, cmd_i.step && armed_q)

endmodule
