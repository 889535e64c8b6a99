// Slot timing, transmit path and startup phase machine.
// We pair the ADC strobes, time every slot from the cycle after a phase-1
// strobe and check the strobe spacing. The phase machine decides in the last
// cycle of a slot, so every phase change, counter step and control pulse lands
// in slot cycle 0. The TX symbol of the slot (silence, PN15 or the PCS symbol
// taken in slot cycle 1) goes out in slot cycle 2.
module hek_probe
  import hek_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             adc_strobe_i,
    input  hek_cfg_t                         cfg_i,
    input  hek_cmd_t                         cmd_i,
    input  hek_energy_t                      energy_i,
    input  hek_ec_status_t                   ec_status_i,
    input  hek_eq_status_t                   eq_status_i,
    input  logic              [MseWidth-1:0] mse_i,
    input  logic              [         1:0] pcs_tx_symbol_i,
    output hek_slot_t                        slot_o,
    output hek_ctl_t                         ctl_o,
    output hek_tx_t                          tx_o,
    output logic                             dac_strobe_o,
    output logic              [         1:0] dac_symbol_o,
    output logic                             pcs_tx_req_o,
    output hek_train_status_t                status_o,
    output hek_irq_t                         events_o,
    output logic                             mse_below_o
);

  `include "hek_assert.svh"

  localparam int unsigned SlotCycleWidth = 4;
  localparam logic [SlotCycleWidth-1:0] SlotCycleMax = '1;
  localparam int unsigned QuietCycleWidth = $clog2(StrobeLossCycles);
  localparam logic [QuietCycleWidth-1:0] QuietCycleMax = '1;
  localparam int unsigned CmdWaitWidth = $clog2(CmdWaitCycles);
  localparam int unsigned PnWidth = 15;
  localparam int unsigned BackoffWidth = 16;
  localparam int unsigned BackoffDrawWidth = 7;

  // phase timer, in slots; QUIET_TIMEOUT, PEER_TIMEOUT and CONV_TIMEOUT count units of 1024
  localparam int unsigned TimerLowWidth = 10;
  localparam int unsigned TimerHighWidth = 8;
  localparam int unsigned TimerWidth = TimerLowWidth + TimerHighWidth;

  // event counter: quiet blocks, slave run and quiet counts, passed residual blocks,
  // loud blocks in HOLD, hold window, backoff draw
  localparam int unsigned CountWidth = 16;
  localparam int unsigned CountLimitWidth = $bits(cfg_i.peer_blocks);
  localparam logic [CountWidth-1:0] HoldCountBound = CountWidth'(1) << CountLimitWidth;
  localparam logic [CountWidth-1:0] ArmedCountBound = CountWidth'(1) << $bits(cfg_i.slave_quiet);

  // slot index of the last slot before each scheduled change
  localparam logic [SlotIndexWidth-1:0] LastProbeSlot = SlotIndexWidth'(LeadInSlots - 1);
  localparam logic [SlotIndexWidth-1:0] LastCorrelateSlot =
      SlotIndexWidth'(LeadInSlots + PnPeriod - 1);
  localparam logic [SlotIndexWidth-1:0] LastSlotBeforeCheck = SlotIndexWidth'(FilterFirstSlot - 1);

  // slot pairing and timing
  logic strobe_phase_d;
  logic strobe_phase_q;
  logic slot_end;
  logic slot_start_q;
  logic [SlotCycleWidth-1:0] slot_cycle_d;
  logic [SlotCycleWidth-1:0] slot_cycle_q;

  // strobe checks
  logic checked;
  logic strobe_seen;
  logic strobe_missed;
  logic [QuietCycleWidth-1:0] quiet_cycles_d;
  logic [QuietCycleWidth-1:0] quiet_cycles_q;
  logic gap_armed_d;
  logic gap_armed_q;
  logic pair_armed_d;
  logic pair_armed_q;
  logic gap_bad;
  logic pair_bad;
  logic spacing_violation;
  logic strobe_lost;
  logic spacing_now;
  logic spacing_pending_d;
  logic spacing_pending_q;

  // START and STOP
  logic cmd_written;
  logic cmd_now;
  logic cmd_stop_now;
  logic cmd_deadline;
  logic cmd_apply;
  logic cmd_pending_d;
  logic cmd_pending_q;
  logic cmd_stop_d;
  logic cmd_stop_q;
  logic [CmdWaitWidth-1:0] cmd_wait_d;
  logic [CmdWaitWidth-1:0] cmd_wait_q;

  // phase machine state
  hek_phase_e phase_d;
  hek_phase_e phase_q;
  hek_cause_e cause_d;
  hek_cause_e cause_q;
  logic [1:0] retries_d;
  logic [1:0] retries_q;
  logic [SlotIndexWidth-1:0] slot_index_d;
  logic [SlotIndexWidth-1:0] slot_index_q;
  logic [TimerWidth-1:0] timer_d;
  logic [TimerWidth-1:0] timer_q;
  logic [TimerWidth-1:0] timer_inc;
  logic [TimerWidth-1:0] backoff_timer_inc;
  logic [TimerLowWidth-1:0] backoff_low_inc;
  logic [TimerHighWidth-1:0] timeout_units;
  logic timeout_reached;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_inc;
  logic [CountLimitWidth-1:0] count_limit;
  logic count_reached;
  hek_slave_quiet_e slave_d;
  hek_slave_quiet_e slave_q;
  logic quiet_fresh_d;
  logic quiet_fresh_q;
  logic settling_d;
  logic settling_q;
  logic measuring_d;
  logic measuring_q;
  logic restart_slot_d;
  logic restart_slot_q;

  // attempt settings taken at QUIET entry
  logic [LatencyWidth-1:0] conv_latency_d;
  logic [LatencyWidth-1:0] conv_latency_q;
  logic role_d;
  logic role_q;
  logic [SlotIndexWidth-1:0] check_slot;

  // block and symbol results waiting for the next slot start
  logic energy_pending_d;
  logic energy_pending_q;
  logic energy_over_d;
  logic energy_over_q;
  logic [EnergyWidth-1:0] energy_limit;
  logic energy_now;
  logic energy_over_now;
  logic energy_loud;
  logic energy_quiet;
  logic eq_relevant;
  logic eq_flag;
  logic eq_pending_d;
  logic eq_pending_q;
  logic eq_flag_d;
  logic eq_flag_q;
  logic eq_now;
  logic eq_flag_now;
  logic eq_gate_d;
  logic eq_gate_q;
  logic eq_gate_now;
  logic eq_window_d;
  logic eq_window_q;
  logic eq_window_now;

  // MSE gate before DATA; in the wait the event counter counts window ends
  logic gate_wait_d;
  logic gate_wait_q;
  logic gate_bound_out;
  logic gate_expired_d;
  logic gate_expired_q;

  // decisions of this cycle
  logic enter_quiet;
  logic quiet_first_slot;
  logic quiet_done;
  logic slave_phase;
  logic hold_start;
  logic settle_end;
  logic attempt_failed;
  logic retry_kept;
  hek_cause_e failed_cause;
  logic hold_reached;
  logic backoff_done;
  logic [BackoffDrawWidth-1:0] backoff_mask;
  logic [BackoffDrawWidth-1:0] backoff_draw;

  // control pulses
  logic attempt_start_d;
  logic attempt_start_q;
  logic converge_start_d;
  logic converge_start_q;
  logic energy_restart_d;
  logic energy_restart_q;

  // events
  hek_irq_t events_d;
  hek_irq_t events_q;

  // LFSRs
  logic [PnWidth-1:0] pn_d;
  logic [PnWidth-1:0] pn_q;
  logic pn_feedback;
  logic [BackoffWidth-1:0] backoff_d;
  logic [BackoffWidth-1:0] backoff_q;
  logic backoff_feedback;

  // TX path
  logic launch;
  logic pn_phase;
  logic pcs_phase;
  logic [1:0] pcs_symbol;
  logic pcs_tx_req_d;
  logic pcs_tx_req_q;
  logic [1:0] tx_symbol;
  logic dac_strobe_q;
  logic [1:0] dac_symbol_d;
  logic [1:0] dac_symbol_q;

  // Slot timing

  assign slot_end = adc_strobe_i && strobe_phase_q;

  always_comb begin
    strobe_phase_d = strobe_phase_q ^ adc_strobe_i;
    if (enter_quiet) begin
      strobe_phase_d = 1'b0;
    end

    if (slot_end) begin
      slot_cycle_d = '0;
    end else if (slot_cycle_q == SlotCycleMax) begin
      slot_cycle_d = SlotCycleMax;
    end else begin
      slot_cycle_d = slot_cycle_q + 1'b1;
    end
  end

  // Strobe checks

  assign checked = (phase_q != PhIdle) && (phase_q != PhFail);
  assign strobe_seen = checked && adc_strobe_i;
  assign strobe_missed = checked && !adc_strobe_i;

  always_comb begin
    if (!checked || adc_strobe_i) begin
      quiet_cycles_d = '0;
    end else if (quiet_cycles_q == QuietCycleMax) begin
      quiet_cycles_d = QuietCycleMax;
    end else begin
      quiet_cycles_d = quiet_cycles_q + 1'b1;
    end
  end

  // The quiet count is the gap minus one and the slot cycle the pair minus one.
  assign gap_bad = (quiet_cycles_q < QuietCycleWidth'(StrobeGapMin - 1))
      || (quiet_cycles_q > QuietCycleWidth'(StrobeGapMax - 1));
  assign pair_bad = (slot_cycle_q < SlotCycleWidth'(PairGapMin - 1))
      || (slot_cycle_q > SlotCycleWidth'(PairGapMax - 1));
  assign spacing_violation = checked && adc_strobe_i
      && ((gap_armed_q && gap_bad) || (strobe_phase_q && pair_armed_q && pair_bad));
  assign strobe_lost = checked && !adc_strobe_i && (quiet_cycles_q == QuietCycleMax);

  assign gap_armed_d = checked && (gap_armed_q || adc_strobe_i);
  assign pair_armed_d = checked && (pair_armed_q || slot_end);

  // a violation in BACKOFF only raises STROBE_ERR
  assign spacing_now = spacing_pending_q || (spacing_violation && (phase_q != PhBackoff));

  // START and STOP

  assign cmd_written = cmd_i.start || cmd_i.stop;
  assign cmd_now = cmd_written || cmd_pending_q;
  assign cmd_stop_now = cmd_written ? cmd_i.stop : cmd_stop_q;
  // cmd_i comes one cycle after the write completes, and the 12 cycles count from the write
  assign cmd_deadline = cmd_pending_q && !cmd_written
      && (cmd_wait_q == CmdWaitWidth'(CmdWaitCycles - 2));
  assign cmd_apply = cmd_now && (slot_end || cmd_deadline);

  always_comb begin
    cmd_pending_d = cmd_pending_q;
    cmd_stop_d = cmd_stop_q;
    cmd_wait_d = cmd_wait_q;
    if (cmd_apply) begin
      cmd_pending_d = 1'b0;
      cmd_wait_d = '0;
    end else if (cmd_written) begin
      cmd_pending_d = 1'b1;
      cmd_stop_d = cmd_i.stop;
      cmd_wait_d = CmdWaitWidth'(1);
    end else if (cmd_pending_q) begin
      cmd_wait_d = cmd_wait_q + 1'b1;
    end
  end

  // Block and symbol results

  assign energy_limit = (phase_q == PhQuiet) ? EnergyWidth'(cfg_i.quiet_thr)
                                             : EnergyWidth'(cfg_i.resid_thr);

  // The block that closed just before a restart still reports in the restart slot.
  assign energy_now = (energy_i.valid && !restart_slot_q) || energy_pending_q;
  assign energy_over_now = energy_pending_q ? energy_over_q : (energy_i.value > energy_limit);
  assign energy_loud = energy_now && energy_over_now;
  assign energy_quiet = energy_now && !energy_over_now;

  always_comb begin
    energy_pending_d = energy_now;
    energy_over_d = energy_over_now;
    if (slot_end || (phase_d != phase_q)) begin
      energy_pending_d = 1'b0;
      energy_over_d = 1'b0;
    end
  end

  // CONVERGE counts good symbols of CONVERGE pairs, DATA watches DATA pairs for loss.
  assign eq_relevant = eq_status_i.valid
      && (((phase_q == PhConverge) && !eq_status_i.data)
          || ((phase_q == PhData) && eq_status_i.data));
  assign eq_flag = (phase_q == PhConverge) ? eq_status_i.good : eq_status_i.loss;
  assign eq_now = eq_relevant || eq_pending_q;
  assign eq_flag_now = eq_pending_q ? eq_flag_q : eq_flag;
  // The MSE gate's compare sits here rather than beside the estimate, where it loaded
  // the DFE's thinnest path.
  assign mse_below_o = mse_i < MseWidth'(cfg_i.gate_thr);
  assign eq_gate_now = eq_pending_q ? eq_gate_q : mse_below_o;
  assign eq_window_now = eq_pending_q ? eq_window_q : eq_status_i.window_end;

  always_comb begin
    eq_pending_d = eq_now;
    eq_flag_d = eq_flag_now;
    eq_gate_d = eq_gate_now;
    eq_window_d = eq_window_now;
    if (slot_end || (phase_d != phase_q)) begin
      eq_pending_d = 1'b0;
      eq_flag_d = 1'b0;
      eq_gate_d = 1'b0;
      eq_window_d = 1'b0;
    end
  end

  // Counters and compares

  always_comb begin
    timer_inc = timer_q + 1'b1;
    if (&timer_q) begin
      timer_inc = timer_q;
    end

    // BACKOFF counts UNIT slots in the low field and units in the high field
    backoff_low_inc = timer_q[TimerLowWidth-1:0] + 1'b1;
    if (backoff_low_inc >= TimerLowWidth'(cfg_i.backoff_unit)) begin
      backoff_timer_inc = {timer_q[TimerWidth-1:TimerLowWidth] + 1'b1, {TimerLowWidth{1'b0}}};
    end else begin
      backoff_timer_inc = {timer_q[TimerWidth-1:TimerLowWidth], backoff_low_inc};
    end

    count_inc = count_q + 1'b1;
    if (&count_q) begin
      count_inc = count_q;
    end
  end

  assign backoff_mask = BackoffDrawWidth'((8'd1 << cfg_i.backoff_width) - 8'd1);
  assign backoff_draw = backoff_q[BackoffDrawWidth-1:0] & backoff_mask;
  assign backoff_done = (timer_q[TimerLowWidth-1:0] == '0)
      && ((timer_q[TimerWidth-1:TimerLowWidth] >= TimerHighWidth'(count_q))
          || (cfg_i.backoff_unit == '0));

  // one timeout compare and one count compare, with the limit of the phase
  always_comb begin
    if (phase_q == PhQuiet) begin
      timeout_units = cfg_i.quiet_timeout;
    end else if (phase_q == PhHold) begin
      timeout_units = TimerHighWidth'(cfg_i.peer_timeout);
    end else begin
      timeout_units = cfg_i.conv_timeout;
    end

    if (phase_q == PhHold) begin
      count_limit = cfg_i.peer_blocks;
    end else if (role_q) begin
      count_limit = CountLimitWidth'(cfg_i.slave_quiet);
    end else begin
      count_limit = CountLimitWidth'(cfg_i.quiet_blocks);
    end
  end

  assign timeout_reached = timer_inc[TimerWidth-1:TimerLowWidth] >= timeout_units;
  assign count_reached = count_inc >= CountWidth'(count_limit);

  assign slave_phase = (phase_q == PhQuiet) && role_q;

  // The slave's QUIET state lives in the two flops of the LOAD check steps, which are free
  // in QUIET and cleared at every phase change.
  assign slave_q = hek_slave_quiet_e'({measuring_q, settling_q});

  // A limit of 0 acts as 1 here without a special case, because count_inc is at least 1.
  assign quiet_done = energy_quiet && count_reached && (!role_q || (slave_q == SlaveArmed));

  // 2^HOLD_EXP is reached once any bit at or above HOLD_EXP is set
  assign hold_reached = (count_inc >> cfg_i.hold_exp) != '0;

  // A bound of 0 runs out on the symbol that starts the wait, any other on a window end.
  assign gate_bound_out = gate_wait_q
      ? (eq_window_now && (count_inc >= CountWidth'(cfg_i.gate_windows)))
      : (cfg_i.gate_windows == '0);

  assign check_slot = LastSlotBeforeCheck + SlotIndexWidth'(conv_latency_q);

  // Phase machine

  always_comb begin
    phase_d = phase_q;
    cause_d = cause_q;
    retries_d = retries_q;
    enter_quiet = 1'b0;
    quiet_first_slot = 1'b0;
    settle_end = 1'b0;
    attempt_failed = 1'b0;
    retry_kept = 1'b0;
    failed_cause = CauseNone;
    events_d = '0;

    timer_d = timer_q;
    count_d = count_q;
    settling_d = settling_q;
    measuring_d = measuring_q;
    slave_d = slave_q;
    gate_wait_d = gate_wait_q;
    gate_expired_d = gate_expired_q;
    if (slot_end) begin
      timer_d = (phase_q == PhBackoff) ? backoff_timer_inc : timer_inc;
    end

    if (cmd_apply) begin
      if (cmd_stop_now) begin
        phase_d = PhIdle;
      end else begin
        phase_d = PhQuiet;
        retries_d = cfg_i.retries;
        cause_d = CauseNone;
        gate_expired_d = 1'b0;
        enter_quiet = 1'b1;
      end
    end else if (strobe_lost) begin
      phase_d = PhFail;
      cause_d = CauseStrobeLoss;
      events_d.failed = 1'b1;
    end else if (slot_end) begin
      if (spacing_now) begin
        if (phase_q == PhData) begin
          phase_d = PhIdle;
          cause_d = CauseSpacing;
          events_d.link_down = 1'b1;
        end else begin
          attempt_failed = 1'b1;
          failed_cause   = CauseSpacing;
        end
      end else begin
        case (phase_q)
          PhQuiet: begin
            if (quiet_fresh_q) begin
              quiet_first_slot = 1'b1;
            end else if (quiet_done) begin
              phase_d = PhProbe;
            end else if (timeout_reached && !(role_q && (slave_q == SlaveSeekLoud))) begin
              attempt_failed = 1'b1;
              failed_cause   = CauseBusy;
            end else if (energy_now && !role_q) begin
              count_d = energy_over_now ? '0 : count_inc;
            end else if (energy_now) begin
              case (slave_q)
                SlaveSeekQuiet: begin
                  if (!energy_over_now) begin
                    slave_d = SlaveSeekLoud;
                  end
                end
                SlaveSeekLoud: begin
                  if (energy_over_now) begin
                    slave_d = SlaveRun;
                    count_d = CountWidth'(1);
                    timer_d = '0;
                  end
                end
                SlaveRun: begin
                  if (!energy_over_now) begin
                    slave_d = SlaveSeekLoud;
                  end else if (count_inc == CountWidth'(ArmBlocks)) begin
                    slave_d = SlaveArmed;
                    count_d = '0;
                  end else begin
                    count_d = count_inc;
                  end
                end
                SlaveArmed: begin
                  if (!energy_over_now) begin
                    count_d = count_inc;
                  end else if (count_q != '0) begin
                    slave_d = SlaveRun;
                    count_d = CountWidth'(1);
                    timer_d = '0;
                  end
                end
                default: begin
                end
              endcase
            end
          end
          PhProbe: begin
            if (slot_index_q == LastProbeSlot) begin
              phase_d = PhCorrelate;
            end
          end
          PhCorrelate: begin
            if (slot_index_q == LastCorrelateSlot) begin
              phase_d = PhLoad;
            end
          end
          PhLoad: begin
            if (!settling_q && !measuring_q) begin
              if (slot_index_q == check_slot) begin
                if (ec_status_i.clip_over) begin
                  attempt_failed = 1'b1;
                  failed_cause   = CauseClip;
                end else begin
                  settling_d = 1'b1;
                  timer_d = '0;
                end
              end
            end else if (settling_q) begin
              if (timer_inc >= (TimerWidth'(1'b1) << cfg_i.settle_exp)) begin
                settle_end = 1'b1;
                settling_d = 1'b0;
                measuring_d = 1'b1;
                count_d = '0;
              end
            end else if (energy_now) begin
              if (energy_over_now) begin
                attempt_failed = 1'b1;
                failed_cause   = CauseResidual;
              end else if (count_inc == CountWidth'(ResidBlocks)) begin
                phase_d = role_q ? PhConverge : PhHold;
              end else begin
                count_d = count_inc;
              end
            end
          end
          // The timeout only runs until the first loud block, and from then on a quiet
          // block ends the attempt. The timeout keeps the retry, so a master goes on
          // probing until its slave comes.
          PhHold: begin
            if (energy_loud) begin
              if (count_reached) begin
                phase_d = PhConverge;
              end else begin
                count_d = count_inc;
              end
            end else if ((count_q != '0) ? energy_now : timeout_reached) begin
              attempt_failed = 1'b1;
              retry_kept     = count_q == '0;
              failed_cause   = CauseTimeout;
            end
          end
          // Once the good-symbol count is met, DATA waits for the MSE gate or its bound,
          // and the timeout is held off until a bad symbol ends the wait.
          PhConverge: begin
            if (eq_now && eq_flag_now && (gate_wait_q || hold_reached)) begin
              if (eq_gate_now || gate_bound_out) begin
                phase_d = PhData;
                gate_expired_d = !eq_gate_now;
              end else if (!gate_wait_q) begin
                gate_wait_d = 1'b1;
                count_d = '0;
              end else if (eq_window_now) begin
                count_d = count_inc;
              end
            end else if (timeout_reached && !gate_wait_q) begin
              attempt_failed = 1'b1;
              failed_cause   = CauseTimeout;
            end else if (eq_now) begin
              count_d = eq_flag_now ? count_inc : '0;
              gate_wait_d = 1'b0;
            end
          end
          PhData: begin
            if (eq_now && eq_flag_now) begin
              phase_d = PhIdle;
              cause_d = CauseLinkLoss;
              events_d.link_down = 1'b1;
            end
          end
          PhBackoff: begin
            if (backoff_done) begin
              phase_d = PhQuiet;
              enter_quiet = 1'b1;
            end
          end
          PhIdle, PhFail: begin
          end
          default: begin
          end
        endcase
      end
    end

    if (attempt_failed) begin
      cause_d = failed_cause;
      events_d.attempt_failed = 1'b1;
      if (retry_kept || (retries_q != '0)) begin
        retries_d = retry_kept ? retries_q : retries_q - 1'b1;
        phase_d   = PhBackoff;
        timer_d   = '0;
        count_d   = role_q ? '0 : CountWidth'(backoff_draw);
      end else begin
        phase_d = PhFail;
        events_d.failed = 1'b1;
      end
    end

    // entry actions
    quiet_fresh_d = quiet_fresh_q && !slot_end && (phase_d == phase_q);
    if (enter_quiet) begin
      quiet_fresh_d = !slot_end;
      quiet_first_slot = slot_end;
    end
    if (quiet_first_slot) begin
      timer_d = '0;
      count_d = '0;
      slave_d = SlaveSeekQuiet;
    end
    if (phase_q == PhQuiet) begin
      {measuring_d, settling_d} = slave_d;
    end
    if (phase_d != phase_q) begin
      settling_d  = 1'b0;
      measuring_d = 1'b0;
      gate_wait_d = 1'b0;
    end
    if ((phase_d inside {PhHold, PhConverge}) && (phase_d != phase_q)) begin
      timer_d = '0;
      count_d = '0;
    end
    if ((phase_d == PhData) && (phase_q != PhData)) begin
      events_d.link_up = 1'b1;
    end
  end

  // Control pulses and the slot index

  assign hold_start = slot_end && (phase_d == PhHold) && (phase_q != PhHold);

  assign attempt_start_d = slot_end && (phase_d == PhProbe) && (phase_q != PhProbe);
  assign converge_start_d = slot_end && (phase_d == PhConverge) && (phase_q != PhConverge);
  assign energy_restart_d = quiet_first_slot || settle_end || hold_start;
  assign restart_slot_d = slot_end ? energy_restart_d : restart_slot_q;

  always_comb begin
    slot_index_d = slot_index_q;
    if (attempt_start_d) begin
      slot_index_d = '0;
    end else if (slot_end && !(&slot_index_q)) begin
      slot_index_d = slot_index_q + 1'b1;
    end
  end

  always_comb begin
    spacing_pending_d = spacing_now;
    if (slot_end || (phase_d != phase_q)) begin
      spacing_pending_d = 1'b0;
    end
  end

  assign conv_latency_d = enter_quiet ? cfg_i.conv_latency : conv_latency_q;
  assign role_d = enter_quiet ? cfg_i.role : role_q;

  // Backoff LFSR

  assign backoff_feedback = (backoff_q[15] ^ backoff_q[14] ^ backoff_q[12] ^ backoff_q[3])
      || (backoff_q == '0);

  always_comb begin
    backoff_d = backoff_q;
    if (cmd_i.seed_load) begin
      backoff_d = cfg_i.backoff_seed;
    end else if (slot_end) begin
      backoff_d = {backoff_q[BackoffWidth-2:0], backoff_feedback};
    end
  end

  // PN15 and the TX mux

  assign launch = (slot_cycle_q == SlotCycleWidth'(TxReqCycle));
  assign pcs_symbol = (pcs_tx_symbol_i == 2'b10) ? 2'b00 : pcs_tx_symbol_i;
  assign pn_feedback = (pn_q[14] ^ pn_q[13]) || (pn_q == '0);

  assign pn_phase = phase_q inside {PhProbe, PhCorrelate, PhLoad};
  assign pcs_phase = phase_q inside {PhConverge, PhData};

  always_comb begin
    pn_d = pn_q;
    if (enter_quiet) begin
      pn_d = cfg_i.pn_seed;
    end else if (launch && pn_phase) begin
      pn_d = {pn_q[PnWidth-2:0], pn_feedback};
    end

    if (pn_phase) begin
      tx_symbol = pn_feedback ? 2'b01 : 2'b11;
    end else if (pcs_phase) begin
      tx_symbol = pcs_symbol;
    end else begin
      tx_symbol = 2'b00;
    end
  end

  assign pcs_tx_req_d = slot_start_q && !slot_end && pcs_phase;
  assign dac_symbol_d = launch ? tx_symbol : dac_symbol_q;

  // Registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_phase_q <= 1'b0;
      slot_start_q <= 1'b0;
      slot_cycle_q <= SlotCycleMax;
      quiet_cycles_q <= '0;
      gap_armed_q <= 1'b0;
      pair_armed_q <= 1'b0;
      spacing_pending_q <= 1'b0;
      cmd_pending_q <= 1'b0;
      cmd_stop_q <= 1'b0;
      cmd_wait_q <= '0;
      phase_q <= PhIdle;
      cause_q <= CauseNone;
      retries_q <= '0;
      slot_index_q <= '1;
      timer_q <= '0;
      count_q <= '0;
      quiet_fresh_q <= 1'b0;
      settling_q <= 1'b0;
      measuring_q <= 1'b0;
      restart_slot_q <= 1'b0;
      conv_latency_q <= CfgReset.conv_latency;
      role_q <= CfgReset.role;
      energy_pending_q <= 1'b0;
      energy_over_q <= 1'b0;
      eq_pending_q <= 1'b0;
      eq_flag_q <= 1'b0;
      eq_gate_q <= 1'b0;
      eq_window_q <= 1'b0;
      gate_wait_q <= 1'b0;
      gate_expired_q <= 1'b0;
      attempt_start_q <= 1'b0;
      converge_start_q <= 1'b0;
      energy_restart_q <= 1'b0;
      events_q <= '0;
      pn_q <= CfgReset.pn_seed;
      backoff_q <= CfgReset.backoff_seed;
      pcs_tx_req_q <= 1'b0;
      dac_strobe_q <= 1'b0;
      dac_symbol_q <= 2'b00;
    end else begin
      strobe_phase_q <= strobe_phase_d;
      slot_start_q <= slot_end;
      slot_cycle_q <= slot_cycle_d;
      quiet_cycles_q <= quiet_cycles_d;
      gap_armed_q <= gap_armed_d;
      pair_armed_q <= pair_armed_d;
      spacing_pending_q <= spacing_pending_d;
      cmd_pending_q <= cmd_pending_d;
      cmd_stop_q <= cmd_stop_d;
      cmd_wait_q <= cmd_wait_d;
      phase_q <= phase_d;
      cause_q <= cause_d;
      retries_q <= retries_d;
      slot_index_q <= slot_index_d;
      timer_q <= timer_d;
      count_q <= count_d;
      quiet_fresh_q <= quiet_fresh_d;
      settling_q <= settling_d;
      measuring_q <= measuring_d;
      restart_slot_q <= restart_slot_d;
      conv_latency_q <= conv_latency_d;
      role_q <= role_d;
      energy_pending_q <= energy_pending_d;
      energy_over_q <= energy_over_d;
      eq_pending_q <= eq_pending_d;
      eq_flag_q <= eq_flag_d;
      eq_gate_q <= eq_gate_d;
      eq_window_q <= eq_window_d;
      gate_wait_q <= gate_wait_d;
      gate_expired_q <= gate_expired_d;
      attempt_start_q <= attempt_start_d;
      converge_start_q <= converge_start_d;
      energy_restart_q <= energy_restart_d;
      events_q <= events_d;
      pn_q <= pn_d;
      backoff_q <= backoff_d;
      pcs_tx_req_q <= pcs_tx_req_d;
      dac_strobe_q <= launch;
      dac_symbol_q <= dac_symbol_d;
    end
  end

  // Outputs

  assign slot_o.strobe = adc_strobe_i;
  assign slot_o.phase = strobe_phase_q;
  assign slot_o.slot_start = slot_start_q;
  assign slot_o.slot_cycle = slot_cycle_q;

  assign ctl_o.phase = phase_q;
  assign ctl_o.attempt_start = attempt_start_q;
  assign ctl_o.converge_start = converge_start_q;
  assign ctl_o.energy_restart = energy_restart_q;
  assign ctl_o.quiet_entry = enter_quiet;
  assign ctl_o.slot_index = slot_index_q;
  assign ctl_o.conv_latency = conv_latency_q;
  assign ctl_o.role = role_q;

  assign dac_strobe_o = dac_strobe_q;
  assign dac_symbol_o = dac_symbol_q;
  assign pcs_tx_req_o = pcs_tx_req_q;
  assign tx_o.valid = dac_strobe_q;
  assign tx_o.symbol = hek_sym_t'(dac_symbol_q);

  assign status_o.phase = phase_q;
  assign status_o.retries_left = retries_q;
  assign status_o.cause = cause_q;
  assign status_o.gate_expired = gate_expired_q;

  always_comb begin
    events_o = events_q;
    events_o.strobe_err = spacing_violation;
    events_o.tx_code = pcs_tx_req_q && (pcs_tx_symbol_i == 2'b10);
    events_o.tdr_done = 1'b0;
    events_o.coef_ready = 1'b0;
  end

  // Assertions

  `HEK_ASSERT_KNOWN(a_outputs_known, {slot_o, ctl_o, tx_o, dac_strobe_o, dac_symbol_o,
                                      pcs_tx_req_o, status_o, events_o})
  `HEK_ASSERT(a_phase_legal, phase_q <= PhHold)

  // strobe checks, stated on the strobe train itself
  `HEK_ASSERT(a_double_strobe_flagged, strobe_seen ##1 strobe_seen |-> events_o.strobe_err)
  `HEK_ASSERT(a_short_gap_flagged,
              strobe_seen ##1 strobe_missed [* 1: 2] ##1 strobe_seen |-> events_o.strobe_err)
  `HEK_ASSERT(a_long_gap_flagged,
              strobe_seen ##1 strobe_missed [* 6: 30] ##1 strobe_seen |-> events_o.strobe_err)
  `HEK_ASSERT(a_no_check_when_idle, !checked |-> !events_o.strobe_err)
  `HEK_ASSERT(a_strobe_loss,
              strobe_missed [* StrobeLossCycles] |=> phase_q inside {PhFail, PhIdle, PhQuiet})
  `HEK_ASSERT(a_strobe_loss_cause, $changed(phase_q) && (phase_q == PhFail) && !$past(slot_end)
                                   |-> cause_q == CauseStrobeLoss)
  `HEK_ASSERT(a_phase_at_slot_start,
              $changed(phase_q) |-> slot_start_q || (phase_q inside {PhFail, PhIdle, PhQuiet}))
  `HEK_ASSERT(a_slot_start_after_phase1, slot_start_q |-> $past(slot_end))

  // one PCS symbol per request, sent exactly once
  `HEK_ASSERT(a_req_in_pcs_phases, pcs_tx_req_o |-> pcs_phase)
  `HEK_ASSERT(a_req_sent_once,
              pcs_tx_req_o |=> dac_strobe_o && !pcs_tx_req_o && (dac_symbol_o == $past(pcs_symbol)))
  `HEK_ASSERT(a_pcs_symbol_has_req, dac_strobe_o && $past(pcs_phase) |-> $past(pcs_tx_req_o))
  `HEK_ASSERT(a_dac_pam3, dac_symbol_o != 2'b10)
  `HEK_ASSERT(a_pn_never_stuck, $past(launch && pn_phase) |-> pn_q != '0)

  // counters saturate and never wrap
  `HEK_ASSERT(a_slot_index_saturates, &slot_index_q && !attempt_start_d |=> &slot_index_q)
  `HEK_ASSERT(a_slot_cycle_saturates, &slot_cycle_q && !slot_end |=> &slot_cycle_q)
  `HEK_ASSERT(a_timer_no_wrap, &timer_q && (timer_d != '0) |=> &timer_q)
  `HEK_ASSERT(a_count_no_wrap, &count_q && (count_d != '0) && !attempt_failed |=> &count_q)
  `HEK_ASSERT(a_slave_backoff_one_slot, (phase_q == PhBackoff) && role_q |-> count_q == '0)
  `HEK_ASSERT(a_backoff_draw_fits, (phase_q == PhBackoff) |-> count_q < (1 << BackoffDrawWidth))

  // input contracts: one block result and one symbol result per slot. A slot that runs
  // past the longest legal pair, because a strobe is missing or the strobes stopped,
  // can meet a second symbol result from the pairs still in flight.
  `HEK_ASSERT(a_energy_once_per_slot, energy_i.valid |-> !energy_pending_q)
  `HEK_ASSERT(a_eq_once_per_slot,
              eq_status_i.valid && eq_pending_q |-> slot_cycle_q > SlotCycleWidth'(PairGapMax - 1))

  // HOLD and the slave's QUIET
  `HEK_ASSERT(a_hold_master_only, (phase_q == PhHold) |-> !role_q)
  `HEK_ASSERT(a_hold_from_load, hold_start |-> phase_q == PhLoad)
  `HEK_ASSERT(a_hold_restarts_energy, hold_start |=> ctl_o.energy_restart)
  `HEK_ASSERT(a_hold_no_request, $past(phase_q) == PhHold |-> !pcs_tx_req_o)
  `HEK_ASSERT(a_hold_tx_silent, dac_strobe_o && $past(phase_q) == PhHold |-> dac_symbol_o == 2'b00)
  `HEK_ASSERT(a_hold_count_bound, (phase_q == PhHold) |-> count_q < HoldCountBound)
  `HEK_ASSERT(a_slave_probe_from_armed,
              slave_phase && (phase_d == PhProbe) |-> slave_q == SlaveArmed)
  `HEK_ASSERT(a_slave_run_bound,
              slave_phase && (slave_q == SlaveRun) |-> count_q inside {[1 : ArmBlocks - 1]})
  `HEK_ASSERT(a_seek_loud_waits,
              slave_phase && (slave_q == SlaveSeekLoud) |-> failed_cause != CauseBusy)
  `HEK_ASSERT(a_slave_armed_bound,
              slave_phase && (slave_q == SlaveArmed) |-> count_q < ArmedCountBound)

  // MSE gate
  logic good_counted;
  logic data_entry;
  logic start_applied;
  assign good_counted = eq_now && eq_flag_now && hold_reached;
  assign data_entry = (phase_q == PhConverge) && (phase_d == PhData);
  assign start_applied = cmd_apply && !cmd_stop_now;

  `HEK_ASSERT(a_gate_wait_in_converge, gate_wait_q |-> phase_q == PhConverge)
  `HEK_ASSERT(a_gate_wait_after_count,
              !gate_wait_q && gate_wait_d |-> good_counted && !eq_gate_now && !gate_bound_out)
  `HEK_ASSERT(a_gate_holds_timeout,
              slot_end && gate_wait_q && !cmd_apply && !spacing_now |-> !attempt_failed)
  `HEK_ASSERT(a_data_through_gate,
              data_entry |-> eq_now && eq_flag_now && (eq_gate_now || gate_bound_out))
  `HEK_ASSERT(a_gate_expired_on_entry,
              gate_expired_d && !gate_expired_q |-> data_entry && !eq_gate_now)
  `HEK_ASSERT(a_gate_expired_cleared,
              gate_expired_q && !gate_expired_d |-> start_applied || data_entry)
  `HEK_COVER(c_gate_wait, !gate_wait_q && gate_wait_d)
  `HEK_COVER(c_gate_passed, gate_wait_q && (phase_d == PhData) && eq_gate_now)
  `HEK_COVER(c_gate_bound_out, gate_wait_q && (phase_d == PhData) && !eq_gate_now)
  `HEK_COVER(c_gate_wait_broken, gate_wait_q && !gate_wait_d && (phase_d == PhConverge))
  `HEK_COVER(c_gate_timeout_held, slot_end && gate_wait_q && timeout_reached)

  `HEK_COVER(c_hold_to_converge, (phase_q == PhHold) && (phase_d == PhConverge))
  `HEK_COVER(c_hold_loud_at_timeout,
             (phase_q == PhHold) && energy_loud && timeout_reached && (count_q == '0) && slot_end)
  `HEK_COVER(c_slave_rearmed, slave_phase && (slave_q == SlaveArmed) && (slave_d == SlaveRun))
  `HEK_COVER(c_slave_probe, slave_phase && (phase_d == PhProbe))
  `HEK_COVER(c_spacing_in_backoff, spacing_violation && (phase_q == PhBackoff))
  `HEK_COVER(c_cmd_deadline, cmd_apply && !slot_end)
  `HEK_COVER(c_strobe_loss, strobe_lost)
  `HEK_COVER(c_link_up, events_q.link_up)

endmodule
