// Sixteen-tap T/2 feed-forward equalizer with sign-error LMS.
// The taps sit in two rotating banks of eight words, even taps on the phase-1 samples and
// odd taps on the phase-0 samples, each bank with its own multiplier and LMS adder. The
// arrival of a pair's phase-1 sample starts an 8-cycle pass in which every word passes the
// head once, feeding the multiplier, and returns to the tail updated by err[m-2]. In slave
// mode the taps ahead of the main tap stay at their start values. Both roles measure the
// two phases before a check and can restart the taps on the stronger one.
module hek_ffe
  import hek_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  hek_ctl_t                         ctl_i,
    input  hek_cfg_t                         cfg_i,
    input  hek_rsample_t                     eq_i,
    input  hek_slicer_t                      slicer_i,
    // the slave's check reads only the bits from 2^14 up
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [    MseWidth-1:0] mse_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hek_coef_req_t                    coef_req_i,
    output hek_ffe_out_t                     ffe_o,
    output hek_measure_t                     measure_o,
    output logic          [GearAgeWidth-1:0] age_o,
    input  hek_sym_t                         measure_sign_i,
    input  hek_mul_req_t                     mul_req_i,
    output logic signed   [ MulSumWidth-1:0] mul_sum_o,
    output hek_coef_rsp_t                    coef_rsp_o
);

  `include "hek_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankWords = NumFfeTaps / NumBanks;
  localparam int unsigned HeadWidth = $clog2(BankWords);
  localparam int unsigned TapIndexWidth = $clog2(NumFfeTaps);
  localparam int unsigned LmsLag = 2;
  localparam int unsigned AgeLowWidth = $clog2(ActivityWindow);
  localparam int unsigned HistDepth = BankWords + LmsLag;
  localparam int unsigned ProductWidth = EqWidth + FfeCoefWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned AccWidth = ProductWidth + TapIndexWidth;
  localparam int unsigned OutShift = 12;
  localparam int unsigned UpdateWidth = FfeWordWidth + 1;
  localparam int unsigned UnitTapBit = 18;
  localparam int unsigned PrecursorLag = 2;
  localparam int unsigned ErrQueueDepth = 2;
  localparam int unsigned ErrCountWidth = 2;
  localparam int unsigned IdleWait = 7;
  localparam int unsigned IdleWidth = 3;
  localparam int unsigned MeasureWindowBit = $clog2(MasterMeasurePairs);
  // ring places of the pair's phase-1 and phase-0 samples in pass cycles 2 and 3
  localparam int unsigned MeasureHead = 2;
  localparam int unsigned Phase1Place = HistDepth - MeasureHead;
  localparam int unsigned Phase0Place = HistDepth - MeasureHead - 1;

  localparam logic signed [FfeWordWidth-1:0] WordZero = '0;
  localparam logic signed [FfeWordWidth-1:0] UnitTap = FfeWordWidth'(1) << UnitTapBit;
  // -3/32, the first precursor of the line at the slave's lock point
  localparam logic signed [FfeWordWidth-1:0] PrecursorStart = -(FfeWordWidth'(3) << 13);
  localparam logic signed [FfeWordWidth-1:0] WordMax = $signed({1'b0, {(FfeWordWidth - 1) {1'b1}}});
  localparam logic signed [FfeWordWidth-1:0] WordMin = $signed({1'b1, {(FfeWordWidth - 1) {1'b0}}});
  localparam logic signed [FfeOutWidth-1:0] OutMax = $signed({1'b0, {(FfeOutWidth - 1) {1'b1}}});
  localparam logic signed [FfeOutWidth-1:0] OutMin = $signed({1'b1, {(FfeOutWidth - 1) {1'b0}}});
  localparam int unsigned OutFullWidth = AccWidth - OutShift;

  function automatic logic signed [FfeWordWidth-1:0] sat_word(logic signed [UpdateWidth-1:0] value);
    if (value > UpdateWidth'(WordMax)) begin
      return WordMax;
    end
    if (value < UpdateWidth'(WordMin)) begin
      return WordMin;
    end
    return $signed(value[FfeWordWidth-1:0]);
  endfunction

  // pass control
  logic pass_q;
  logic [HeadWidth-1:0] head_q;
  logic pair_in;
  logic insert;
  logic idle_turn;
  logic rotate;
  logic pass_end;
  logic data_q;

  // A pair that closes while a pass still runs (a slot cut short by an extra strobe)
  // waits here and starts its pass as soon as the banks are free.
  logic deferred_q;
  logic deferred_data_q;
  logic signed [EqWidth-1:0] deferred_value_q;
  logic signed [EqWidth-1:0] insert_value;
  logic insert_data;

  assign pair_in = eq_i.valid && eq_i.phase;
  assign insert = (pair_in || deferred_q) && !pass_q;
  assign pass_end = pass_q && head_q == HeadWidth'(BankWords - 1);
  assign rotate = pass_q || idle_turn;
  assign insert_value = deferred_q ? deferred_value_q : eq_i.value;
  assign insert_data = deferred_q ? deferred_data_q : eq_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q <= 1'b0;
    end else if (pair_in && pass_q) begin
      deferred_q <= 1'b1;
    end else if (insert) begin
      deferred_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_in && pass_q) begin
      deferred_value_q <= eq_i.value;
      deferred_data_q  <= eq_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
      head_q <= '0;
    end else begin
      if (insert) begin
        pass_q <= 1'b1;
      end else if (pass_end) begin
        pass_q <= 1'b0;
      end
      if (rotate) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // sample history, one ring per bank
  // Position 0 feeds the multiplier and position 2 the LMS adder. A pass rotates the ring
  // eight times, and the insert step of the next pair rotates it once more with the new
  // sample entering at position 0, which drops the oldest.
  logic signed [EqWidth-1:0] history_q[NumBanks][HistDepth];
  logic signed [EqWidth-1:0] phase0_q;
  logic signed [EqWidth-1:0] history_in[NumBanks];
  logic phase0_waiting_q;

  assign history_in[0] = insert_value;
  assign history_in[1] = phase0_q;

  always_ff @(posedge clk_i) begin
    if (eq_i.valid && !eq_i.phase) begin
      phase0_q <= eq_i.value;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (insert || pass_q) begin
        history_q[bank][0] <= insert ? history_in[bank] : history_q[bank][1];
        for (int unsigned pos = 1; pos < HistDepth; pos++) begin
          history_q[bank][pos] <= history_q[bank][(pos+1)%HistDepth];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase0_waiting_q <= 1'b0;
    end else if (eq_i.valid) begin
      phase0_waiting_q <= !eq_i.phase;
    end
  end

  // symbols since the first CONVERGE slot
  // Samples older than that read as zero, so the history needs no clear. The count goes
  // to the DFE too, whose activity windows need its low bits to wrap, so only the high
  // bits saturate.
  logic [GearAgeWidth-1:0] age_q;
  logic [GearAgeWidth-1:0] gear_age;
  logic [HeadWidth-1:0] head_next;
  logic multiply_live_q;
  logic update_live_q;
  logic [GearAgeWidth-1:0] gear_offset;
  logic [GearAgeWidth-1:0] hold_end;
  logic lms_hold;
  logic reloaded_q;

  // The gear age wraps below the start of the gears, where every update is held anyway.
  assign gear_offset = gear_age_offset(ctl_i.role, reloaded_q);
  assign gear_age = age_q - (GearAgeWidth'(LmsLag) + gear_offset);
  assign head_next = head_q + HeadWidth'(rotate);

  // errors of the hold leave the taps alone
  assign hold_end = gear_offset + GearAgeWidth'(EqHoldSymbols + LmsLag);
  assign lms_hold = age_q < hold_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (ctl_i.converge_start) begin
      age_q <= '0;
    end else if (pass_end) begin
      age_q[AgeLowWidth-1:0] <= age_q[AgeLowWidth-1:0] + 1'b1;
      if (age_q[AgeLowWidth-1:0] == '1 && age_q[GearAgeWidth-1:AgeLowWidth] != '1) begin
        age_q[GearAgeWidth-1:AgeLowWidth] <= age_q[GearAgeWidth-1:AgeLowWidth] + 1'b1;
      end
    end
  end

  assign age_o = age_q;

  // sample gates
  // The gates are age_q >= head_q for the multipliers and age_q >= head_q + 2 for the
  // LMS, set up a cycle ahead from the next values because the compares sat in front of
  // the multipliers and the update adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiply_live_q <= 1'b1;
      update_live_q   <= 1'b0;
    end else if (ctl_i.converge_start) begin
      multiply_live_q <= head_next == '0;
      update_live_q   <= 1'b0;
    end else if (pass_end) begin
      multiply_live_q <= 1'b1;
      update_live_q   <= age_q >= GearAgeWidth'(LmsLag - 1);
    end else begin
      multiply_live_q <= age_q >= GearAgeWidth'(head_next);
      update_live_q   <= age_q >= GearAgeWidth'(head_next) + GearAgeWidth'(LmsLag);
    end
  end

  // slicer error signs, err[m-2] drives the pass for z[m]
  // each sign is {nonzero, negative}
  logic [1:0] err_queue_q[ErrQueueDepth];
  logic [ErrCountWidth-1:0] err_count_q;
  logic [1:0] err_in;
  logic [1:0] err_head;
  logic [1:0] update_sign_q;
  logic [3:0] update_shift_q;

  assign err_in   = {slicer_i.err != '0, slicer_i.err[SlicerWidth-1]};
  assign err_head = err_count_q == '0 ? err_in : err_queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_queue_q[0] <= '0;
      err_queue_q[1] <= '0;
      err_count_q <= '0;
    end else if (ctl_i.converge_start) begin
      // err[m_c-2] and err[m_c-1] do not exist, so the first two passes make no update
      err_queue_q[0] <= '0;
      err_queue_q[1] <= '0;
      err_count_q <= ErrCountWidth'(ErrQueueDepth);
    end else begin
      case ({
        slicer_i.valid, insert
      })
        2'b10: begin
          err_queue_q[err_count_q[0]] <= err_in;
          err_count_q <= err_count_q + 1'b1;
        end
        2'b01: begin
          err_queue_q[0] <= err_queue_q[1];
          if (err_count_q != '0) begin
            err_count_q <= err_count_q - 1'b1;
          end
        end
        2'b11: begin
          if (err_count_q == ErrCountWidth'(ErrQueueDepth)) begin
            err_queue_q[0] <= err_queue_q[1];
            err_queue_q[1] <= err_in;
          end else begin
            err_queue_q[0] <= err_in;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_sign_q  <= '0;
      update_shift_q <= '0;
    end else if (insert) begin
      update_sign_q  <= cfg_i.ffe_freeze || lms_hold ? '0 : err_head;
      update_shift_q <= gear_shift(cfg_i.ffe_gears, gear_age);
    end
  end

  // tap banks
  // After the first CONVERGE slot the words read as the start values until the first
  // pass has written every one of them back.
  logic signed [FfeWordWidth-1:0] bank_q[NumBanks][BankWords];
  logic signed [FfeWordWidth-1:0] head_word[NumBanks];
  logic signed [FfeWordWidth-1:0] tail_word[NumBanks];
  logic signed [EqWidth-1:0] multiply_sample[NumBanks];
  logic signed [EqWidth-1:0] update_sample[NumBanks];
  logic [EqWidth-1:0] update_step[NumBanks];
  logic signed [UpdateWidth-1:0] update_delta[NumBanks];
  logic update_raise[NumBanks];
  logic signed [UpdateWidth-1:0] update_sum[NumBanks];
  logic updating;
  logic start_values_q;
  logic slave_q;
  logic [TapIndexWidth-1:0] main_tap_q;
  logic [TapIndexWidth-1:0] precursor_tap;
  logic precursor_start;
  logic fixed_tap[NumBanks];
  logic reload;
  logic main_tap_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_values_q <= 1'b1;
      slave_q <= 1'b0;
      main_tap_q <= CfgReset.ffe_main;
    end else if (ctl_i.converge_start) begin
      start_values_q <= 1'b1;
      slave_q <= ctl_i.role;
      main_tap_q <= cfg_i.ffe_main;
    end else if (reload) begin
      start_values_q <= 1'b1;
      if (main_tap_move) begin
        main_tap_q <= main_tap_q == '1 ? main_tap_q - 1'b1 : main_tap_q + 1'b1;
      end
    end else if (pass_end) begin
      start_values_q <= 1'b0;
    end
  end

  // slave precursor taps
  // Taps ahead of the main tap take no update in slave mode, and f[M-2] starts at -3/32.
  // Otherwise the FFE could zero the first precursor at any sampling phase, and the
  // timing loop, which locks where that precursor is zero, would lose its hold.
  assign precursor_tap   = main_tap_q - TapIndexWidth'(PrecursorLag);
  assign precursor_start = slave_q && main_tap_q >= TapIndexWidth'(PrecursorLag);

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      fixed_tap[bank] = slave_q && {head_q, bank[0]} < main_tap_q;
    end
  end

  // main tap phase
  // Over the 256 pairs before the check (m_c + 7936 to m_c + 8191 in master mode, m_c + 3840
  // to m_c + 4095 in slave mode) each pass sends abs(r) of its phase-1 sample and minus
  // abs(r) of its phase-0 sample to the timing loop, which sums them in pass cycles 2 and 3
  // with the integrator's adder. At the end of the last pass the master always restarts its
  // taps, on the other phase when that is the stronger one, and the next pass reads the new
  // start values. A slave restarts only to move to the stronger phase, and only when its mse
  // after symbol m_c + 4092 was at least 2^14 and slot m_c + 4096 is a CONVERGE slot.
  logic measure_window;
  logic measure_cycle;
  logic measure_phase;
  logic measure_negate;
  logic signed [EqWidth-1:0] measure_sample;
  logic mse_check;
  logic mse_high_q;
  logic converge_slot_q;
  logic reload_check;
  logic slave_reload;

  // the two windows differ in one bit of the count
  assign measure_window = age_q >> MeasureWindowBit == measure_first(
      ctl_i.role
  ) >> MeasureWindowBit;
  assign measure_cycle = pass_q && measure_window
      && (head_q == HeadWidth'(MeasureHead) || head_q == HeadWidth'(MeasureHead + 1));
  assign measure_phase = head_q == HeadWidth'(MeasureHead);
  assign measure_sample = measure_phase ? history_q[0][Phase1Place] : history_q[1][Phase0Place];
  // +abs for phase 1, -abs for phase 0, sent as the ones' complement and a carry so that
  // no incrementer sits in the path to the integrator
  assign measure_negate = measure_phase == measure_sample[EqWidth-1];

  // the mse after symbol m - 1 is in at the end of pass m
  assign mse_check = pass_end && measure_window
      && age_q[MeasureWindowBit-1:0] == MeasureWindowBit'(MasterMeasurePairs - 3);
  assign reload_check = pass_end && measure_window && age_q[MeasureWindowBit-1:0] == '1;
  // an even main tap sits on phase 1
  assign main_tap_move = main_tap_q[0] ? measure_sign_i == 2'sd1 : measure_sign_i == -2'sd1;
  assign slave_reload = reload_check && ctl_i.role && main_tap_move && mse_high_q
      && converge_slot_q;
  assign reload = reload_check && (!ctl_i.role || slave_reload);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mse_high_q <= 1'b0;
    end else if (mse_check) begin
      mse_high_q <= mse_i[MseWidth-1:SlaveReloadMseBit] != '0;
    end
  end

  // The pass of pair m_c + 4095 ends ten or more cycles after the slot m_c + 4096 starts,
  // which can be in the next slot already, so the phase is taken at the insert, a few
  // cycles into slot m_c + 4096.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      converge_slot_q <= 1'b0;
    end else if (insert) begin
      converge_slot_q <= ctl_i.phase == PhConverge;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reloaded_q <= 1'b0;
    end else if (ctl_i.converge_start) begin
      reloaded_q <= 1'b0;
    end else if (slave_reload) begin
      reloaded_q <= 1'b1;
    end
  end

  assign updating = pass_q && update_sign_q[1];

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      head_word[bank] = bank_q[bank][0];
      if (start_values_q) begin
        head_word[bank] = WordZero;
        if (main_tap_q == {head_q, bank[0]}) begin
          head_word[bank] = UnitTap;
        end else if (precursor_start && precursor_tap == {head_q, bank[0]}) begin
          head_word[bank] = PrecursorStart;
        end
      end
      multiply_sample[bank] = history_q[bank][0] & $signed({EqWidth{multiply_live_q}});
      update_sample[bank] = history_q[bank][LmsLag] & $signed({EqWidth{update_live_q}});
      // the step is truncated towards zero, so it is taken from the magnitude
      update_step[bank] = (update_sample[bank][EqWidth-1] ? $unsigned(-update_sample[bank]) :
                           $unsigned(update_sample[bank])) >> update_shift_q;
      update_delta[bank] = $signed(UpdateWidth'(update_step[bank]));
      update_raise[bank] = update_sign_q[0] ^ update_sample[bank][EqWidth-1];
      // one adder, the step negated as its complement plus a carry
      update_sum[bank] = UpdateWidth'(head_word[bank]) +
          (update_delta[bank] ^ $signed({UpdateWidth{!update_raise[bank]}})) +
          UpdateWidth'($signed({1'b0, !update_raise[bank]}));
      tail_word[bank] = head_word[bank];
      if (updating && !fixed_tap[bank]) begin
        tail_word[bank] = sat_word(update_sum[bank]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (rotate) begin
        for (int unsigned word = 0; word < BankWords - 1; word++) begin
          bank_q[bank][word] <= bank_q[bank][word+1];
        end
        bank_q[bank][BankWords-1] <= tail_word[bank];
      end
    end
  end

  // multiply both banks and add, then accumulate
  logic signed [FfeCoefWidth-1:0] coef[NumBanks];
  logic signed [EqWidth-1:0] factor[NumBanks];
  logic signed [PairWidth-1:0] product_q;

  always_comb begin
    coef[0]   = $signed(head_word[0][FfeWordWidth-1-:FfeCoefWidth]);
    coef[1]   = $signed(head_word[1][FfeWordWidth-1-:FfeCoefWidth]);
    factor[0] = multiply_sample[0];
    factor[1] = multiply_sample[1];
    // the echo tail's loan, only ever outside CONVERGE and DATA
    if (mul_req_i.valid) begin
      coef[0]   = mul_req_i.a0;
      coef[1]   = mul_req_i.a1;
      factor[0] = mul_req_i.b0;
      factor[1] = mul_req_i.b1;
    end
  end

  logic product_valid_q;
  logic product_first_q;
  logic product_last_q;
  logic signed [AccWidth-1:0] acc_q;
  logic signed [AccWidth-1:0] acc_base;
  logic signed [AccWidth-1:0] acc_d;
  logic out_valid_q;
  logic out_data_q;

  always_ff @(posedge clk_i) begin
    if (pass_q || mul_req_i.valid) begin
      product_q <= PairWidth'(coef[0]) * PairWidth'(factor[0])
          + PairWidth'(coef[1]) * PairWidth'(factor[1]);
    end
  end

  assign measure_o.valid = measure_cycle;
  assign measure_o.carry = measure_cycle && measure_negate;
  assign measure_o.value = measure_sample ^ $signed({EqWidth{measure_negate}});

  assign mul_sum_o = product_q;

  assign acc_base = product_first_q ? AccWidth'(0) : acc_q;
  assign acc_d = acc_base + AccWidth'(product_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q <= 1'b0;
      acc_q <= '0;
      data_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_data_q <= 1'b0;
    end else begin
      product_valid_q <= pass_q;
      product_first_q <= pass_q && head_q == '0;
      product_last_q  <= pass_end;
      if (product_valid_q) begin
        acc_q <= acc_d;
      end
      if (insert) begin
        data_q <= insert_data;
      end
      out_valid_q <= product_last_q;
      if (product_last_q) begin
        out_data_q <= data_q;
      end
    end
  end

  logic signed [OutFullWidth-1:0] out_full;

  assign out_full = OutFullWidth'(acc_q >>> OutShift);

  always_comb begin
    ffe_o.valid = out_valid_q;
    ffe_o.data = out_data_q;
    ffe_o.reloaded = reloaded_q;
    ffe_o.restart = reloaded_q && start_values_q;
    if (out_full > OutFullWidth'(OutMax)) begin
      ffe_o.value = OutMax;
    end else if (out_full < OutFullWidth'(OutMin)) begin
      ffe_o.value = OutMin;
    end else begin
      ffe_o.value = $signed(out_full[FfeOutWidth-1:0]);
    end
  end

  // coefficient readback
  // With the equalizer stopped the banks turn once round on their own. We wait until
  // the phase has been out of CONVERGE and DATA for seven cycles with no sample, so the
  // last pair of DATA always finds the banks at word 0.
  logic read_pending_q;
  logic [TapIndexWidth-1:0] read_index_q;
  logic [IdleWidth-1:0] idle_count_q;
  logic running;
  logic stopped;
  logic read_start;
  logic capture;

  assign running = ctl_i.phase == PhConverge || ctl_i.phase == PhData;
  assign stopped = idle_count_q == IdleWidth'(IdleWait);
  assign read_start = coef_req_i.start && coef_req_i.bank == BankFfe
      && coef_req_i.index < 8'(NumFfeTaps);
  assign capture = read_pending_q && !coef_req_i.start && head_q == read_index_q[TapIndexWidth-1:1];
  assign idle_turn = !pass_q && (head_q != '0 || (stopped && read_pending_q
      && read_index_q[TapIndexWidth-1:1] != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_index_q   <= '0;
      idle_count_q   <= '0;
    end else begin
      if (coef_req_i.start) begin
        read_pending_q <= read_start;
        read_index_q   <= coef_req_i.index[TapIndexWidth-1:0];
      end else if (capture) begin
        read_pending_q <= 1'b0;
      end
      if (running || eq_i.valid || pass_q) begin
        idle_count_q <= '0;
      end else if (idle_count_q != IdleWidth'(IdleWait)) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    coef_rsp_o.valid = capture;
    coef_rsp_o.data  = read_index_q[0] ? head_word[1] : head_word[0];
  end

  // assertions
  logic signed [AccWidth:0] acc_check;

`ifndef SYNTHESIS
  // pairs since the first CONVERGE slot, counted apart from age_q, and the phase at the
  // insert of pair m_c + 4095
  int unsigned pairs_seen_q;
  hek_phase_e  check_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_seen_q  <= 0;
      check_phase_q <= PhIdle;
    end else if (ctl_i.converge_start) begin
      pairs_seen_q  <= 0;
      check_phase_q <= PhIdle;
    end else if (insert) begin
      pairs_seen_q <= pairs_seen_q + 1;
      if (pairs_seen_q == SlaveReloadSymbols - 1) begin
        check_phase_q <= ctl_i.phase;
      end
    end
  end
`endif

  assign acc_check = (AccWidth + 1)'(acc_base) + (AccWidth + 1)'(product_q);

  `HEK_ASSERT_KNOWN(a_eq_known, eq_i.valid)
  `HEK_ASSERT_KNOWN(a_slicer_known, slicer_i.valid)
  `HEK_ASSERT_KNOWN(a_out_known, {ffe_o.valid, coef_rsp_o.valid})
  `HEK_ASSERT(a_insert_at_word0, insert |-> !pass_q && head_q == '0)
  `HEK_ASSERT(a_pair_order, pair_in |-> phase0_waiting_q)
  `HEK_ASSERT(a_one_pair_deferred, pair_in |-> !deferred_q)
  `HEK_ASSERT(a_multiply_live, multiply_live_q == (age_q >= GearAgeWidth'(head_q)))
  `HEK_ASSERT(a_update_live,
              update_live_q == (age_q >= GearAgeWidth'(head_q) + GearAgeWidth'(LmsLag)))
  `HEK_ASSERT(a_err_in_time,
              insert && !ctl_i.converge_start |-> err_count_q != '0 || slicer_i.valid)
  `HEK_ASSERT(a_err_queue_room,
              slicer_i.valid && !insert |-> err_count_q < ErrCountWidth'(ErrQueueDepth))
  `HEK_ASSERT(a_acc_no_wrap, product_valid_q |-> acc_check == (AccWidth + 1)'(acc_d))
  `HEK_ASSERT(a_even_tap_sat_high,
              updating && update_sum[0] > UpdateWidth'(WordMax) |-> tail_word[0] == WordMax)
  `HEK_ASSERT(a_even_tap_sat_low,
              updating && update_sum[0] < UpdateWidth'(WordMin) |-> tail_word[0] == WordMin)
  `HEK_ASSERT(a_odd_tap_sat_high,
              updating && update_sum[1] > UpdateWidth'(WordMax) |-> tail_word[1] == WordMax)
  `HEK_ASSERT(a_odd_tap_sat_low,
              updating && update_sum[1] < UpdateWidth'(WordMin) |-> tail_word[1] == WordMin)
  `HEK_ASSERT(a_capture_one_cycle, capture |=> !capture)
  // the tail borrows the multipliers only while the equalizer has no pair to work on
  `HEK_ASSERT(a_loan_idle, mul_req_i.valid |-> !pass_q && !insert && !pair_in && !deferred_q)
  // The products of the last window pair still come in the slot after a CORRELATE that
  // failed, so a loan can fall in BACKOFF, QUIET or IDLE, but never in an equalizer phase.
  `HEK_ASSERT(a_loan_phase, mul_req_i.valid |-> !(ctl_i.phase inside {PhConverge, PhData}))
  `HEK_ASSERT_KNOWN(a_loan_known, mul_req_i.valid)
  // a slave reloads once per attempt, at the end of the pass of pair m_c + 4095
  `HEK_ASSERT(a_reload_slave_only, reloaded_q |-> ctl_i.role)
  `HEK_ASSERT(a_reload_once, slave_reload |-> !reloaded_q)
  `HEK_ASSERT(a_reload_at_check, slave_reload |-> pass_end && pairs_seen_q == SlaveReloadSymbols)
  `HEK_ASSERT(a_reload_in_converge, slave_reload |-> check_phase_q == PhConverge)
  `HEK_ASSERT(a_reload_phase,
              reload_check && ctl_i.role |-> converge_slot_q == (check_phase_q == PhConverge))
  // the DFE's good-symbol rule takes the reload's hold for every symbol it flags
  `HEK_ASSERT(a_reloaded_after_check, reloaded_q |-> age_q >= GearAgeWidth'(SlaveReloadSymbols))
  `HEK_COVER(c_idle_turn, idle_turn && head_q == '0)
  `HEK_COVER(c_deferred_pair, insert && deferred_q)
  `HEK_COVER(c_main_tap_moved, reload && main_tap_move)
  `HEK_COVER(c_slave_reload, slave_reload)
  `HEK_COVER(c_slave_kept_on_mse, reload_check && ctl_i.role && main_tap_move && !mse_high_q)
  `HEK_COVER(c_slave_kept_on_phase,
             reload_check && ctl_i.role && main_tap_move && mse_high_q && !converge_slot_q)
  `HEK_COVER(c_slave_reload_after_converge, slave_reload && ctl_i.phase != PhConverge)
  `HEK_COVER(c_capture_in_pass, capture && pass_q)
  `HEK_COVER(c_tap_saturated, updating && tail_word[0] == WordMax)

endmodule
