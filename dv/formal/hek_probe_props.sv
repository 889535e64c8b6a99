// Transmit path and phase bound properties of hek_probe
module hek_probe_props
  import hek_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               adc_strobe_i,
    input hek_cfg_t           cfg_i,
    input hek_energy_t        energy_i,
    input logic        [ 1:0] pcs_tx_symbol_i,
    input hek_slot_t          slot_o,
    input hek_ctl_t           ctl_o,
    input logic               dac_strobe_o,
    input logic        [ 1:0] dac_symbol_o,
    input logic               pcs_tx_req_o,
    input logic        [17:0] timer_q,
    input logic               quiet_fresh_q,
    input logic               enter_quiet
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

  // phase bounds in slots: a timeout of T leaves after at most T * 1024 slots
  function automatic logic [SlotsWidth-1:0] timeout_slots(logic [7:0] count);
    return count == '0 ? SlotsWidth'(1) : {2'b00, count, 10'b0};
  endfunction

  logic probe_bound;
  logic correlate_bound;
  logic quiet_bound;
  logic converge_bound;
  logic hold_bound;
  logic backoff_bound;
  logic [SlotsWidth-1:0] backoff_slots;
  logic loud_q;

  assign probe_bound = phase != PhProbe || slots < SlotsWidth'(LeadInSlots);
  assign correlate_bound = phase != PhCorrelate || slots < SlotsWidth'(PnPeriod);
  // a slave restarts its QUIET timer on loud blocks, so only a master's QUIET is bounded
  assign quiet_bound = phase != PhQuiet || ctl_o.role || slots <= timeout_slots(
      cfg_i.quiet_timeout
  );
  assign converge_bound = phase != PhConverge || slots <= timeout_slots(cfg_i.conv_timeout);

  // BACKOFF lasts at most (2^WIDTH - 1) * UNIT slots after its first. This one is
  // checked in simulation only, because its proof needs a product of two settings.
  assign backoff_slots = SlotsWidth'((8'd1 << cfg_i.backoff_width) - 8'd1) * SlotsWidth'(cfg_i.backoff_unit);
  assign backoff_bound = phase != PhBackoff || slots <= backoff_slots;

  // HOLD waits PEER_TIMEOUT * 1024 slots for its first loud block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loud_q <= 1'b0;
    end else if (entered) begin
      loud_q <= 1'b0;
    end else if (energy_i.valid && energy_i.value > EnergyWidth'(cfg_i.resid_thr)) begin
      loud_q <= 1'b1;
    end
  end

  assign hold_bound = phase != PhHold || loud_q || slots <= timeout_slots(
      {4'b0000, cfg_i.peer_timeout}
  );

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
`endif
  end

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

`ifdef HEK_FORMAL_PHASES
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
  f_converge_timer :
  assert property (@(posedge clk_i)
      !rst_ni || phase != PhConverge || SlotsWidth'(timer_q) == slots);

  f_probe_bound :
  assert property (@(posedge clk_i) !rst_ni || probe_bound);
  f_correlate_bound :
  assert property (@(posedge clk_i) !rst_ni || correlate_bound);
  f_quiet_bound :
  assert property (@(posedge clk_i) !rst_ni || quiet_bound);
  f_converge_bound :
  assert property (@(posedge clk_i) !rst_ni || converge_bound);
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
  p_backoff_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> backoff_bound);
  p_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> hold_bound);
`endif

endmodule

bind hek_probe hek_probe_props u_probe_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .adc_strobe_i   (adc_strobe_i),
    .cfg_i          (cfg_i),
    .energy_i       (energy_i),
    .pcs_tx_symbol_i(pcs_tx_symbol_i),
    .slot_o         (slot_o),
    .ctl_o          (ctl_o),
    .dac_strobe_o   (dac_strobe_o),
    .dac_symbol_o   (dac_symbol_o),
    .pcs_tx_req_o   (pcs_tx_req_o),
    .timer_q        (timer_q),
    .quiet_fresh_q  (quiet_fresh_q),
    .enter_quiet    (enter_quiet)
);
