// Shared widths, types and register map of Helike-EC
package hek_pkg;

  // sizes
  localparam int unsigned AdcWidth = 12;
  localparam int unsigned WordWidth = 28;
  localparam int unsigned CoefWidth = 20;
  localparam int unsigned NumLanes = 24;
  localparam int unsigned BankDepth = 8;
  localparam int unsigned NumEcTaps = NumLanes * BankDepth;
  localparam int unsigned EcSpan = NumEcTaps / 2;
  localparam int unsigned EstWidth = 28;
  localparam int unsigned ResidWidth = 22;
  localparam int unsigned DcWidth = 20;
  localparam int unsigned EqWidth = 12;
  localparam int unsigned NumFfeTaps = 16;
  localparam int unsigned FfeWordWidth = 20;
  localparam int unsigned FfeCoefWidth = 14;
  localparam int unsigned FfeOutWidth = 14;
  localparam int unsigned NumDfeTaps = 48;
  localparam int unsigned DfeWordWidth = 16;
  localparam int unsigned SlicerWidth = 20;
  localparam int unsigned MseWidth = 20;
  localparam int unsigned EnergyWidth = 23;
  localparam int unsigned SlotIndexWidth = 16;
  localparam int unsigned LatencyWidth = 3;
  localparam int unsigned AgcCodeWidth = 6;
  localparam int unsigned TailPoleWidth = 4;
  localparam int unsigned TailStepWidth = 5;
  localparam int unsigned TailGainWidth = 16;

  // startup schedule, in slots from the first PROBE slot
  localparam int unsigned LeadInSlots = 96;
  localparam int unsigned PnPeriod = 32767;
  localparam int unsigned CorrFirstPair = 97;
  localparam int unsigned SumPassSlot = 32865;
  localparam int unsigned LoadPassSlot = 32866;
  localparam int unsigned TdrFirstSlot = 32867;
  localparam int unsigned FilterFirstSlot = 32891;

  // slicer and slot timing
  localparam int signed SlicerLevel = 8192;
  localparam int signed SlicerThreshold = 4096;
  localparam int unsigned StrobeGapMin = 4;
  localparam int unsigned StrobeGapMax = 6;
  localparam int unsigned PairGapMin = 9;
  localparam int unsigned PairGapMax = 11;
  localparam int unsigned StrobeLossCycles = 32;
  localparam int unsigned CmdWaitCycles = 12;
  localparam int unsigned PassCycles = 8;
  localparam int unsigned TxReqCycle = 1;
  localparam int unsigned DacCycle = 2;
  localparam int unsigned EnergyBlockPairs = 64;
  localparam int unsigned ActivityWindow = 256;
  localparam int unsigned ResidBlocks = 16;
  localparam int unsigned ArmBlocks = 512;
  localparam int unsigned EqHoldSymbols = 1024;
  localparam int unsigned MasterHoldSymbols = 8192;
  localparam int unsigned MasterMeasurePairs = 256;
  localparam int unsigned MasterMeasureFirst = MasterHoldSymbols - MasterMeasurePairs;
  // a slave far from the pulse peak moves its main tap at this symbol after m_c
  localparam int unsigned SlaveReloadSymbols = 4096;
  localparam int unsigned SlaveMeasureFirst = SlaveReloadSymbols - MasterMeasurePairs;
  // and only from an mse of at least 2^SlaveReloadMseBit after symbol m_c + 4092
  localparam int unsigned SlaveReloadMseBit = 14;
  // the slave's timing loop runs from this symbol after m_c
  localparam int unsigned TimingStartSymbols = 256;
  // it tracks after this many symbols in a row with the mse below GATE_THR
  localparam int unsigned TimingAcquireSymbols = 1024;
  // a loop step goes out in the first slot starting this many cycles after its pair
  localparam int unsigned TimingStepCycles = 18;
  // the master's FFE and DFE gears start where the slave's would after its own hold
  localparam int unsigned MasterGearOffset = MasterHoldSymbols - EqHoldSymbols;

  typedef logic signed [1:0] hek_sym_t;

  typedef enum logic [3:0] {
    PhIdle = 4'd0,
    PhQuiet = 4'd1,
    PhProbe = 4'd2,
    PhCorrelate = 4'd3,
    PhLoad = 4'd4,
    PhConverge = 4'd5,
    PhData = 4'd6,
    PhBackoff = 4'd7,
    PhFail = 4'd8,
    PhHold = 4'd9
  } hek_phase_e;

  // states of a slave's QUIET phase
  typedef enum logic [1:0] {
    SlaveSeekQuiet = 2'd0,
    SlaveSeekLoud = 2'd1,
    SlaveRun = 2'd2,
    SlaveArmed = 2'd3
  } hek_slave_quiet_e;

  typedef enum logic [2:0] {
    CauseNone = 3'd0,
    CauseBusy = 3'd1,
    CauseResidual = 3'd2,
    CauseClip = 3'd3,
    CauseTimeout = 3'd4,
    CauseStrobeLoss = 3'd5,
    CauseSpacing = 3'd6,
    CauseLinkLoss = 3'd7
  } hek_cause_e;

  typedef enum logic [1:0] {
    BankEc   = 2'd0,
    BankFfe  = 2'd1,
    BankDfe  = 2'd2,
    BankNone = 2'd3
  } hek_bank_e;

  // slot timing, from hek_probe to every unit
  typedef struct packed {
    logic strobe;
    logic phase;
    logic slot_start;
    logic [3:0] slot_cycle;
  } hek_slot_t;

  // attempt control, from hek_probe; fields are stable from slot cycle 0
  typedef struct packed {
    hek_phase_e phase;
    logic attempt_start;
    logic converge_start;
    logic energy_restart;
    logic quiet_entry;
    logic [SlotIndexWidth-1:0] slot_index;
    logic [LatencyWidth-1:0] conv_latency;
    logic role;
  } hek_ctl_t;

  // raw ADC sample with the phase of its pair's slot
  typedef struct packed {
    logic valid;
    logic phase;
    logic clip;
    hek_phase_e pair_phase;
    logic signed [AdcWidth-1:0] data;
  } hek_sample_t;

  // per-phase echo estimate from hek_lanes
  typedef struct packed {
    logic valid;
    logic phase;
    logic signed [EstWidth-1:0] value;
  } hek_echo_t;

  // residual at the subtraction point, Q.8 ADC LSB
  typedef struct packed {
    logic valid;
    logic phase;
    hek_phase_e pair_phase;
    logic signed [ResidWidth-1:0] value;
  } hek_resid_t;

  // AGC output to the FFE, CONVERGE and DATA pairs only; data marks a DATA pair
  typedef struct packed {
    logic valid;
    logic phase;
    logic data;
    logic signed [EqWidth-1:0] value;
  } hek_rsample_t;

  // TX symbol of the slot, valid in slot cycle 2
  typedef struct packed {
    logic valid;
    hek_sym_t symbol;
  } hek_tx_t;

  typedef struct packed {
    logic valid;
    logic [EnergyWidth-1:0] value;
  } hek_energy_t;

  typedef struct packed {
    logic valid;
    logic signed [DcWidth-1:0] value;
  } hek_dc_seed_t;

  // reloaded marks a slave whose FFE moved its main tap in this attempt, and restart the
  // symbol whose pass made that move, after which the DFE taps start again from zero
  typedef struct packed {
    logic valid;
    logic data;
    logic reloaded;
    logic restart;
    logic signed [FfeOutWidth-1:0] value;
  } hek_ffe_out_t;

  typedef struct packed {
    logic valid;
    logic data;
    logic signed [SlicerWidth-1:0] q;
    hek_sym_t d;
    logic signed [SlicerWidth-1:0] err;
  } hek_slicer_t;

  // per-symbol equalizer status, from hek_dfe to hek_probe; window_end marks the last
  // symbol of an activity window
  typedef struct packed {
    logic valid;
    logic data;
    logic good;
    logic loss;
    logic window_end;
  } hek_eq_status_t;

  // EC status, from hek_ecctl to hek_probe and hek_regs
  typedef struct packed {
    logic clip_over;
    logic loaded;
    logic tdr_done;
    logic [7:0] tdr_lag;
    logic signed [CoefWidth-1:0] tdr_amplitude;
  } hek_ec_status_t;

  typedef struct packed {
    logic [3:0] dur;
    logic [3:0] shift;
  } hek_gear_t;

  typedef struct packed {
    hek_gear_t g2;
    hek_gear_t g1;
    hek_gear_t g0;
  } hek_gears_t;

  // coefficient readback
  typedef struct packed {
    logic start;
    hek_bank_e bank;
    logic [7:0] index;
  } hek_coef_req_t;

  typedef struct packed {
    logic valid;
    logic signed [CoefWidth-1:0] data;
  } hek_coef_rsp_t;

  // echo tail gains for readback, k_1 above k_0
  typedef struct packed {
    logic signed [TailGainWidth-1:0] k1;
    logic signed [TailGainWidth-1:0] k0;
  } hek_tail_gain_t;

  // configuration, from hek_regs
  typedef struct packed {
    logic role;
    logic ec_freeze;
    logic ffe_freeze;
    logic dfe_freeze;
    logic timing_freeze;
    logic [LatencyWidth-1:0] conv_latency;
    logic [3:0] ffe_main;
    logic [1:0] retries;
    logic [7:0] tdr_start;
    logic [15:0] quiet_thr;
    logic [7:0] quiet_blocks;
    logic [7:0] quiet_timeout;
    logic [15:0] resid_thr;
    logic [3:0] settle_exp;
    logic [3:0] check_shift;
    logic [15:0] clip_limit;
    logic [7:0] conv_timeout;
    logic [3:0] hold_exp;
    logic [7:0] act_min;
    logic [15:0] data_thr;
    logic [15:0] loss_thr;
    logic [15:0] backoff_seed;
    logic [2:0] backoff_width;
    logic [7:0] backoff_unit;
    hek_gears_t ec_gears;
    logic tail_en;
    logic [TailPoleWidth-1:0] tail_pole;
    logic [TailStepWidth-1:0] tail_step;
    hek_gears_t ffe_gears;
    hek_gears_t dfe_gears;
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    logic [AgcCodeWidth-1:0] agc_init;
    logic [7:0] agc_blocks;
    logic [9:0] agc_target;
    logic [14:0] pn_seed;
    logic [3:0] dc_shift;
    logic [9:0] peer_blocks;
    logic [3:0] peer_timeout;
    logic [7:0] slave_quiet;
    logic [15:0] gate_thr;
    logic [7:0] gate_windows;
  } hek_cfg_t;

  // one-cycle commands from hek_regs
  typedef struct packed {
    logic start;
    logic stop;
    logic seed_load;
    logic step;
    logic step_dir;
  } hek_cmd_t;

  // status bits and events gathered for hek_regs
  typedef struct packed {
    hek_phase_e phase;
    logic [1:0] retries_left;
    hek_cause_e cause;
    logic gate_expired;
  } hek_train_status_t;

  typedef struct packed {
    logic coef_ready;
    logic strobe_err;
    logic tx_code;
    logic tdr_done;
    logic failed;
    logic attempt_failed;
    logic link_down;
    logic link_up;
  } hek_irq_t;

  // register map, byte offsets
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegCtrl = 8'h04;
  localparam logic [7:0] RegTrain = 8'h08;
  localparam logic [7:0] RegStatus = 8'h0C;
  localparam logic [7:0] RegIrqStatus = 8'h10;
  localparam logic [7:0] RegIrqEnable = 8'h14;
  localparam logic [7:0] RegTdr = 8'h18;
  localparam logic [7:0] RegTdrStart = 8'h1C;
  localparam logic [7:0] RegQuiet = 8'h20;
  localparam logic [7:0] RegResid = 8'h24;
  localparam logic [7:0] RegClip = 8'h28;
  localparam logic [7:0] RegConverge = 8'h2C;
  localparam logic [7:0] RegMseThr = 8'h30;
  localparam logic [7:0] RegBackoff = 8'h34;
  localparam logic [7:0] RegEcGear = 8'h38;
  localparam logic [7:0] RegFfeGear = 8'h3C;
  localparam logic [7:0] RegDfeGear = 8'h40;
  localparam logic [7:0] RegTiming = 8'h44;
  localparam logic [7:0] RegStep = 8'h48;
  localparam logic [7:0] RegAgc = 8'h4C;
  localparam logic [7:0] RegAgcDc = 8'h50;
  localparam logic [7:0] RegMse = 8'h54;
  localparam logic [7:0] RegPnSeed = 8'h58;
  localparam logic [7:0] RegCoefSel = 8'h5C;
  localparam logic [7:0] RegCoefData = 8'h60;
  localparam logic [7:0] RegDcCfg = 8'h64;
  localparam logic [7:0] RegPeer = 8'h68;
  localparam logic [7:0] RegDataGate = 8'h6C;
  localparam logic [7:0] RegTail = 8'h70;
  localparam logic [7:0] RegTailGain = 8'h74;

  localparam logic [31:0] IdValue = 32'h4845_4B01;

  // reset values
  localparam hek_gears_t EcGearsReset = '{g2: 8'h0D, g1: 8'hCC, g0: 8'hAB};
  localparam hek_gears_t FfeGearsReset = '{g2: 8'h06, g1: 8'hC4, g0: 8'hA2};
  localparam hek_gears_t DfeGearsReset = '{g2: 8'h06, g1: 8'hC4, g0: 8'hA2};
  localparam logic [TailPoleWidth-1:0] TailPoleReset = 4'd5;
  localparam logic [TailStepWidth-1:0] TailStepReset = 5'd18;

  localparam hek_cfg_t CfgReset = '{
      role: 1'b0,
      ec_freeze: 1'b0,
      ffe_freeze: 1'b0,
      dfe_freeze: 1'b0,
      timing_freeze: 1'b0,
      conv_latency: 3'd1,
      ffe_main: 4'd3,
      retries: 2'd3,
      tdr_start: 8'd8,
      quiet_thr: 16'd16,
      quiet_blocks: 8'd8,
      quiet_timeout: 8'd64,
      resid_thr: 16'd64,
      settle_exp: 4'd10,
      check_shift: 4'd7,
      clip_limit: 16'd16,
      conv_timeout: 8'd48,
      hold_exp: 4'd10,
      act_min: 8'd64,
      data_thr: 16'd4096,
      loss_thr: 16'd16384,
      backoff_seed: 16'hACE1,
      backoff_width: 3'd4,
      backoff_unit: 8'd64,
      ec_gears: EcGearsReset,
      tail_en: 1'b1,
      tail_pole: TailPoleReset,
      tail_step: TailStepReset,
      ffe_gears: FfeGearsReset,
      dfe_gears: DfeGearsReset,
      kp_shift: 4'd3,
      ki_shift: 4'd13,
      agc_init: 6'd16,
      agc_blocks: 8'd64,
      agc_target: 10'd500,
      pn_seed: 15'h0089,
      dc_shift: 4'd14,
      peer_blocks: 10'd548,
      peer_timeout: 4'd4,
      slave_quiet: 8'd32,
      gate_thr: 16'd439,
      gate_windows: 8'd128
  };

  // gear of a pair counted from the first CONVERGE slot
  localparam int unsigned GearAgeWidth = 17;

  // The age is below 2^DUR0 when no bit from DUR0 up is set. Otherwise age - 2^DUR0, which
  // flips the bits from DUR0 up to the lowest set one, is checked against 2^DUR1 the same way.
  // These masks and the borrow chain are smaller than an adder and two comparators.
  function automatic logic [3:0] gear_shift(hek_gears_t gears, logic [GearAgeWidth-1:0] age);
    logic [GearAgeWidth-1:0] from_first;
    logic [GearAgeWidth-1:0] from_second;
    logic [GearAgeWidth-1:0] rest;
    logic borrow;
    for (int unsigned index = 0; index < GearAgeWidth; index++) begin
      from_first[index]  = index >= gears.g0.dur;
      from_second[index] = index >= gears.g1.dur;
    end
    borrow = 1'b0;
    for (int unsigned index = 0; index < GearAgeWidth; index++) begin
      rest[index] = age[index] ^ (from_first[index] && !borrow);
      borrow = borrow || (from_first[index] && age[index]);
    end
    if ((age & from_first) == '0) begin
      return gears.g0.shift;
    end
    if ((rest & from_second) == '0) begin
      return gears.g1.shift;
    end
    return gears.g2.shift;
  endfunction

  // what the FFE and DFE take off their symbol count before the gear lookup, by role and
  // by whether a slave has reloaded its FFE; their hold ends EqHoldSymbols later
  function automatic logic [GearAgeWidth-1:0] gear_age_offset(logic role, logic reloaded);
    if (!role) begin
      return GearAgeWidth'(MasterGearOffset);
    end
    return reloaded ? GearAgeWidth'(SlaveReloadSymbols) : '0;
  endfunction

  // first pair of the main tap measurement, by role
  function automatic logic [GearAgeWidth-1:0] measure_first(logic role);
    return role ? GearAgeWidth'(SlaveMeasureFirst) : GearAgeWidth'(MasterMeasureFirst);
  endfunction

  // from hek_ffe to hek_timing: a term of the main tap's phase measurement, value plus
  // carry, which the loop's integrator adder sums in a cycle it has free
  typedef struct packed {
    logic valid;
    logic carry;
    logic signed [EqWidth-1:0] value;
  } hek_measure_t;

  // The echo tail borrows the FFE's two multipliers from PROBE to LOAD. Each product
  // is a[i] * b[i], and the FFE returns their sum a cycle after a valid request.
  // The sum then holds until the next request, because the FFE runs no pass while
  // it lends the multipliers, and the tail reads it a few cycles late.
  typedef struct packed {
    logic valid;
    logic signed [FfeCoefWidth-1:0] a1;
    logic signed [EqWidth-1:0] b1;
    logic signed [FfeCoefWidth-1:0] a0;
    logic signed [EqWidth-1:0] b0;
  } hek_mul_req_t;

  localparam int unsigned MulSumWidth = FfeCoefWidth + EqWidth + 1;

endpackage
