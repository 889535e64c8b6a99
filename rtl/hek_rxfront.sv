// Receive front end with ADC capture, echo subtraction, DC loop, AGC and energy blocks.
// Each sample waits in a hold register of its phase until the lanes deliver its echo
// estimate, and then its residual is formed against the DC register, in sample order.
// In the next cycle the DC loop updates from that residual, the AGC scales it for the
// equalizer and the energy block adds its square.
module hek_rxfront
  import hek_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            adc_strobe_i,
    input  logic signed  [    AdcWidth-1:0] adc_data_i,
    input  hek_slot_t                       slot_i,
    input  hek_ctl_t                        ctl_i,
    input  hek_cfg_t                        cfg_i,
    input  hek_echo_t                       echo_i,
    input  hek_dc_seed_t                    dc_seed_i,
    output hek_sample_t                     sample_o,
    output hek_resid_t                      resid_o,
    output hek_rsample_t                    eq_o,
    output hek_energy_t                     energy_o,
    output logic         [AgcCodeWidth-1:0] agc_code_o,
    output logic signed  [     DcWidth-1:0] dc_o
);

  `include "hek_assert.svh"

  localparam int unsigned SumWidth = EstWidth + 1;
  localparam int unsigned ResidShift = 8;
  localparam int unsigned QuietDcShift = 6;
  localparam logic [4:0] TrackShiftOffset = 5'd8;
  localparam int unsigned DcFracWidth = 12;
  localparam int unsigned DcAccWidth = DcWidth + DcFracWidth;
  localparam int unsigned DcStepWidth = ResidWidth + DcFracWidth;
  localparam int unsigned GainWidth = ResidWidth + 4;
  localparam int unsigned GainFixedShift = 4;
  localparam int unsigned ScaledWidth = GainWidth - GainFixedShift;
  localparam int unsigned BlockSamples = 2 * EnergyBlockPairs;
  localparam int unsigned BlockCountWidth = $clog2(BlockSamples);
  localparam int unsigned MagWidth = EqWidth;
  localparam int unsigned SquareWidth = 2 * MagWidth - 1;
  localparam int unsigned EnergySumWidth = SquareWidth + BlockCountWidth;
  localparam int unsigned AgcSumWidth = MagWidth + BlockCountWidth;
  localparam int unsigned AgcMeanWidth = AgcSumWidth - BlockCountWidth;
  localparam int unsigned AgcLimitWidth = AgcMeanWidth;
  localparam int unsigned AgcBlockWidth = 8;
  localparam int unsigned PendingWidth = 2;
  localparam int unsigned CountWidth = PendingWidth + 2;

  localparam logic signed [ResidWidth-1:0] ResidMax = $signed({1'b0, {(ResidWidth - 1) {1'b1}}});
  localparam logic signed [ResidWidth-1:0] ResidMin = $signed({1'b1, {(ResidWidth - 1) {1'b0}}});
  localparam logic signed [DcWidth-1:0] DcMax = $signed({1'b0, {(DcWidth - 1) {1'b1}}});
  localparam logic signed [DcWidth-1:0] DcMin = $signed({1'b1, {(DcWidth - 1) {1'b0}}});
  localparam logic signed [EqWidth-1:0] EqMax = $signed({1'b0, {(EqWidth - 1) {1'b1}}});
  localparam logic signed [EqWidth-1:0] EqMin = $signed({1'b1, {(EqWidth - 1) {1'b0}}});
  localparam logic signed [AdcWidth-1:0] AdcMax = $signed({1'b0, {(AdcWidth - 1) {1'b1}}});
  localparam logic signed [AdcWidth-1:0] AdcMin = $signed({1'b1, {(AdcWidth - 1) {1'b0}}});
  localparam logic [AgcCodeWidth-1:0] AgcCodeMax = '1;

  // saturate a wide signed value to a narrower width
  function automatic logic signed [ResidWidth-1:0] sat_resid(logic signed [SumWidth-1:0] value);
    if (value > SumWidth'(ResidMax)) begin
      return ResidMax;
    end
    if (value < SumWidth'(ResidMin)) begin
      return ResidMin;
    end
    return $signed(value[ResidWidth-1:0]);
  endfunction

  function automatic logic signed [EqWidth-1:0] sat_eq(logic signed [ScaledWidth-1:0] value);
    if (value > ScaledWidth'(EqMax)) begin
      return EqMax;
    end
    if (value < ScaledWidth'(EqMin)) begin
      return EqMin;
    end
    return $signed(value[EqWidth-1:0]);
  endfunction

  function automatic logic [MagWidth-1:0] magnitude(logic signed [EqWidth-1:0] value);
    return value[EqWidth-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // capture
  logic hold0_valid_q;
  logic hold1_valid_q;
  logic signed [AdcWidth-1:0] hold0_data_q;
  logic signed [AdcWidth-1:0] hold1_data_q;
  hek_phase_e hold0_pair_q;
  hek_phase_e hold1_pair_q;
  logic hold0_restart_q;
  logic restart_pending_q;
  logic strobe_q;
  logic strobe_phase_q;
  logic capture0;
  logic capture1;

  assign capture0 = adc_strobe_i && !slot_i.phase;
  assign capture1 = adc_strobe_i && slot_i.phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      strobe_phase_q <= 1'b0;
      restart_pending_q <= 1'b0;
    end else begin
      strobe_q <= adc_strobe_i;
      if (adc_strobe_i) begin
        strobe_phase_q <= slot_i.phase;
      end
      restart_pending_q <= (restart_pending_q || ctl_i.energy_restart) && !capture0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold0_data_q <= '0;
      hold0_pair_q <= PhIdle;
      hold0_restart_q <= 1'b0;
    end else if (capture0) begin
      hold0_data_q <= adc_data_i;
      hold0_pair_q <= ctl_i.phase;
      hold0_restart_q <= restart_pending_q || ctl_i.energy_restart;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold1_data_q <= '0;
      hold1_pair_q <= PhIdle;
    end else if (capture1) begin
      hold1_data_q <= adc_data_i;
      hold1_pair_q <= ctl_i.phase;
    end
  end

  // raw sample to the EC control
  logic signed [AdcWidth-1:0] raw_data;

  assign raw_data = strobe_phase_q ? hold1_data_q : hold0_data_q;

  always_comb begin
    sample_o.valid = strobe_q;
    sample_o.phase = strobe_phase_q;
    sample_o.clip = raw_data == AdcMin || raw_data == AdcMax;
    sample_o.pair_phase = strobe_phase_q ? hold1_pair_q : hold0_pair_q;
    sample_o.data = raw_data;
  end

  // estimate matching
  // An estimate is outstanding from the slot start that launches its pass until it
  // arrives, and a held sample waits only if its own estimate was outstanding when it came.
  // A sample with nothing to wait for and nothing buffered had no pass (the first pair
  // after the strobes start), so it takes zero, as in every slot that is not a filter
  // slot. Each phase has its own buffer, because after a missing strobe both estimates
  // of a pass can arrive before the sample that takes the phase-0 one.
  logic [PendingWidth-1:0] pending0_q;
  logic [PendingWidth-1:0] pending1_q;
  logic [PendingWidth-1:0] pending0_d;
  logic [PendingWidth-1:0] pending1_d;
  logic signed [CountWidth-1:0] pending0_sum;
  logic signed [CountWidth-1:0] pending1_sum;
  logic hold0_wait_q;
  logic hold1_wait_q;
  logic hold0_wait_d;
  logic hold1_wait_d;
  logic buffer0_valid_q;
  logic buffer1_valid_q;
  logic signed [EstWidth-1:0] buffer0_value_q;
  logic signed [EstWidth-1:0] buffer1_value_q;
  logic next_phase;
  hek_phase_e phase_q;
  logic echo0;
  logic echo1;
  logic cut;
  logic held;
  logic wait_now;
  logic echo_now;
  logic echo_buffered;
  logic no_pass;
  logic form;
  logic form_echo;
  logic buffer0_stale;
  logic buffer1_stale;
  logic buffer0_write;
  logic buffer1_write;
  logic buffer0_take;
  logic buffer1_take;
  logic signed [EstWidth-1:0] estimate;

  assign echo0 = echo_i.valid && !echo_i.phase;
  assign echo1 = echo_i.valid && echo_i.phase;

  // A phase-1 strobe before the phase-0 estimate ends the slot early, and the next slot
  // restarts the lanes, so neither estimate of the cut pass will come. Both samples of the
  // pair then take zero.
  assign cut = capture1 && (pending0_q != '0 || slot_i.slot_start) && !echo0;

  // With both held, the older one is of the other phase than the latest strobe. After an
  // extra strobe that can be the phase-1 sample, held beside the next pair's phase 0.
  assign next_phase = hold1_valid_q && !(hold0_valid_q && strobe_phase_q);
  assign held = hold0_valid_q || hold1_valid_q;
  assign wait_now = next_phase ? hold1_wait_q : hold0_wait_q;
  assign echo_now = echo_i.valid && echo_i.phase == next_phase && wait_now;
  assign echo_buffered = next_phase ? buffer1_valid_q : buffer0_valid_q;
  // A cut frees the waiting phase-0 sample in its own cycle, because the next two strobes
  // can follow one cycle apart. Its estimate is then zero, so the strobe reaches the enables
  // and not the sum.
  assign no_pass = (!wait_now || (cut && !next_phase)) && !echo_buffered;

  // one residual every other cycle, so the DC loop is updated before the next one
  assign form = held && !resid_o.valid && (echo_now || echo_buffered || no_pass);
  assign form_echo = form && echo_now && !echo_buffered;

  // a buffered estimate is older than one arriving now, so it goes first
  always_comb begin
    estimate = '0;
    if (echo_buffered) begin
      estimate = next_phase ? buffer1_value_q : buffer0_value_q;
    end else if (echo_now) begin
      estimate = echo_i.value;
    end
  end

  // a cut pass is launched and dropped, so a slot start and a cut cancel
  always_comb begin
    pending0_sum = $signed(CountWidth'(pending0_q)) + $signed(CountWidth'(slot_i.slot_start)) -
        $signed(CountWidth'(echo0)) - $signed(CountWidth'(cut));
    pending1_sum = $signed(CountWidth'(pending1_q)) + $signed(CountWidth'(slot_i.slot_start)) -
        $signed(CountWidth'(echo1)) - $signed(CountWidth'(cut));
    pending0_d = pending0_sum < 0 ? '0 : $unsigned(PendingWidth'(pending0_sum));
    pending1_d = pending1_sum < 0 ? '0 : $unsigned(PendingWidth'(pending1_sum));
  end

  // The phase-1 estimate can arrive in the next slot's first cycle, and it still
  // belongs to the held sample, so a slot start does not clear hold1_wait_q.
  always_comb begin
    hold0_wait_d = hold0_wait_q && !echo0 && !cut;
    if (capture0) begin
      hold0_wait_d = (pending0_q != '0 || slot_i.slot_start) && !echo0;
    end
    hold1_wait_d = hold1_wait_q && !echo1;
    if (capture1) begin
      hold1_wait_d = pending1_q != '0 && !echo1 && !cut;
    end
  end

  // A buffered estimate whose sample is not held at a slot start or a phase change
  // belongs to a pass whose samples never came (strobes stopped), so it is dropped.
  assign buffer0_stale = (slot_i.slot_start || ctl_i.phase != phase_q) && !hold0_valid_q;
  assign buffer1_stale = (slot_i.slot_start || ctl_i.phase != phase_q) && !hold1_valid_q;

  assign buffer0_write = echo0 && !(form_echo && !next_phase);
  assign buffer1_write = echo1 && !(form_echo && next_phase);
  assign buffer0_take  = form && !next_phase && echo_buffered;
  assign buffer1_take  = form && next_phase && echo_buffered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending0_q <= '0;
      pending1_q <= '0;
      hold0_wait_q <= 1'b0;
      hold1_wait_q <= 1'b0;
      buffer0_valid_q <= 1'b0;
      buffer1_valid_q <= 1'b0;
      phase_q <= PhIdle;
      hold0_valid_q <= 1'b0;
      hold1_valid_q <= 1'b0;
    end else begin
      pending0_q <= pending0_d;
      pending1_q <= pending1_d;
      hold0_wait_q <= hold0_wait_d;
      hold1_wait_q <= hold1_wait_d;
      phase_q <= ctl_i.phase;
      if (buffer0_write) begin
        buffer0_valid_q <= 1'b1;
      end else if (buffer0_take || buffer0_stale) begin
        buffer0_valid_q <= 1'b0;
      end
      if (buffer1_write) begin
        buffer1_valid_q <= 1'b1;
      end else if (buffer1_take || buffer1_stale) begin
        buffer1_valid_q <= 1'b0;
      end
      hold0_valid_q <= capture0 || (hold0_valid_q && !(form && !next_phase));
      hold1_valid_q <= capture1 || (hold1_valid_q && !(form && next_phase));
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer0_write) begin
      buffer0_value_q <= echo_i.value;
    end
    if (buffer1_write) begin
      buffer1_value_q <= echo_i.value;
    end
  end

  // residual
  logic signed [DcWidth-1:0] dc_q;
  logic signed [DcWidth-1:0] dc_d;
  logic signed [AdcWidth-1:0] form_data;
  logic signed [SumWidth-1:0] form_sum;
  logic resid_restart_q;
  hek_phase_e form_pair;
  logic [4:0] dc_shift_q;
  logic dc_track_q;

  assign form_data = next_phase ? hold1_data_q : hold0_data_q;
  assign form_pair = next_phase ? hold1_pair_q : hold0_pair_q;
  assign form_sum  = (SumWidth'(form_data) <<< ResidShift) - SumWidth'(dc_q) - SumWidth'(estimate);

  // The DC loop's step and whether it tracks are settled with the residual, which keeps the
  // phase decode off the loop's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resid_o <= '0;
      resid_restart_q <= 1'b0;
      dc_shift_q <= '0;
      dc_track_q <= 1'b0;
    end else begin
      resid_o.valid <= form;
      dc_track_q <= form && form_pair inside {PhQuiet, PhConverge, PhData};
      if (form) begin
        resid_o.phase <= next_phase;
        resid_o.pair_phase <= form_pair;
        resid_o.value <= sat_resid(form_sum);
        resid_restart_q <= !next_phase && hold0_restart_q;
        dc_shift_q <= form_pair == PhQuiet ? 5'(QuietDcShift)
            : {1'b0, cfg_i.dc_shift} + TrackShiftOffset;
      end
    end
  end

  // DC loop
  // The seed comes at the end of the load pass, before any residual of that slot's pair,
  // and no update from a LOAD pair can meet it. dc carries 12 more fraction bits below its
  // Q11.8 value, because the tracking steps are far below one Q.8 unit.

  logic [DcFracWidth-1:0] dc_frac_q;
  logic [DcFracWidth-1:0] dc_frac_d;
  logic signed [DcStepWidth-1:0] dc_step;
  logic signed [DcAccWidth:0] dc_sum;
  logic dc_track;

  assign dc_step  = (DcStepWidth'(resid_o.value) <<< DcFracWidth) >>> dc_shift_q;
  assign dc_sum   = (DcAccWidth + 1)'($signed({dc_q, dc_frac_q})) + (DcAccWidth + 1)'(dc_step);
  assign dc_track = dc_track_q && !dc_seed_i.valid;

  always_comb begin
    dc_d = dc_q;
    dc_frac_d = dc_frac_q;
    if (dc_seed_i.valid) begin
      dc_d = dc_seed_i.value;
      dc_frac_d = '0;
    end else if (dc_track) begin
      if (dc_sum[DcAccWidth] != dc_sum[DcAccWidth-1]) begin
        dc_d = dc_sum[DcAccWidth] ? DcMin : DcMax;
        dc_frac_d = dc_sum[DcAccWidth] ? '0 : '1;
      end else begin
        {dc_d, dc_frac_d} = dc_sum[DcAccWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
      dc_frac_q <= '0;
    end else begin
      dc_q <= dc_d;
      dc_frac_q <= dc_frac_d;
    end
  end

  assign dc_o = dc_q;

  // AGC gain, (8 + m) by shift and add, then 2^s / 2^11 as one right shift
  logic [AgcCodeWidth-1:0] agc_code_q;
  logic [2:0] gain_mantissa;
  logic [2:0] gain_shift;
  logic signed [GainWidth-1:0] gain_product;
  logic signed [ScaledWidth-1:0] gain_scaled;
  logic signed [EqWidth-1:0] gain_out;
  logic resid_equalized;

  assign gain_mantissa = agc_code_q[2:0];
  assign gain_shift = agc_code_q[5:3];

  // one sum of the mantissa terms, so that they are added as a tree
  always_comb begin
    gain_product = (GainWidth'(resid_o.value) <<< 3)
        + (gain_mantissa[2] ? GainWidth'(resid_o.value) <<< 2 : GainWidth'(0))
        + (gain_mantissa[1] ? GainWidth'(resid_o.value) <<< 1 : GainWidth'(0))
        + (gain_mantissa[0] ? GainWidth'(resid_o.value) : GainWidth'(0));
    gain_scaled = ScaledWidth'(gain_product >>> GainFixedShift) >>> (~gain_shift);
    gain_out = sat_eq(gain_scaled);
  end

  assign resid_equalized = resid_o.pair_phase == PhConverge || resid_o.pair_phase == PhData;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_o <= '0;
    end else begin
      eq_o.valid <= resid_o.valid && resid_equalized;
      if (resid_o.valid && resid_equalized) begin
        eq_o.phase <= resid_o.phase;
        eq_o.data  <= resid_o.pair_phase == PhData;
        eq_o.value <= gain_out;
      end
    end
  end

  // AGC blocks
  logic [BlockCountWidth-1:0] agc_count_q;
  logic [AgcBlockWidth-1:0] agc_blocks_q;
  logic [AgcSumWidth-1:0] agc_sum_q;
  logic [AgcSumWidth-1:0] agc_sum;
  logic [AgcMeanWidth-1:0] agc_mean;
  logic [AgcLimitWidth-1:0] agc_high;
  logic [AgcLimitWidth-1:0] agc_low;
  logic agc_block_end;
  logic agc_adapt;

  assign agc_sum = agc_sum_q + AgcSumWidth'(magnitude(eq_o.value));
  assign agc_mean = agc_sum[AgcSumWidth-1:BlockCountWidth];
  assign agc_high = AgcLimitWidth'(cfg_i.agc_target) + AgcLimitWidth'(cfg_i.agc_target >> 3);
  assign agc_low = AgcLimitWidth'(cfg_i.agc_target) - AgcLimitWidth'(cfg_i.agc_target >> 3);
  assign agc_block_end = eq_o.valid && agc_count_q == '1;
  assign agc_adapt = agc_block_end && agc_blocks_q < cfg_i.agc_blocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_code_q <= '0;
      agc_count_q <= '0;
      agc_blocks_q <= '0;
      agc_sum_q <= '0;
    end else if (ctl_i.converge_start) begin
      agc_code_q <= cfg_i.agc_init;
      agc_count_q <= '0;
      agc_blocks_q <= '0;
      agc_sum_q <= '0;
    end else if (eq_o.valid) begin
      agc_count_q <= agc_count_q + 1'b1;
      agc_sum_q   <= agc_block_end ? '0 : agc_sum;
      if (agc_block_end && agc_blocks_q != '1) begin
        agc_blocks_q <= agc_blocks_q + 1'b1;
      end
      if (agc_adapt && agc_mean > agc_high && agc_code_q != '0) begin
        agc_code_q <= agc_code_q - 1'b1;
      end else if (agc_adapt && agc_mean < agc_low && agc_code_q != AgcCodeMax) begin
        agc_code_q <= agc_code_q + 1'b1;
      end
    end
  end

  assign agc_code_o = agc_code_q;

  // energy blocks
  logic signed [ResidWidth-ResidShift-1:0] energy_shifted;
  logic signed [EqWidth-1:0] energy_sample;
  logic [SquareWidth-1:0] energy_square;
  logic [BlockCountWidth-1:0] energy_count_q;
  logic [BlockCountWidth-1:0] energy_index;
  logic [EnergySumWidth-1:0] energy_sum_q;
  logic [EnergySumWidth-1:0] energy_base;
  logic energy_done_q;

  assign energy_shifted = $signed(resid_o.value[ResidWidth-1:ResidShift]);
  assign energy_sample = sat_eq(ScaledWidth'(energy_shifted));
  assign energy_square = $unsigned(SquareWidth'(energy_sample) * SquareWidth'(energy_sample));
  assign energy_index = resid_restart_q ? '0 : energy_count_q;
  assign energy_base = energy_index == '0 ? '0 : energy_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_count_q <= '0;
      energy_sum_q   <= '0;
      energy_done_q  <= 1'b0;
    end else begin
      energy_done_q <= resid_o.valid && energy_index == '1;
      if (resid_o.valid) begin
        energy_count_q <= energy_index + 1'b1;
        energy_sum_q   <= energy_base + EnergySumWidth'(energy_square);
      end
    end
  end

  always_comb begin
    energy_o.valid = energy_done_q;
    energy_o.value = energy_sum_q[EnergySumWidth-1:BlockCountWidth];
  end

  // assertions

`ifndef SYNTHESIS
  // arrival count of each held sample, kept apart from the design's own order
  longint captures_q;
  longint hold0_arrival_q;
  longint hold1_arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captures_q <= 0;
      hold0_arrival_q <= 0;
      hold1_arrival_q <= 0;
    end else if (adc_strobe_i) begin
      captures_q <= captures_q + 1;
      if (capture0) begin
        hold0_arrival_q <= captures_q;
      end else begin
        hold1_arrival_q <= captures_q;
      end
    end
  end
`endif

  `HEK_ASSERT_KNOWN(a_strobe_known, adc_strobe_i)
  `HEK_ASSERT_KNOWN(a_echo_known, echo_i.valid)
  `HEK_ASSERT_KNOWN(a_outputs_known, {sample_o.valid, resid_o.valid, eq_o.valid, energy_o.valid})
  `HEK_ASSERT(a_hold0_free, capture0 |-> !hold0_valid_q || (form && !next_phase))
  `HEK_ASSERT(
      a_oldest_first,
      form && hold0_valid_q && hold1_valid_q |-> next_phase == (hold1_arrival_q < hold0_arrival_q))
  `HEK_ASSERT(a_hold1_free, capture1 |-> !hold1_valid_q || (form && next_phase))
  `HEK_ASSERT(a_pending_bounded, pending0_q != '1 && pending1_q != '1)
  `HEK_ASSERT(a_wait_pending,
              (!hold0_wait_q || pending0_q != '0) && (!hold1_wait_q || pending1_q != '0))
  `HEK_ASSERT(a_pending_no_underflow, pending0_sum >= 0 && pending1_sum >= 0)
  `HEK_ASSERT(a_resid_sat_high,
              form && form_sum > SumWidth'(ResidMax) |=> resid_o.value == ResidMax)
  `HEK_ASSERT(a_resid_sat_low, form && form_sum < SumWidth'(ResidMin) |=> resid_o.value == ResidMin)
  `HEK_ASSERT(
      a_dc_sat_high,
      dc_track && dc_sum[DcAccWidth] != dc_sum[DcAccWidth-1] && dc_step > 0 |=> dc_q == DcMax)
  `HEK_ASSERT(
      a_dc_sat_low,
      dc_track && dc_sum[DcAccWidth] != dc_sum[DcAccWidth-1] && dc_step < 0 |=> dc_q == DcMin)
  `HEK_ASSERT(a_seed_alone, dc_seed_i.valid |-> !form && !(resid_o.valid && dc_step != '0))
  `HEK_ASSERT(a_agc_sum_no_wrap, eq_o.valid |-> agc_sum >= agc_sum_q)
  `HEK_ASSERT(a_energy_no_wrap,
              resid_o.valid |-> energy_base + EnergySumWidth'(energy_square) >= energy_base)
  `HEK_ASSERT(a_energy_one_cycle, energy_o.valid |=> !energy_o.valid)
  `HEK_ASSERT(a_buffer0_not_lost,
              buffer0_write |-> !buffer0_valid_q || buffer0_take || buffer0_stale)
  `HEK_ASSERT(a_buffer1_not_lost,
              buffer1_write |-> !buffer1_valid_q || buffer1_take || buffer1_stale)
  `HEK_COVER(c_estimate_before_sample, buffer0_write || buffer1_write)
  `HEK_COVER(c_both_estimates_buffered, buffer0_valid_q && buffer1_valid_q)
  `HEK_COVER(c_no_pass, form && no_pass)
  `HEK_COVER(c_cut_pass, cut && hold0_valid_q)
  `HEK_COVER(c_phase1_older, form && next_phase && hold0_valid_q)
  `HEK_COVER(c_agc_step, agc_adapt)

endmodule
