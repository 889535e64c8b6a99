// Decision feedback equalizer, PAM3 slicer and MSE estimator.
// The 48 taps sit in six rotating banks of eight words, one ternary adder each.
// After every symbol an 8-cycle pass sums b[i]*d[m+1-i] for the next symbol,
// tap 1 included, and writes the sign-error LMS step at each bank tail, so the
// symbol loop holds one subtraction and the slicer. The decision history rotates
// beside the banks, and the same rotation serves coefficient readback.
module hek_dfe
  import hek_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // every unit takes the whole slot, control and configuration structs and reads its own
    // fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  hek_slot_t                         slot_i,
    input  hek_ctl_t                          ctl_i,
    input  hek_cfg_t                          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hek_ffe_out_t                      ffe_i,
    input  logic           [GearAgeWidth-1:0] ffe_age_i,
    input  hek_coef_req_t                     coef_req_i,
    output hek_slicer_t                       slicer_o,
    output hek_eq_status_t                    eq_status_o,
    output logic           [    MseWidth-1:0] mse_o,
    output logic                              pcs_rx_valid_o,
    output logic           [             1:0] pcs_rx_symbol_o,
    output hek_coef_rsp_t                     coef_rsp_o
);

  `include "hek_assert.svh"

  localparam int NumBanks = int'(NumDfeTaps / BankDepth);
  localparam int unsigned WordIndexWidth = $clog2(BankDepth);
  localparam int unsigned BankIndexWidth = $clog2(NumBanks);
  localparam int unsigned TapIndexWidth = WordIndexWidth + BankIndexWidth;
  localparam int LastWord = int'(BankDepth) - 1;
  localparam int LastBank = NumBanks - 1;
  // the LMS operand of word w is the history entry two places behind its sum operand
  localparam int UpdateLead = 2;
  // the pass after symbol m, when the FFE counts m + 1 - m_c, applies err[m-1]
  localparam int unsigned UpdateAgeLag = 2;
  localparam int unsigned WrapWord = BankDepth - unsigned'(UpdateLead);

  localparam int unsigned SumWidth = 22;
  localparam int signed SumBound = NumDfeTaps * (2 ** (DfeWordWidth - 1));
  localparam int unsigned QuotientShift = 4;
  localparam int unsigned StepWidth = 9;
  localparam logic [StepWidth-1:0] StepMax = 9'd256;

  localparam int unsigned ErrorWidth = 11;
  localparam int unsigned ErrorShift = 4;
  localparam int unsigned SquareWidth = 2 * ErrorWidth - 1;
  localparam int unsigned LeakShift = 6;
  localparam logic [MseWidth-1:0] MseStart = '1;

  localparam int unsigned WindowWidth = $clog2(ActivityWindow);
  localparam int unsigned IdleWait = 12;
  localparam int unsigned IdleWidth = $clog2(IdleWait + 1);
  localparam int unsigned DecisionLead = 2;
  localparam int unsigned LeadMax = 3;
  localparam int unsigned LeadWidth = 3;

  typedef logic signed [DfeWordWidth-1:0] dfe_word_t;
  typedef logic signed [DfeWordWidth:0] dfe_wide_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [SlicerWidth-1:0] slicer_word_t;
  typedef logic signed [ErrorWidth-1:0] error_t;

  localparam dfe_word_t WordMax = dfe_word_t'(2 ** (DfeWordWidth - 1) - 1);
  localparam dfe_word_t WordMin = dfe_word_t'(-(2 ** (DfeWordWidth - 1)));
  localparam slicer_word_t SlicerMax = slicer_word_t'(2 ** (SlicerWidth - 1) - 1);
  localparam slicer_word_t SlicerMin = slicer_word_t'(-(2 ** (SlicerWidth - 1)));
  localparam error_t ErrorMax = error_t'(2 ** (ErrorWidth - 1) - 1);
  localparam error_t ErrorMin = error_t'(-(2 ** (ErrorWidth - 1)));

  function automatic hek_sym_t slice(slicer_word_t q);
    if (q > slicer_word_t'(SlicerThreshold)) begin
      return 2'sd1;
    end
    if (q < -slicer_word_t'(SlicerThreshold)) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  // err = q - A*d cannot overflow, because d = +1 needs q > A/2 and d = -1 needs q < -A/2
  function automatic slicer_word_t slicer_error(slicer_word_t q, hek_sym_t decision);
    if (decision == 2'sd1) begin
      return q - slicer_word_t'(SlicerLevel);
    end
    if (decision == -2'sd1) begin
      return q + slicer_word_t'(SlicerLevel);
    end
    return q;
  endfunction

  function automatic hek_sym_t sym_sign(slicer_word_t value);
    if (value > 0) begin
      return 2'sd1;
    end
    if (value < 0) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  function automatic hek_sym_t sym_mul(hek_sym_t a, hek_sym_t b);
    if (a == 2'sd0 || b == 2'sd0) begin
      return 2'sd0;
    end
    return (a == b) ? 2'sd1 : -2'sd1;
  endfunction

  // pass sequencer
  logic pass_active_q;
  logic pass_update_q;
  logic pass_clear_q;
  logic pass_zero_q;
  logic pass_pending_q;
  logic [WordIndexWidth-1:0] pass_count_q;
  logic pass_first_q;
  logic pass_first;
  logic pass_last;
  logic pass_free;
  logic start_update;
  logic start_read;
  logic read_wanted;
  logic eq_running;
  logic data_phase;
  logic [IdleWidth-1:0] idle_q;

  // storage
  dfe_word_t bank_q[NumBanks][BankDepth];
  hek_sym_t history_q[NumBanks][BankDepth];
  hek_sym_t history_extra_q[UpdateLead];
  dfe_word_t head[NumBanks];
  dfe_word_t tail[NumBanks];
  hek_sym_t sum_symbol[NumBanks];
  hek_sym_t update_symbol[NumBanks];
  hek_sym_t history_tail[NumBanks];
  logic history_insert;
  logic history_rotate;

  // sum and slicer
  sum_t sum_q;
  sum_t sum_d;
  slicer_word_t q_q;
  slicer_word_t q_new;
  slicer_word_t error_cur;
  hek_sym_t decision_cur;
  hek_sym_t decision_q;
  logic slicer_valid_q;
  logic data_q;
  hek_sym_t error_sign_q;

  // LMS
  logic [3:0] step_shift_q;
  logic [StepWidth-1:0] step;
  logic lms_hold;
  logic [GearAgeWidth-1:0] gear_age;
  dfe_wide_t step_wide;

  // MSE and activity
  logic [MseWidth-1:0] mse_q;
  logic [MseWidth-1:0] mse_next;
  error_t error_small;
  logic [SquareWidth-1:0] error_square;
  logic signed [MseWidth+1:0] mse_sum;
  logic [WindowWidth-1:0] act_count_q;
  logic [WindowWidth:0] act_count_sum;
  logic act_active_q;
  logic past_hold_q;
  logic window_end;
  logic window_end_q;
  logic status_valid_q;

  // PCS and readback
  logic [LeadWidth-2:0] slot_lead_q;
  logic [LeadWidth-1:0] slot_lead;
  logic [LeadWidth-1:0] slot_lead_d;
  logic decision_on_time;
  logic decision_now;
  logic decision_late;
  logic rx_pending_q;
  logic rx_valid_q;
  hek_sym_t rx_symbol_q;
  logic coef_pending_q;
  logic [TapIndexWidth-1:0] coef_index_q;
  logic coef_capture;
  dfe_word_t coef_word;

  // Pass sequencer

  // word 0 of a pass, kept as a flop of its own because it selects half the operands
  assign pass_first = pass_first_q;
  assign pass_last = pass_active_q && (pass_count_q == WordIndexWidth'(unsigned'(LastWord)));
  assign pass_free = !pass_active_q || pass_last;
  assign eq_running = (ctl_i.phase == PhConverge) || (ctl_i.phase == PhData);
  assign data_phase = ctl_i.phase == PhData;

  // A read rotation must never be running when a symbol arrives, so we start one only
  // outside CONVERGE and DATA and once the symbols of the last pairs have drained.
  assign read_wanted = coef_pending_q && !coef_capture && !eq_running &&
      (idle_q == IdleWidth'(IdleWait)) && !ffe_i.valid;
  assign start_update = !ctl_i.converge_start && pass_free && (ffe_i.valid || pass_pending_q);
  assign start_read = !ctl_i.converge_start && pass_free && !start_update && !pass_pending_q &&
      read_wanted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q  <= 1'b1;
      pass_update_q  <= 1'b0;
      pass_clear_q   <= 1'b1;
      pass_zero_q    <= 1'b0;
      pass_pending_q <= 1'b0;
      pass_count_q   <= '0;
      pass_first_q   <= 1'b1;
    end else if (ctl_i.converge_start) begin
      pass_active_q  <= 1'b1;
      pass_update_q  <= 1'b0;
      pass_clear_q   <= 1'b1;
      pass_zero_q    <= 1'b0;
      pass_pending_q <= 1'b0;
      pass_count_q   <= '0;
      pass_first_q   <= 1'b1;
    end else begin
      pass_pending_q <= (pass_pending_q || ffe_i.valid) && !start_update;
      if (start_update || start_read) begin
        pass_active_q <= 1'b1;
        pass_update_q <= start_update;
        pass_clear_q  <= 1'b0;
        // After the FFE restarts a slave's taps, the next pass writes zero taps and leaves
        // the sum at zero, while the decision history goes on.
        pass_zero_q   <= start_update && ffe_i.restart;
        pass_count_q  <= '0;
        pass_first_q  <= 1'b1;
      end else if (pass_active_q) begin
        pass_active_q <= !pass_last;
        pass_count_q  <= pass_count_q + 1'b1;
        pass_first_q  <= &pass_count_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= IdleWidth'(IdleWait);
    end else if (ffe_i.valid) begin
      idle_q <= '0;
    end else if (idle_q != IdleWidth'(IdleWait)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // Operand selection
  // Pass cycle 0 inserts the newest decision, which shifts every ring by one entry,
  // so that cycle reads its sum operand from the tail of the ring below.

  // the decision is registered beside q, which keeps the slicer's comparators out of
  // the paths into the feedback sum and the MSE
  assign decision_cur = decision_q;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      head[bank] = bank_q[bank][0];
    end
  end

  always_comb begin
    sum_symbol[0] = pass_first ? decision_cur : history_q[0][0];
    for (int bank = 1; bank < NumBanks; bank++) begin
      sum_symbol[bank] = pass_first ? history_q[bank-1][LastWord] : history_q[bank][0];
    end
  end

  always_comb begin
    for (int bank = 0; bank < LastBank; bank++) begin
      if (pass_first) begin
        update_symbol[bank] = history_q[bank][UpdateLead-1];
      end else if (pass_count_q < WordIndexWidth'(WrapWord)) begin
        update_symbol[bank] = history_q[bank][UpdateLead];
      end else begin
        update_symbol[bank] = history_q[bank+1][UpdateLead];
      end
    end
    if (pass_first) begin
      update_symbol[LastBank] = history_q[LastBank][UpdateLead-1];
    end else if (pass_count_q < WordIndexWidth'(WrapWord)) begin
      update_symbol[LastBank] = history_q[LastBank][UpdateLead];
    end else begin
      update_symbol[LastBank] = history_extra_q[pass_count_q[0]];
    end
  end

  // Decision history

  assign history_insert = pass_active_q && pass_update_q && pass_first;
  assign history_rotate = pass_active_q && (pass_clear_q || (pass_update_q && !pass_first));

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (pass_clear_q) begin
        history_tail[bank] = 2'sd0;
      end else if (history_insert) begin
        history_tail[bank] = sum_symbol[bank];
      end else begin
        history_tail[bank] = history_q[bank][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '{default: '{default: 2'sd0}};
      history_extra_q <= '{default: 2'sd0};
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (history_rotate) begin
          for (int word = 0; word < LastWord; word++) begin
            history_q[bank][word] <= history_q[bank][word+1];
          end
        end
        if (history_rotate || history_insert) begin
          history_q[bank][LastWord] <= history_tail[bank];
        end
      end
      if (pass_active_q && pass_clear_q) begin
        history_extra_q <= '{default: 2'sd0};
      end else if (history_insert) begin
        history_extra_q[0] <= history_q[LastBank][LastWord];
        history_extra_q[1] <= history_extra_q[0];
      end
    end
  end

  // LMS step
  // We take the symbol count from the FFE, which has finished the pass of symbol m when
  // z[m] arrives and so counts m + 1 - m_c. The pass after symbol m applies err[m-1].
  // A frozen pass, and one driven by an error of the hold at the start, uses the largest
  // shift, whose step is zero. That also covers the master's gear age, which wraps
  // early in its hold.

  logic [GearAgeWidth-1:0] gear_offset;

  assign gear_offset = gear_age_offset(ctl_i.role, ffe_i.reloaded);
  assign lms_hold = ffe_age_i <= gear_offset + GearAgeWidth'(EqHoldSymbols + 1);
  assign gear_age = ffe_age_i - (GearAgeWidth'(UpdateAgeLag) + gear_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_shift_q <= '1;
    end else if (start_update) begin
      step_shift_q <= cfg_i.dfe_freeze || lms_hold ? '1 : gear_shift(cfg_i.dfe_gears, gear_age);
    end
  end

  assign step = StepMax >> step_shift_q;
  assign step_wide = $signed(dfe_wide_t'(step));

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      dfe_wide_t updated;
      hek_sym_t  direction;
      direction = sym_mul(error_sign_q, update_symbol[bank]);
      updated   = dfe_wide_t'(head[bank]);
      if (direction == 2'sd1) begin
        updated = updated + step_wide;
      end else if (direction == -2'sd1) begin
        updated = updated - step_wide;
      end
      if (pass_clear_q || pass_zero_q) begin
        tail[bank] = '0;
      end else if (!pass_update_q) begin
        tail[bank] = head[bank];
      end else if (updated > dfe_wide_t'(WordMax)) begin
        tail[bank] = WordMax;
      end else if (updated < dfe_wide_t'(WordMin)) begin
        tail[bank] = WordMin;
      end else begin
        tail[bank] = dfe_word_t'(updated);
      end
    end
  end

  // Tap banks
  // The banks are data and have no reset. A clear pass zeroes them after reset and
  // at the first CONVERGE slot, so readback never returns an unset word.

  always_ff @(posedge clk_i) begin
    if (pass_active_q) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int word = 0; word < LastWord; word++) begin
          bank_q[bank][word] <= bank_q[bank][word+1];
        end
        bank_q[bank][LastWord] <= tail[bank];
      end
    end
  end

  // Feedback sum
  // Each negated head is taken as its complement, and the +1s are gathered into one
  // small operand. The terms are selected first and then summed in one expression, so
  // that synthesis builds a single adder tree rather than a chain of six adders.

  always_comb begin
    sum_t term[NumBanks];
    dfe_word_t inverted;
    logic [BankIndexWidth:0] negations;
    negations = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      term[bank] = '0;
      inverted   = ~head[bank];
      if (sum_symbol[bank] == 2'sd1) begin
        term[bank] = sum_t'(head[bank]);
      end else if (sum_symbol[bank] == -2'sd1) begin
        term[bank] = sum_t'(inverted);
        negations  = negations + 1'b1;
      end
    end
    sum_d = sum_q + term[0] + term[1] + term[2] + term[3] + term[4] + term[5] +
        $signed(SumWidth'(negations));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (ctl_i.converge_start) begin
      sum_q <= '0;
    end else if (start_update) begin
      // the slicer has taken the sum in this cycle, and the next pass starts from zero
      sum_q <= '0;
    end else if (pass_active_q && pass_update_q && !pass_zero_q) begin
      sum_q <= sum_d;
    end
  end

  // Slicer

  always_comb begin
    logic signed [SumWidth:0] full;
    full = ((SumWidth + 1)'(ffe_i.value) <<< QuotientShift) - (SumWidth + 1)'(sum_q);
    if (full > (SumWidth + 1)'(SlicerMax)) begin
      q_new = SlicerMax;
    end else if (full < (SumWidth + 1)'(SlicerMin)) begin
      q_new = SlicerMin;
    end else begin
      q_new = slicer_word_t'(full);
    end
  end

  assign error_cur = slicer_error(q_q, decision_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q          <= '0;
      decision_q   <= 2'sd0;
      data_q       <= 1'b0;
      error_sign_q <= 2'sd0;
    end else if (ffe_i.valid) begin
      q_q    <= q_new;
      decision_q <= slice(q_new);
      data_q <= ffe_i.data;
      // the first symbol after the start has no earlier error to learn from
      error_sign_q <= (ffe_age_i == GearAgeWidth'(1'b1)) ? 2'sd0 : sym_sign(error_cur);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slicer_valid_q <= 1'b0;
      status_valid_q <= 1'b0;
    end else begin
      slicer_valid_q <= ffe_i.valid;
      status_valid_q <= slicer_valid_q;
    end
  end

  assign slicer_o.valid = slicer_valid_q;
  assign slicer_o.data = data_q;
  assign slicer_o.q = q_q;
  assign slicer_o.d = decision_cur;
  assign slicer_o.err = error_cur;

  // Decisions to the PCS
  // d[m] belongs to slot m + 2. We count slot starts against symbols, and a symbol
  // that arrives while the count says slot m + 1 (a slot stretched by a missing strobe)
  // waits for the next slot start and takes the phase of that slot.

  always_comb begin
    slot_lead = {1'b0, slot_lead_q} + LeadWidth'(slot_i.slot_start);
    decision_on_time = slot_lead >= LeadWidth'(DecisionLead);
    decision_now = ffe_i.valid && ffe_i.data && decision_on_time;
    decision_late = rx_pending_q && slot_i.slot_start;
    slot_lead_d = slot_lead - LeadWidth'(ffe_i.valid);
    if (slot_lead_d > LeadWidth'(LeadMax)) begin
      slot_lead_d = LeadWidth'(LeadMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_lead_q  <= '0;
      rx_pending_q <= 1'b0;
    end else if (ctl_i.converge_start) begin
      slot_lead_q  <= '0;
      rx_pending_q <= 1'b0;
    end else begin
      slot_lead_q <= slot_lead_d[LeadWidth-2:0];
      if (ffe_i.valid) begin
        rx_pending_q <= ffe_i.data && !decision_on_time;
      end else if (slot_i.slot_start) begin
        rx_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q  <= 1'b0;
      rx_symbol_q <= 2'sd0;
    end else begin
      rx_valid_q <= (decision_now || decision_late) && data_phase;
      if (decision_now && data_phase) begin
        rx_symbol_q <= slice(q_new);
      end else if (decision_late && data_phase) begin
        rx_symbol_q <= decision_cur;
      end
    end
  end

  assign pcs_rx_valid_o  = rx_valid_q;
  assign pcs_rx_symbol_o = $unsigned(rx_symbol_q);

  // MSE
  // The leak is the arithmetic shift of the difference, as the specification writes it.
  // Synthesis builds a smaller adder from it than from the leak split at bit 6.

  always_comb begin
    logic signed [SlicerWidth-ErrorShift-1:0] shifted;
    shifted = (SlicerWidth - ErrorShift)'(error_cur >>> ErrorShift);
    if (shifted > (SlicerWidth - ErrorShift)'(ErrorMax)) begin
      error_small = ErrorMax;
    end else if (shifted < (SlicerWidth - ErrorShift)'(ErrorMin)) begin
      error_small = ErrorMin;
    end else begin
      error_small = error_t'(shifted);
    end
    error_square = $unsigned(SquareWidth'(error_small * error_small));
    mse_sum = $signed((MseWidth + 2)'(mse_q)) +
        ($signed((MseWidth + 2)'(error_square) - (MseWidth + 2)'(mse_q)) >>> LeakShift);
    mse_next = mse_sum[MseWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mse_q <= MseStart;
    end else if (ctl_i.converge_start) begin
      mse_q <= MseStart;
    end else if (slicer_valid_q) begin
      mse_q <= mse_next;
    end
  end

  assign mse_o = mse_q;

  // Activity windows

  // the FFE count wraps its low bits and saturates the rest, so windows go on for good
  assign window_end = ffe_age_i[WindowWidth-1:0] == '0;
  assign act_count_sum = (WindowWidth + 1)'(act_count_q) + (WindowWidth + 1)'(decision_cur != 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_count_q  <= '0;
      act_active_q <= 1'b0;
      window_end_q <= 1'b0;
    end else if (ctl_i.converge_start) begin
      act_count_q  <= '0;
      act_active_q <= 1'b0;
      window_end_q <= 1'b0;
    end else if (slicer_valid_q) begin
      window_end_q <= window_end;
      if (window_end) begin
        act_count_q  <= '0;
        act_active_q <= act_count_sum >= (WindowWidth + 1)'(cfg_i.act_min);
      end else begin
        act_count_q <= act_count_sum[WindowWidth-1:0];
      end
    end
  end

  // no good symbol inside the equalizer hold
  // As for window_end, the FFE counts m + 1 - m_c here, so the flag and mse_q are both
  // those of symbol m. The hold ends where the gears start plus EqHoldSymbols. The FFE
  // flags a reload from symbol m_c + 4095 on, which thus ends its hold at m_c + 5120.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_hold_q <= 1'b0;
    end else if (ctl_i.converge_start) begin
      past_hold_q <= 1'b0;
    end else if (slicer_valid_q) begin
      past_hold_q <= ffe_age_i > gear_offset + GearAgeWidth'(EqHoldSymbols);
    end
  end

  assign eq_status_o.valid = status_valid_q;
  assign eq_status_o.data = data_q;
  assign eq_status_o.good = (mse_q < MseWidth'(cfg_i.data_thr)) && act_active_q && past_hold_q;
  assign eq_status_o.loss = (mse_q > MseWidth'(cfg_i.loss_thr)) || (window_end_q && !act_active_q);
  assign eq_status_o.window_end = window_end_q;

  // Coefficient readback
  // A word is taken at the head as it passes in any rotation but a clear pass, so it
  // is the value before the update written in that cycle.

  assign coef_capture = coef_pending_q && pass_active_q && !pass_clear_q && !coef_req_i.start &&
      (pass_count_q == coef_index_q[WordIndexWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_pending_q <= 1'b0;
      coef_index_q   <= '0;
    end else if (coef_req_i.start) begin
      coef_pending_q <= (coef_req_i.bank == BankDfe) && (coef_req_i.index < 8'(NumDfeTaps));
      coef_index_q   <= coef_req_i.index[TapIndexWidth-1:0];
    end else if (coef_capture) begin
      coef_pending_q <= 1'b0;
    end
  end

  always_comb begin
    coef_word = head[0];
    for (int bank = 1; bank < NumBanks; bank++) begin
      if (coef_index_q[TapIndexWidth-1:WordIndexWidth] == BankIndexWidth'(unsigned'(bank))) begin
        coef_word = head[bank];
      end
    end
  end

  assign coef_rsp_o.valid = coef_capture;
  assign coef_rsp_o.data  = CoefWidth'(coef_word);

  // Assertions

  `HEK_ASSERT_KNOWN(a_outputs_known, {slicer_o.valid, eq_status_o.valid, pcs_rx_valid_o,
                                      coef_rsp_o.valid})
  `HEK_ASSERT(a_slicer_known, !slicer_o.valid || !$isunknown(slicer_o))
  `HEK_ASSERT(a_status_known, !eq_status_o.valid || !$isunknown(eq_status_o))
  `HEK_ASSERT(a_coef_known, !coef_rsp_o.valid || !$isunknown(coef_rsp_o.data))
  `HEK_ASSERT(a_pcs_pam3, pcs_rx_symbol_o != 2'b10)

  // a symbol needs the pass of the one before it finished, which takes 9 cycles
  `HEK_ASSERT(
      a_symbol_gap,
      ffe_i.valid |-> !(pass_active_q && (pass_update_q || pass_clear_q)) && !pass_pending_q)
  `HEK_ASSERT(a_no_symbol_at_start, ffe_i.valid |-> !ctl_i.converge_start)
  // the reload's hold end applies only from symbol m_c + 4095 on
  `HEK_ASSERT(a_reloaded_symbol,
              slicer_valid_q && ffe_i.reloaded |-> ffe_age_i >= GearAgeWidth'(SlaveReloadSymbols))
  `HEK_ASSERT(a_pass_first, pass_first_q == (pass_count_q == '0))
  `HEK_ASSERT(a_decision_of_q, decision_q == slice(q_q))
  `HEK_ASSERT(a_start_after_pass, start_update |-> !(pass_active_q && pass_update_q && !pass_last))
  `HEK_ASSERT(a_symbol_after_its_slot,
              ffe_i.valid && eq_running |-> slot_lead != '0 && !rx_pending_q)
  `HEK_ASSERT(a_sum_bound, (sum_q <= SumWidth'(SumBound)) && (sum_q >= -SumWidth'(SumBound)))
  `HEK_ASSERT(a_mse_in_range, !slicer_valid_q || (mse_sum >= 0 && mse_sum <= $signed
              ((MseWidth + 2)'(MseStart))))
  `HEK_ASSERT(a_activity_no_wrap, !slicer_valid_q || window_end || !act_count_sum[WindowWidth])
  `HEK_ASSERT(a_coef_one_cycle, coef_rsp_o.valid |=> !coef_rsp_o.valid)
  `HEK_ASSERT(a_history_pam3, history_tail[0] != -2'sd2)

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank_checks
    // an LMS write moves the word towards its step and never past the other limit
    `HEK_ASSERT(a_lms_no_wrap, !(pass_active_q && pass_update_q && !pass_zero_q) || ((sym_mul(
                error_sign_q, update_symbol[bank]
                ) != 2'sd1 || tail[bank] >= head[bank]) && (sym_mul(
                error_sign_q, update_symbol[bank]) != -2'sd1 || tail[bank] <= head[bank])))
    `HEK_COVER(c_lms_saturates, pass_active_q && pass_update_q && (step != 0) && sym_mul(
               error_sign_q, update_symbol[bank]) != 2'sd0 && tail[bank] == head[bank])
  end

  `HEK_COVER(c_good_but_held,
             status_valid_q && !past_hold_q && act_active_q && (mse_q < MseWidth'(cfg_i.data_thr)))
  `HEK_COVER(
      c_good_but_reload_held,
      status_valid_q && !past_hold_q && ffe_i.reloaded && act_active_q && (mse_q < MseWidth'(cfg_i.data_thr)))
  `HEK_COVER(c_read_rotation, start_read)
  `HEK_COVER(c_pass_pending, pass_pending_q)
  `HEK_COVER(c_window_active,
             slicer_valid_q && window_end && act_count_sum >= (WindowWidth + 1)'(cfg_i.act_min))
  `HEK_COVER(c_slicer_saturates, ffe_i.valid && (q_new == SlicerMax || q_new == SlicerMin))

endmodule
