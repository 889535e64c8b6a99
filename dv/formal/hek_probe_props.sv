// Transmit path and phase bound properties of hek_probe
module hek_probe_props
  import hek_pkg::*;
#(
    parameter int unsigned CountWidth = 16
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         adc_strobe_i,
    input hek_cfg_t                     cfg_i,
    input hek_energy_t                  energy_i,
    input logic        [           1:0] pcs_tx_symbol_i,
    input hek_slot_t                    slot_o,
    input hek_ctl_t                     ctl_o,
    input logic                         dac_strobe_o,
    input logic        [           1:0] dac_symbol_o,
    input logic                         pcs_tx_req_o,
    input logic        [          17:0] timer_q,
    input logic                         quiet_fresh_q,
    input logic                         enter_quiet,
    input logic        [CountWidth-1:0] count_q,
    input logic                         settling_q,
    input logic                         measuring_q,
    input logic                         restart_slot_q,
    input logic                         energy_pending_q,
    input logic                         energy_over_q,
    input logic        [           6:0] backoff_mask,
    input logic                         spacing_pending_q,
    input logic                         gate_wait_q
);

  localparam logic [SlotIndexWidth-1:0] LastProbeSlot = SlotIndexWidth'(LeadInSlots - 1);
  localparam logic [SlotIndexWidth-1:0] LastCorrelateSlot =
      SlotIndexWidth'(LeadInSlots + PnPeriod - 1);

  hek_phase_e phase;
  logic pcs_phase;
  logic pn_phase;
  logic [1:0] pcs_symbol;

  assign phase = ctl_o.phase;
  assign pcs_phase = phase inside {PhConverge, PhData};
  assign pn_phase = phase inside {PhProbe, PhCorrelate, PhLoad};
  assign pcs_symbol = pcs_tx_symbol_i == 2'b10 ? 2'b00 : pcs_tx_symbol_i;

  // state of the cycle before, and requests not yet answered
  logic req_q;
  logic pcs_phase_q;
  logic pn_phase_q;
  logic [1:0] taken_q;
  logic strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      pcs_phase_q <= 1'b0;
      pn_phase_q <= 1'b0;
      taken_q <= 2'b00;
      strobe_q <= 1'b0;
    end else begin
      req_q <= pcs_tx_req_o;
      pcs_phase_q <= pcs_phase;
      pn_phase_q <= pn_phase;
      taken_q <= pcs_symbol;
      strobe_q <= dac_strobe_o;
    end
  end

  // slot timing as the other units rely on it
  logic slot_end_q;
  logic [3:0] slot_cycle_q;
  logic [3:0] next_cycle;
  hek_ctl_t ctl_q;
  logic ctl_steady;
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_end_q   <= 1'b0;
      slot_cycle_q <= '1;
    end else begin
      slot_end_q   <= adc_strobe_i && slot_o.phase;
      slot_cycle_q <= slot_o.slot_cycle;
    end
  end

  always_ff @(posedge clk_i) begin
    ctl_q <= ctl_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (slot_o.slot_start) begin
      seen_q <= 1'b1;
    end
  end

  // a phase change at a slot start follows the phase table
  function automatic logic arc_legal(hek_phase_e from, hek_phase_e to);
    case (to)
      PhCorrelate: return from == PhProbe;
      PhLoad: return from == PhCorrelate;
      PhHold: return from == PhLoad;
      PhConverge: return from inside {PhLoad, PhHold};
      PhData: return from == PhConverge;
      PhProbe: return from == PhQuiet;
      default: return 1'b1;
    endcase
  endfunction

  logic slot_steps;

  assign slot_steps = !slot_o.slot_start || ((ctl_o.attempt_start
      || ctl_o.slot_index == (&ctl_q.slot_index ? ctl_q.slot_index : ctl_q.slot_index + 1'b1))
      && (ctl_o.phase == ctl_q.phase || arc_legal(
      ctl_q.phase, ctl_o.phase
  )) && (ctl_o.phase != PhProbe || ctl_q.phase == PhProbe || ctl_o.attempt_start) &&
      (!ctl_o.attempt_start || ctl_o.slot_index == '0));

  // between slot starts only a command or strobe loss changes the phase
  assign ctl_steady = slot_o.slot_start || (ctl_o.slot_index == ctl_q.slot_index
      && !ctl_o.attempt_start && !ctl_o.converge_start
      && (ctl_o.phase == ctl_q.phase || ctl_o.phase inside {PhIdle, PhQuiet, PhFail})
      && (ctl_o.conv_latency == ctl_q.conv_latency || ctl_o.phase == PhQuiet));

  // what hek_ecctl needs to plan a pass a cycle ahead
  logic latency_steady;
  logic probe_in_time;
  logic correlate_in_time;

  assign latency_steady = ctl_o.conv_latency == ctl_q.conv_latency || ctl_o.phase == PhQuiet;
  assign probe_in_time = ctl_o.phase != PhProbe || ctl_o.slot_index <= LastProbeSlot;
  assign correlate_in_time = ctl_o.phase != PhCorrelate || ctl_o.slot_index <= LastCorrelateSlot;

  assign next_cycle = slot_end_q ? 4'd0 : (slot_cycle_q == '1 ? slot_cycle_q : slot_cycle_q + 1'b1);

  // DAC symbol classes
  logic silent;
  logic pn_level;

  assign silent   = dac_symbol_o == 2'b00;
  assign pn_level = dac_symbol_o == 2'b01 || dac_symbol_o == 2'b11;

  // Slot starts since the phase was entered, counted in the cycle that shows the new
  // phase. START in QUIET enters QUIET again without a change of phase. The settings
  // must not change within the phase for its bound to apply.
  localparam int unsigned SlotsWidth = 20;
  localparam logic [SlotsWidth-1:0] SlotsMax = '1;

  hek_phase_e last_phase_q;
  logic quiet_again_q;
  logic [SlotsWidth-1:0] slots_q;
  logic [SlotsWidth-1:0] slots;
  logic entered;
  hek_cfg_t cfg_q;
  logic cfg_same;
  logic cfg_changed_q;
  logic settled;

  assign entered = phase != last_phase_q || quiet_again_q;
  always_comb begin
    if (entered) begin
      slots = '0;
    end else if (slot_o.slot_start && slots_q != SlotsMax) begin
      slots = slots_q + 1'b1;
    end else begin
      slots = slots_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_phase_q <= PhIdle;
      quiet_again_q <= 1'b0;
      slots_q <= '0;
    end else begin
      last_phase_q <= phase;
      quiet_again_q <= enter_quiet;
      slots_q <= slots;
    end
  end

  // settings unchanged from the cycle before the phase began, in which BACKOFF
  // draws its length
  assign cfg_same = cfg_i == cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      cfg_changed_q <= 1'b0;
    end else begin
      cfg_q <= cfg_i;
      if (entered) begin
        cfg_changed_q <= !cfg_same;
      end else if (!cfg_same) begin
        cfg_changed_q <= 1'b1;
      end
    end
  end

  assign settled = cfg_same && (entered || !cfg_changed_q);

  // Energy results as the phase machine counts them. A result that arrives in the slot
  // of an energy restart is dropped. The block spacing is the front end's, and the
  // proof assumes it in LOAD and HOLD, where the bounds wait on block results.
  localparam int unsigned SinceWidth = 8;
  localparam int unsigned EnergyShift = $clog2(EnergyBlockPairs);
  localparam logic [SinceWidth-1:0] SinceMax = '1;

  logic restart_q;
  logic in_restart;
  logic counted;
  logic pending_q;
  logic pending;
  logic [SinceWidth-1:0] since_q;
  logic [SinceWidth-1:0] since_stepped;
  logic [SinceWidth-1:0] since;
  logic spacing_kept;
  logic once_per_slot;

  assign in_restart = ctl_o.energy_restart || (restart_q && !slot_o.slot_start);
  assign counted = energy_i.valid && !in_restart;
  assign pending = counted || (pending_q && !slot_o.slot_start && !entered);

  assign since_stepped = slot_o.slot_start && since_q != SinceMax ? since_q + 1'b1 : since_q;
  assign since = entered || ctl_o.energy_restart || counted ? '0 : since_stepped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
      pending_q <= 1'b0;
      since_q   <= '0;
    end else begin
      restart_q <= in_restart;
      pending_q <= pending;
      since_q   <= since;
    end
  end

  assign once_per_slot = !(phase inside {PhLoad, PhHold}) || !(counted && pending_q
      && !slot_o.slot_start && !entered);
  assign spacing_kept = !(phase inside {PhLoad, PhHold}) || entered || ctl_o.energy_restart
      || since_stepped <= SinceWidth'(EnergyBlockPairs);

  // phase bounds in slots: a timeout of T leaves after at most T * 1024 slots
  function automatic logic [SlotsWidth-1:0] timeout_slots(logic [7:0] count);
    return count == '0 ? SlotsWidth'(1) : {2'b00, count, 10'b0};
  endfunction

  logic probe_bound;
  logic correlate_bound;
  logic quiet_bound;
  logic converge_bound;

  assign probe_bound = phase != PhProbe || slots < SlotsWidth'(LeadInSlots);
  assign correlate_bound = phase != PhCorrelate || slots < SlotsWidth'(PnPeriod);
  // a slave restarts its QUIET timer on loud blocks, so only a master's QUIET is bounded
  assign quiet_bound = phase != PhQuiet || ctl_o.role || slots <= timeout_slots(
      cfg_i.quiet_timeout
  );
  // The MSE gate's wait holds the timeout off, and the slot after a wait ends can
  // still be CONVERGE past it.
  logic gate_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_held_q <= 1'b0;
    end else if (adc_strobe_i && slot_o.phase) begin
      gate_held_q <= gate_wait_q;
    end
  end

  assign converge_bound = phase != PhConverge || gate_wait_q || gate_held_q
      || slots <= timeout_slots(cfg_i.conv_timeout);

  // a wait counts at most 254 window ends, because GATE_WINDOWS ends it at 255
  logic gate_wait_bound;
  assign gate_wait_bound = !gate_wait_q || count_q < CountWidth'(255);

  // LOAD runs L + 28 slots up to the clip check, settles for 2^SETTLE_EXP slots and
  // then measures 16 blocks, the last one deciding in the slot after its last pair.
  localparam int unsigned LoadFixedSlots = FilterFirstSlot - (LeadInSlots + PnPeriod)
      + ResidBlocks * EnergyBlockPairs;

  logic [SlotsWidth-1:0] check_slots;
  logic [SlotsWidth-1:0] settle_slots;
  logic [SlotsWidth-1:0] load_slots;
  logic load_bound;

  assign check_slots = SlotsWidth'(FilterFirstSlot - (LeadInSlots + PnPeriod))
      + SlotsWidth'(ctl_o.conv_latency);
  assign settle_slots = SlotsWidth'(1) << cfg_i.settle_exp;
  assign load_slots = SlotsWidth'(LoadFixedSlots) + SlotsWidth'(ctl_o.conv_latency) + settle_slots;
  assign load_bound = phase != PhLoad || slots <= load_slots;

  // BACKOFF lasts at most (2^WIDTH - 1) * UNIT slots after its first, and a slave's
  // only one. The UNIT-sized steps are counted here as the slots go by.
  logic [7:0] steps_q;
  logic [7:0] steps;
  logic [7:0] step_slot_q;
  logic [7:0] step_slot;
  logic [SlotsWidth-1:0] backoff_slots;
  logic backoff_bound;

  always_comb begin
    steps = steps_q;
    step_slot = step_slot_q;
    if (entered) begin
      steps = '0;
      step_slot = '0;
    end else if (slot_o.slot_start) begin
      if (step_slot_q + 1'b1 >= cfg_i.backoff_unit) begin
        steps = &steps_q ? steps_q : steps_q + 1'b1;
        step_slot = '0;
      end else begin
        step_slot = step_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_q <= '0;
      step_slot_q <= '0;
    end else begin
      steps_q <= steps;
      step_slot_q <= step_slot;
    end
  end

  assign backoff_slots = SlotsWidth'((8'd1 << cfg_i.backoff_width) - 8'd1)
      * SlotsWidth'(cfg_i.backoff_unit);
  assign backoff_bound = phase != PhBackoff || (ctl_o.role ? slots == '0 : slots <= backoff_slots);

  // HOLD waits PEER_TIMEOUT * 1024 slots for its first loud block, and is left at the
  // slot start that reaches them. Once the first loud block has come in slot n + 1,
  // CONVERGE begins at slot n + 2 of the PEER_BLOCKS-th, 64 * (PEER_BLOCKS - 1) slots
  // later at most, unless a quiet block ends the attempt first.
  logic loud_q;
  logic loud;
  logic [SlotsWidth-1:0] loud_slots_q;
  logic [SlotsWidth-1:0] loud_slots;
  logic [SlotsWidth-1:0] peer_blocks;
  logic [SlotsWidth-1:0] peer_wait_slots;
  logic hold_bound;
  logic hold_peer_bound;

  assign loud = phase == PhHold && !entered
      && (loud_q || (counted && energy_i.value > EnergyWidth'(cfg_i.resid_thr)));

  always_comb begin
    if (!loud_q) begin
      loud_slots = '0;
    end else if (slot_o.slot_start && loud_slots_q != SlotsMax) begin
      loud_slots = loud_slots_q + 1'b1;
    end else begin
      loud_slots = loud_slots_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loud_q <= 1'b0;
      loud_slots_q <= '0;
    end else begin
      loud_q <= loud;
      loud_slots_q <= loud_slots;
    end
  end

  assign peer_blocks = cfg_i.peer_blocks == '0 ? SlotsWidth'(1) : SlotsWidth'(cfg_i.peer_blocks);
  assign peer_wait_slots = timeout_slots({4'b0000, cfg_i.peer_timeout});
  assign hold_bound = phase != PhHold || loud || slots < peer_wait_slots;
  assign hold_peer_bound = phase != PhHold || !loud
      || loud_slots <= (peer_blocks - 1'b1) * SlotsWidth'(EnergyBlockPairs);

`ifdef FORMAL
  // the phase bounds are proved for any settings, held from reset on
  logic initial_q = 1'b1;
  hek_cfg_t held_cfg_q;

  always_ff @(posedge clk_i) begin
    initial_q  <= 1'b0;
    held_cfg_q <= cfg_i;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
`ifdef HEK_FORMAL_PHASES
    if (!initial_q) begin
      assume (cfg_i == held_cfg_q);
    end
`ifndef HEK_FORMAL_BACKOFF
    if (!initial_q && rst_ni) begin
      assume (once_per_slot);
      assume (spacing_kept);
    end
`endif
`endif
  end

  // The transmit task proves this group. The phase and BACKOFF tasks close without
  // it, so they leave it out rather than prove it again.
`ifndef HEK_FORMAL_PHASES
  // PCS requests and DAC symbols
  f_req_in_pcs_phase :
  assert property (@(posedge clk_i) !rst_ni || !pcs_tx_req_o || pcs_phase_q);
  f_req_answered :
  assert property (@(posedge clk_i) !rst_ni || !req_q || (dac_strobe_o && dac_symbol_o == taken_q));
  f_strobe_pulse :
  assert property (@(posedge clk_i) !rst_ni || !(strobe_q && dac_strobe_o));
  f_no_request_after_req :
  assert property (@(posedge clk_i) !rst_ni || !(req_q && pcs_tx_req_o));
  f_pcs_symbol_needs_req :
  assert property (@(posedge clk_i) !rst_ni || !dac_strobe_o || !pcs_phase_q || req_q);
  f_pn_only_in_startup :
  assert property (@(posedge clk_i)
      !rst_ni || !dac_strobe_o || pcs_phase_q || pn_phase_q || silent);
  f_pn_is_pam3 :
  assert property (@(posedge clk_i) !rst_ni || !dac_strobe_o || !pn_phase_q || pn_level);
  f_slot_start :
  assert property (@(posedge clk_i) !rst_ni || slot_o.slot_start == slot_end_q);
  f_slot_cycle :
  assert property (@(posedge clk_i) !rst_ni || slot_o.slot_cycle == next_cycle);
  f_attempt_in_probe :
  assert property (@(posedge clk_i) !rst_ni || !ctl_o.attempt_start || phase == PhProbe);
  f_idle_before_slots :
  assert property (@(posedge clk_i)
      !rst_ni || seen_q || phase inside {PhIdle, PhQuiet, PhFail}
      || (slot_o.slot_start && phase inside {PhBackoff, PhProbe}));
  f_slot_steps :
  assert property (@(posedge clk_i) !rst_ni || $past(!rst_ni) || slot_steps);
  f_ctl_steady :
  assert property (@(posedge clk_i) !rst_ni || $past(!rst_ni) || ctl_steady);
  f_end_after_cycle0 :
  assert property (@(posedge clk_i) !rst_ni || slot_o.slot_cycle != '0 || !slot_o.phase);
  f_latency_in_quiet :
  assert property (@(posedge clk_i) !rst_ni || $past(!rst_ni) || latency_steady);
  f_probe_last_slot :
  assert property (@(posedge clk_i) !rst_ni || probe_in_time);
  f_correlate_last_slot :
  assert property (@(posedge clk_i) !rst_ni || correlate_in_time);
`endif

`ifdef HEK_FORMAL_PHASES
`ifdef HEK_FORMAL_BACKOFF
  // BACKOFF, with the slots counted in UNIT-sized steps
  f_backoff_steps :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhBackoff || (!spacing_pending_q && timer_q == {steps, 2'b00, step_slot}
      && CountWidth'(backoff_mask) >= count_q && (!ctl_o.role || count_q == '0)
      && (cfg_i.backoff_unit == '0 || step_slot < cfg_i.backoff_unit)
      && (cfg_i.backoff_unit != '0 || slots == '0)
      && (CountWidth'(steps) < count_q || (CountWidth'(steps) == count_q && step_slot == '0))
      && slots == SlotsWidth'(steps) * SlotsWidth'(cfg_i.backoff_unit) + SlotsWidth'(step_slot)));
  f_backoff_bound :
  assert property (@(posedge clk_i) !rst_ni || backoff_bound);
`else
  // helpers that tie the bounds to the slot index and the phase timer
  f_probe_index :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhProbe || SlotsWidth'(ctl_o.slot_index) == slots);
  f_correlate_index :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhCorrelate || SlotsWidth'(ctl_o.slot_index) == slots + SlotsWidth'(LeadInSlots));
  f_quiet_timer :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhQuiet || ctl_o.role || quiet_fresh_q || SlotsWidth'(timer_q) == slots
      || SlotsWidth'(timer_q) + 1'b1 == slots);
  f_quiet_fresh :
  assert property (@(posedge clk_i) !rst_ni || phase != PhQuiet || !quiet_fresh_q || slots == '0);
  // a wait of the MSE gate can take CONVERGE past the point where the timer saturates
  f_converge_timer :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhConverge || SlotsWidth'(timer_q) == slots
      || (&timer_q && slots > SlotsWidth'(timer_q)));

  f_probe_bound :
  assert property (@(posedge clk_i) !rst_ni || probe_bound);
  f_correlate_bound :
  assert property (@(posedge clk_i) !rst_ni || correlate_bound);
  f_quiet_bound :
  assert property (@(posedge clk_i) !rst_ni || quiet_bound);
  f_converge_bound :
  assert property (@(posedge clk_i) !rst_ni || converge_bound);
  f_gate_wait_in_converge :
  assert property (@(posedge clk_i) !rst_ni || !gate_wait_q || phase == PhConverge);
  f_gate_wait_bound :
  assert property (@(posedge clk_i) !rst_ni || gate_wait_bound);

  // LOAD and HOLD, which wait on block results
  f_energy_pending :
  assert property (@(posedge clk_i)
      !rst_ni || !(phase inside {PhLoad, PhHold}) || (restart_slot_q == in_restart
      && energy_pending_q == (pending_q && !slot_o.slot_start && !entered)
      && (!pending || since == '0)));
  f_restart_slot :
  assert property (@(posedge clk_i)
      !rst_ni || (phase != PhHold || in_restart == (slots == '0)) && (phase != PhLoad
      || in_restart == (measuring_q && slots == check_slots + settle_slots)));
  f_load_check :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhLoad || settling_q || measuring_q
      || (SlotsWidth'(ctl_o.slot_index) == slots + SlotsWidth'(LeadInSlots + PnPeriod)
      && slots < check_slots));
  f_load_settle :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhLoad || !settling_q || (!measuring_q
      && slots == check_slots + SlotsWidth'(timer_q) && SlotsWidth'(timer_q) < settle_slots));
  f_load_measure :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhLoad || !measuring_q || (count_q < CountWidth'(ResidBlocks)
      && slots >= check_slots + settle_slots
      && slots - check_slots - settle_slots <= ((SlotsWidth'(count_q) + SlotsWidth'(pending))
      << EnergyShift) + SlotsWidth'(since)));
  f_hold_timer :
  assert property (@(posedge clk_i) !rst_ni || phase != PhHold || SlotsWidth'(timer_q) == slots);
  f_hold_count :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhHold || entered || (SlotsWidth'(count_q) < peer_blocks
      && loud_q == (count_q != '0 || (energy_pending_q && energy_over_q))));
  f_hold_loud_start :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhHold || !loud || (loud_slots <= slots
      && slots - loud_slots < peer_wait_slots));
  f_hold_loud_blocks :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhHold || !loud || (SlotsWidth'(count_q) + SlotsWidth'(pending) != '0
      && loud_slots + SlotsWidth'(EnergyBlockPairs) <= ((SlotsWidth'(count_q)
      + SlotsWidth'(pending)) << EnergyShift) + SlotsWidth'(since)));

  f_load_bound :
  assert property (@(posedge clk_i) !rst_ni || load_bound);
  f_hold_bound :
  assert property (@(posedge clk_i) !rst_ni || hold_bound);
  f_hold_peer_bound :
  assert property (@(posedge clk_i) !rst_ni || hold_peer_bound);
`endif
`endif
`else
  p_req_in_pcs_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pcs_tx_req_o |-> $past(pcs_phase));
  p_req_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pcs_tx_req_o |=> dac_strobe_o && dac_symbol_o == $past(
      pcs_symbol
  ));
  p_no_request_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pcs_tx_req_o |=> !pcs_tx_req_o);
  p_strobe_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_strobe_o |=> !dac_strobe_o);
  p_pcs_symbol_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_strobe_o && $past(
      pcs_phase
  ) |-> $past(
      pcs_tx_req_o
  ));
  p_pn_only_in_startup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_strobe_o && !$past(
      pcs_phase
  ) && !$past(
      pn_phase
  ) |-> silent);
  p_pn_is_pam3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_strobe_o && $past(
      pn_phase
  ) |-> pn_level);
  p_slot_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_o.slot_start == slot_end_q);
  p_slot_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_o.slot_cycle == next_cycle);
  p_attempt_in_probe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_o.attempt_start |-> phase == PhProbe);
  p_idle_before_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seen_q |-> phase inside {PhIdle, PhQuiet, PhFail}
      || (slot_o.slot_start && phase inside {PhBackoff, PhProbe}));
  p_slot_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> slot_steps);
  p_ctl_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> ctl_steady);
  p_end_after_cycle0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_o.slot_cycle == '0 |-> !slot_o.phase);
  p_latency_in_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> latency_steady);
  p_probe_last_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_in_time);
  p_correlate_last_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) correlate_in_time);

  p_probe_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_bound);
  p_correlate_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) correlate_bound);
  p_quiet_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> quiet_bound);
  p_converge_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> converge_bound);
  p_gate_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_wait_bound);
  p_load_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> load_bound);
  p_backoff_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> backoff_bound);
  p_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> hold_bound);
  p_hold_peer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> hold_peer_bound);

  // what the LOAD and HOLD proofs assume of the front end's block results
  p_energy_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) once_per_slot);
  p_energy_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spacing_kept);
`endif

endmodule

bind hek_probe hek_probe_props u_probe_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .adc_strobe_i     (adc_strobe_i),
    .cfg_i            (cfg_i),
    .energy_i         (energy_i),
    .pcs_tx_symbol_i  (pcs_tx_symbol_i),
    .slot_o           (slot_o),
    .ctl_o            (ctl_o),
    .dac_strobe_o     (dac_strobe_o),
    .dac_symbol_o     (dac_symbol_o),
    .pcs_tx_req_o     (pcs_tx_req_o),
    .timer_q          (timer_q),
    .quiet_fresh_q    (quiet_fresh_q),
    .enter_quiet      (enter_quiet),
    .count_q          (count_q),
    .settling_q       (settling_q),
    .measuring_q      (measuring_q),
    .restart_slot_q   (restart_slot_q),
    .energy_pending_q (energy_pending_q),
    .energy_over_q    (energy_over_q),
    .backoff_mask     (backoff_mask),
    .spacing_pending_q(spacing_pending_q),
    .gate_wait_q      (gate_wait_q)
);
