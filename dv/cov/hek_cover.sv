// Cover points of the test plan, bound into hek_top
module hek_cover
  import hek_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             adc_strobe_i,
    input logic              [AdcWidth-1:0] adc_data_i,
    input logic                             psel_i,
    input logic                             penable_i,
    input logic                             pwrite_i,
    input logic              [         7:0] paddr_i,
    input logic              [        31:0] pwdata_i,
    input logic                             pready_o,
    input logic                             pslverr_o,
    input logic                             pi_step_o,
    input logic                             pcs_rx_valid_o,
    input hek_cfg_t                         cfg,
    input hek_cmd_t                         cmd,
    input hek_slot_t                        slot,
    input hek_ctl_t                         ctl,
    input hek_eq_status_t                   eq_status,
    input hek_train_status_t                train_status,
    input hek_irq_t                         probe_events,
    input hek_ec_status_t                   ec_status,
    input hek_coef_req_t                    coef_req,
    input hek_coef_rsp_t                    ec_coef,
    input hek_coef_rsp_t                    ffe_coef,
    input hek_coef_rsp_t                    dfe_coef
);

  localparam logic [7:0] LastFourTaps = 8'(NumEcTaps - 4);
  localparam int unsigned CountWidth = 20;
  localparam logic [9:0] PeerBlocksFull = CfgReset.peer_blocks;
  localparam logic [CountWidth-1:0] HoldFullSlots = CountWidth'(
      EnergyBlockPairs * (int'(PeerBlocksFull) - 1)
  );

  hek_phase_e phase;
  hek_phase_e last_phase_q;
  logic changed;
  logic slot_end;
  logic clip;
  logic rst_seen_q;
  logic reset_ended;
  logic apb_write;
  logic [7:0] address;
  hek_bank_e bank_q;
  logic failure;
  logic [CountWidth-1:0] phase_slots_q;
  logic full_count_q;
  logic [CountWidth-1:0] timeout_slots;
  logic past_due;
  logic converge_symbol;
  logic past_hold;
  logic good_symbol;
  logic [CountWidth-1:0] symbol_age_q;
  logic [CountWidth-1:0] good_run_q;
  logic [CountWidth-1:0] gate_count;
  logic data_entry;
  logic data_entry_q;
  logic [CountWidth-1:0] entry_run_q;

  assign phase = ctl.phase;
  assign slot_end = adc_strobe_i && slot.phase;
  assign clip = adc_strobe_i && (adc_data_i == 12'h800 || adc_data_i == 12'h7FF);
  assign address = {paddr_i[7:2], 2'b00};
  assign apb_write = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_phase_q <= PhIdle;
      bank_q <= BankEc;
    end else begin
      last_phase_q <= phase;
      if (coef_req.start) begin
        bank_q <= coef_req.bank;
      end
    end
  end

  // the first cycle after reset, tracked outside the reset so that it can be seen
  always_ff @(posedge clk_i) begin
    rst_seen_q <= rst_ni;
  end
  assign reset_ended = rst_ni && !rst_seen_q;

  assign changed = phase != last_phase_q;

  // A failure as it happens. Failed attempts and strobe loss enter BACKOFF or FAIL,
  // and link loss or a spacing violation in DATA leaves for IDLE with LINK_DOWN, which
  // a STOP in DATA does not set.
  assign failure = changed && (phase inside {PhBackoff, PhFail}
      || (last_phase_q == PhData && phase == PhIdle && probe_events.link_down));

  // slot starts since the phase began, and whether HOLD has waited for the full count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_slots_q <= '0;
      full_count_q  <= 1'b0;
    end else if (changed) begin
      phase_slots_q <= '0;
      full_count_q  <= cfg.peer_blocks == PeerBlocksFull;
    end else begin
      if (slot.slot_start && phase_slots_q != '1) begin
        phase_slots_q <= phase_slots_q + 1'b1;
      end
      if (cfg.peer_blocks != PeerBlocksFull) begin
        full_count_q <= 1'b0;
      end
    end
  end

  // CONVERGE two slots past its timeout, which only a wait of the MSE gate allows
  assign timeout_slots = CountWidth'({cfg.conv_timeout, 10'd0});
  assign past_due = phase == PhConverge && !changed && phase_slots_q >= timeout_slots + 2;

  // Good CONVERGE symbols in a row, counted from the equalizer status of each symbol.
  // The hold from m_c is checked here as well, so the count does not depend on whether
  // the status already includes it.
  assign converge_symbol = eq_status.valid && !eq_status.data;
  assign past_hold = symbol_age_q >= (ctl.role ? CountWidth'(EqHoldSymbols) :
      CountWidth'(MasterHoldSymbols));
  assign good_symbol = converge_symbol && eq_status.good && past_hold;
  assign gate_count = CountWidth'(1) << cfg.hold_exp;
  assign data_entry = changed && last_phase_q == PhConverge && phase == PhData;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_age_q <= '0;
      good_run_q   <= '0;
      data_entry_q <= 1'b0;
      entry_run_q  <= '0;
    end else begin
      if (changed && phase == PhConverge) begin
        symbol_age_q <= '0;
        good_run_q   <= '0;
      end else if (converge_symbol) begin
        if (symbol_age_q != '1) begin
          symbol_age_q <= symbol_age_q + 1'b1;
        end
        if (!good_symbol) begin
          good_run_q <= '0;
        end else if (good_run_q != '1) begin
          good_run_q <= good_run_q + 1'b1;
        end
      end
      data_entry_q <= data_entry;
      if (data_entry) begin
        entry_run_q <= good_run_q;
      end
    end
  end

  // phase arcs
  `define HEK_ARC(name, from, to) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
        changed && last_phase_q == from && phase == to);

  `HEK_ARC(c_idle_to_quiet, PhIdle, PhQuiet)
  `HEK_ARC(c_quiet_to_probe, PhQuiet, PhProbe)
  `HEK_ARC(c_probe_to_correlate, PhProbe, PhCorrelate)
  `HEK_ARC(c_correlate_to_load, PhCorrelate, PhLoad)
  `HEK_ARC(c_load_to_converge, PhLoad, PhConverge)
  `HEK_ARC(c_load_to_hold, PhLoad, PhHold)
  `HEK_ARC(c_hold_to_converge, PhHold, PhConverge)
  `HEK_ARC(c_converge_to_data, PhConverge, PhData)
  `HEK_ARC(c_data_to_idle, PhData, PhIdle)
  `HEK_ARC(c_data_to_quiet, PhData, PhQuiet)
  `HEK_ARC(c_backoff_to_quiet, PhBackoff, PhQuiet)
  `HEK_ARC(c_fail_to_quiet, PhFail, PhQuiet)
  `HEK_ARC(c_fail_to_idle, PhFail, PhIdle)
  `undef HEK_ARC

  // every failure cause as it is latched, and a spacing violation and strobe loss in
  // each checked phase. Written out one per line, because a generate loop would merge
  // the counts of its iterations.
  `define HEK_CAUSE(name, code) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
        failure && train_status.cause == code);
  `define HEK_GLITCH(name, code) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
        probe_events.strobe_err && phase == code);
  `define HEK_LOSS(name, code) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
        changed && phase == PhFail && train_status.cause == CauseStrobeLoss \
        && last_phase_q == code);

  `HEK_CAUSE(c_cause_busy, CauseBusy)
  `HEK_CAUSE(c_cause_residual, CauseResidual)
  `HEK_CAUSE(c_cause_clip, CauseClip)
  `HEK_CAUSE(c_cause_timeout, CauseTimeout)
  `HEK_CAUSE(c_cause_strobe_loss, CauseStrobeLoss)
  `HEK_CAUSE(c_cause_spacing, CauseSpacing)
  `HEK_CAUSE(c_cause_link_loss, CauseLinkLoss)

  `HEK_GLITCH(c_spacing_quiet, PhQuiet)
  `HEK_GLITCH(c_spacing_probe, PhProbe)
  `HEK_GLITCH(c_spacing_correlate, PhCorrelate)
  `HEK_GLITCH(c_spacing_load, PhLoad)
  `HEK_GLITCH(c_spacing_hold, PhHold)
  `HEK_GLITCH(c_spacing_converge, PhConverge)
  `HEK_GLITCH(c_spacing_data, PhData)
  `HEK_GLITCH(c_spacing_backoff, PhBackoff)

  `HEK_LOSS(c_loss_quiet, PhQuiet)
  `HEK_LOSS(c_loss_probe, PhProbe)
  `HEK_LOSS(c_loss_correlate, PhCorrelate)
  `HEK_LOSS(c_loss_load, PhLoad)
  `HEK_LOSS(c_loss_hold, PhHold)
  `HEK_LOSS(c_loss_converge, PhConverge)
  `HEK_LOSS(c_loss_data, PhData)
  `HEK_LOSS(c_loss_backoff, PhBackoff)
  `undef HEK_CAUSE
  `undef HEK_GLITCH
  `undef HEK_LOSS

  // slot lengths of 9, 10 and 11 cycles
  c_slot_9 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_end && slot.slot_cycle == 4'd8);
  c_slot_10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_end && slot.slot_cycle == 4'd9);
  c_slot_11 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_end && slot.slot_cycle == 4'd10);

  // attempts, retries and commands
  c_retries_exhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      changed && phase == PhFail && probe_events.attempt_failed);
  c_start_and_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && address == RegTrain && pwdata_i[1:0] == 2'b11);
  c_command_replaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd.start || cmd.stop) ##1 (!(cmd.start || cmd.stop) && !slot_end) [* 0: 9]
      ##1 (cmd.start || cmd.stop));
  c_seed_on_advance :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd.seed_load && slot_end);
  c_link_up_slave :
  cover property (@(posedge clk_i) disable iff (!rst_ni) probe_events.link_up && ctl.role);
  c_link_up_master :
  cover property (@(posedge clk_i) disable iff (!rst_ni) probe_events.link_up && !ctl.role);
  c_pcs_code :
  cover property (@(posedge clk_i) disable iff (!rst_ni) probe_events.tx_code);

  // HOLD ends on the full count of loud blocks, which takes at least 547 blocks after
  // the first one
  c_hold_full_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      changed && last_phase_q == PhHold && phase == PhConverge && full_count_q
      && phase_slots_q >= HoldFullSlots);

  // MSE gate. Symbol m0 + 3 still in CONVERGE means that the wait did not end at m0.
  // DATA begins at slot m + 3, when the count holds no symbol after m + 2, so a run of
  // 2^HOLD_EXP + 258 at entry puts at least 256 symbols, and so one window end, between
  // m0 and the symbol m that passed the gate.
  c_gate_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      good_symbol && good_run_q == gate_count + 2);
  c_gate_passed_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      data_entry_q && !train_status.gate_expired
      && entry_run_q >= gate_count + CountWidth'(ActivityWindow + 2));
  c_gate_expired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_entry_q && train_status.gate_expired);
  c_gate_holds_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(past_due));

  // echo canceller load and TDR
  c_load_latency_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ec_status.loaded && ctl.conv_latency == 3'd0);
  c_load_latency_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ec_status.loaded && ctl.conv_latency == 3'd7);
  c_tdr_last_four_taps :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      ec_status.tdr_done
  ) ##1 ec_status.tdr_lag >= LastFourTaps && ec_status.tdr_lag != 8'hFF);
  c_clip_in_probe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clip && phase inside {PhProbe, PhCorrelate});

  // timing steps
  c_step_in_lms :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pi_step_o && phase inside {PhConverge, PhData});
  c_manual_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd.step);

  // coefficient readback of each bank, in training and in DATA
  c_readback_ec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ec_coef.valid && bank_q == BankEc);
  c_readback_ffe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ffe_coef.valid && bank_q == BankFfe);
  c_readback_dfe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dfe_coef.valid && bank_q == BankDfe);
  c_readback_in_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) coef_req.start && phase == PhData);

  // APB
  c_access_after_reset :
  cover property (@(posedge clk_i) reset_ended && psel_i);
  c_error_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pslverr_o);
  c_decision_in_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pcs_rx_valid_o && phase == PhData);

endmodule
