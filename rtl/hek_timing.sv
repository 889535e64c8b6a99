// Phase interpolator steps from firmware requests and from the slave-mode timing loop.
// A Gardner detector on the equalizer input drives a second-order loop once per symbol,
// and each 2^(14 + KI_SHIFT) of accumulated phase becomes one step in cycle 2 of the
// second slot after the symbol's own. The detector product comes from a radix-4 Booth
// multiplier that takes six cycles, started by the phase-0 sample of the pair.
module hek_timing
  import hek_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  hek_slot_t    slot_i,
    input  hek_ctl_t     ctl_i,
    input  hek_cfg_t     cfg_i,
    input  hek_cmd_t     cmd_i,
    // the loop has no use for the DATA flag of a sample
    /* verilator lint_off UNUSEDSIGNAL */
    input  hek_rsample_t eq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         pi_step_o,
    output logic         pi_dir_o
);

  `include "hek_assert.svh"

  localparam int unsigned DiffWidth = EqWidth + 1;
  localparam int unsigned PartialWidth = DiffWidth + 2;
  localparam int unsigned ProductWidth = DiffWidth + EqWidth;
  localparam int unsigned BoothSteps = EqWidth / 2;
  localparam int unsigned CountWidth = $clog2(BoothSteps + 2);
  localparam int unsigned DetectorShift = 4;
  localparam int unsigned DetectorWidth = ProductWidth - DetectorShift;
  localparam int unsigned IntegWidth = 22;
  localparam int unsigned PaccWidth = 32;
  localparam int unsigned GainMax = 15;
  localparam int unsigned SumWidth = DetectorWidth + GainMax + 2;
  localparam int unsigned StepExpBase = 14;
  localparam logic DirLater = 1'b0;
  localparam logic DirEarlier = 1'b1;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [DetectorWidth-1:0] detector_t;
  typedef logic signed [IntegWidth-1:0] integ_t;
  typedef logic signed [PaccWidth-1:0] pacc_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  localparam integ_t IntegMax = integ_t'(2 ** (IntegWidth - 1) - 1);
  localparam integ_t IntegMin = integ_t'(-(2 ** (IntegWidth - 1)));
  localparam pacc_t PaccMax = $signed({1'b0, {(PaccWidth - 1) {1'b1}}});
  localparam pacc_t PaccMin = $signed({1'b1, {(PaccWidth - 1) {1'b0}}});

  logic step_cycle;
  logic slot_end;
  logic symbol_start;

  assign step_cycle   = slot_i.slot_cycle == 4'(DacCycle);
  assign slot_end     = slot_i.strobe && slot_i.phase;
  assign symbol_start = eq_i.valid && !eq_i.phase && ctl_i.role;

  // Detector operands
  // r[m-1][0] and r[m-1][1] wait here for r[m][0]. The first CONVERGE slot clears them,
  // which gives the zero samples before m_c.
  logic signed [EqWidth-1:0] early_q;
  logic signed [EqWidth-1:0] middle_q;

  always_ff @(posedge clk_i) begin
    if (ctl_i.converge_start) begin
      early_q  <= '0;
      middle_q <= '0;
    end else if (eq_i.valid) begin
      if (eq_i.phase) begin
        middle_q <= eq_i.value;
      end else begin
        early_q <= eq_i.value;
      end
    end
  end

  // Booth multiplier
  // The multiplier bits leave the low word from the bottom as the product bits enter it
  // from the top, so after six steps {high_q, low_q} holds b * (a - c).
  logic [CountWidth-1:0] count_q;
  diff_t multiplicand_q;
  diff_t high_q;
  logic [EqWidth-1:0] low_q;
  logic booth_prev_q;
  logic booth_step;
  logic loop_update;
  partial_t partial;
  partial_t partial_sum;

  assign booth_step  = count_q > CountWidth'(1'b1);
  assign loop_update = count_q == CountWidth'(1'b1);

  always_comb begin
    case ({
      low_q[1:0], booth_prev_q
    })
      3'b001, 3'b010: partial = partial_t'(multiplicand_q);
      3'b011: partial = partial_t'(multiplicand_q) <<< 1;
      3'b100: partial = -(partial_t'(multiplicand_q) <<< 1);
      3'b101, 3'b110: partial = -partial_t'(multiplicand_q);
      default: partial = '0;
    endcase
    partial_sum = partial_t'(high_q) + partial;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (ctl_i.converge_start) begin
      count_q <= '0;
    end else if (symbol_start) begin
      count_q <= CountWidth'(BoothSteps + 1);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_start) begin
      multiplicand_q <= diff_t'(early_q) - diff_t'(eq_i.value);
      high_q <= '0;
      low_q <= $unsigned(middle_q);
      booth_prev_q <= 1'b0;
    end else if (booth_step) begin
      high_q <= diff_t'(partial_sum >>> 2);
      low_q <= {partial_sum[1:0], low_q[EqWidth-1:2]};
      booth_prev_q <= low_q[1];
    end
  end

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
  logic loop_run;
  logic loop_fire;
  logic loop_dir;
  logic [4:0] step_exp;
  detector_t detector;
  integ_t integ_q;
  integ_t integ_d;
  pacc_t pacc_q;
  pacc_t pacc_d;
  pacc_t pacc_sum;
  pacc_t threshold;
  logic signed [IntegWidth:0] integ_full;
  sum_t pacc_full;

  assign loop_run  = loop_update && ctl_i.role && run_q;
  assign detector  = $signed({high_q, low_q[EqWidth-1:DetectorShift]});
  assign step_exp  = 5'(StepExpBase) + 5'(ki_shift_q);
  assign threshold = $signed(PaccWidth'(1'b1) << step_exp);

  always_comb begin
    integ_full = (IntegWidth + 1)'(integ_q) + (IntegWidth + 1)'(detector);
    if (integ_full > (IntegWidth + 1)'(IntegMax)) begin
      integ_d = IntegMax;
    end else if (integ_full < (IntegWidth + 1)'(IntegMin)) begin
      integ_d = IntegMin;
    end else begin
      integ_d = integ_t'(integ_full);
    end

    pacc_full = sum_t'(pacc_q) + (sum_t'(detector) <<< gain_q) + sum_t'(integ_d);
    if (pacc_full > sum_t'(PaccMax)) begin
      pacc_sum = PaccMax;
    end else if (pacc_full < sum_t'(PaccMin)) begin
      pacc_sum = PaccMin;
    end else begin
      pacc_sum = pacc_t'(pacc_full);
    end

    loop_fire = 1'b0;
    loop_dir  = DirLater;
    pacc_d    = pacc_sum;
    if (pacc_sum >= threshold) begin
      loop_fire = loop_run;
      pacc_d    = pacc_sum - threshold;
    end else if (pacc_sum <= -threshold) begin
      loop_fire = loop_run;
      loop_dir  = DirEarlier;
      pacc_d    = pacc_sum + threshold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      pacc_q  <= '0;
    end else if (ctl_i.converge_start) begin
      integ_q <= '0;
      pacc_q  <= '0;
    end else if (loop_run) begin
      integ_q <= integ_d;
      pacc_q  <= pacc_d;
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
        loop_dir_q <= loop_dir;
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
  // symbols are nine cycles apart at least, and a step is fired before its slot starts
  `HEK_ASSERT(a_multiplier_free, symbol_start |-> count_q == '0)
  `HEK_ASSERT(a_loop_step_in_time, loop_fire |-> !loop_wait_q && !loop_armed_q)

`ifndef SYNTHESIS
  // slot numbers mod 4, to check that the update of pair m uses the configuration of its
  // own phase-1 strobe and comes in slot m + 1, so its step goes out in slot m + 2
  logic [1:0] slot_count_q;
  logic [1:0] strobe_slot_q;
  logic [1:0] pair_slot_q;
  logic [1:0] snapshot_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
      strobe_slot_q <= '0;
      pair_slot_q <= '0;
      snapshot_slot_q <= '0;
    end else begin
      if (slot_i.slot_start) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      if (slot_i.strobe && !slot_i.phase) begin
        strobe_slot_q <= slot_count_q + 2'(slot_i.slot_start);
      end
      if (symbol_start) begin
        pair_slot_q <= strobe_slot_q;
      end
      if (slot_end) begin
        snapshot_slot_q <= slot_count_q + 2'(slot_i.slot_start);
      end
    end
  end

  logic signed [PartialWidth:0] partial_check;
  logic integ_moves_right;
  logic pacc_moves_right;
  sum_t pacc_delta;

  assign partial_check = (PartialWidth + 1)'(high_q) + (PartialWidth + 1)'(partial);
  assign pacc_delta = pacc_full - sum_t'(pacc_q);
  assign integ_moves_right = (detector < 0 || integ_d >= integ_q) &&
      (detector > 0 || integ_d <= integ_q);
  assign pacc_moves_right = (pacc_delta < 0 || pacc_sum >= pacc_q) &&
      (pacc_delta > 0 || pacc_sum <= pacc_q);
`endif

  `HEK_ASSERT(a_update_in_slot,
              loop_update |-> slot_count_q == pair_slot_q + 2'd1 && !slot_i.slot_start)
  `HEK_ASSERT(a_update_own_config, loop_update |-> snapshot_slot_q == pair_slot_q)
  `HEK_ASSERT(a_partial_fits, !booth_step || partial_check == (PartialWidth + 1)'(partial_sum))
  `HEK_ASSERT(a_integ_saturates, !loop_run || integ_moves_right)
  `HEK_ASSERT(a_pacc_saturates, !loop_run || pacc_moves_right)
  `HEK_ASSERT(
      a_pacc_full_fits,
      !loop_run || (pacc_full < (sum_t'(1) <<< (SumWidth - 2)) && pacc_full >= -(sum_t'(1) <<< (SumWidth - 2))))
  `HEK_COVER(c_loop_step, pi_step_o && !armed_q)
  `HEK_COVER(c_loop_step_lost, step_cycle && armed_q && loop_armed_q)
  `HEK_COVER(c_integ_saturates, loop_run && (integ_d == IntegMax || integ_d == IntegMin))
  `HEK_COVER(c_pacc_saturates, loop_run && (pacc_sum == PaccMax || pacc_sum == PaccMin))
  `HEK_COVER(c_manual_replaces, cmd_i.step && armed_q)

endmodule
