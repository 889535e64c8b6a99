// Testbench package: C imports, constants and helpers shared by the tests
package hek_tb_pkg;

  // channel
  import "DPI-C" function int hek_chan_init(
    input string table_path,
    input int seed
  );
  import "DPI-C" function void hek_chan_config(
    input string key,
    input real   value
  );
  import "DPI-C" function void hek_chan_cycle(
    input  int dac_strobe,
    input  int dac_symbol,
    input  int pi_step,
    input  int pi_dir,
    output int adc_strobe,
    output int adc_data
  );
  import "DPI-C" function real hek_chan_echo();
  import "DPI-C" function real hek_chan_far();
  import "DPI-C" function real hek_chan_offset();
  import "DPI-C" function real hek_chan_noise();
  import "DPI-C" function real hek_chan_far_phase();
  import "DPI-C" function int hek_chan_far_symbol(input longint k);
  import "DPI-C" function int hek_chan_pi_steps();
  import "DPI-C" function real hek_chan_echo_tap(
    input int k,
    input int latency
  );
  import "DPI-C" function real hek_chan_far_peak();
  import "DPI-C" function real hek_chan_far_peak_delay();

  // reference model
  import "DPI-C" function void hek_model_select(input int which);
  import "DPI-C" function void hek_model_reset();
  import "DPI-C" function void hek_model_cycle(
    input int adc_strobe,
    input int adc_data,
    input int pcs_symbol
  );
  import "DPI-C" function void hek_model_apb_write(
    input int addr,
    input int unsigned data
  );
  import "DPI-C" function int hek_model_apb_read(
    input int addr,
    output int unsigned data,
    output int unsigned mask
  );
  import "DPI-C" function int hek_model_pop(
    input int stream,
    output longint index,
    output longint a,
    output longint b,
    output longint c
  );
  import "DPI-C" function longint hek_model_slot();
  import "DPI-C" function int hek_model_phase();
  import "DPI-C" function int hek_model_tap(input int k);
  import "DPI-C" function int hek_model_ec_defined();
  import "DPI-C" function longint hek_model_loaded_slot();
  import "DPI-C" function int hek_model_mse();
  import "DPI-C" function int hek_model_ffe_tap(input int i);
  import "DPI-C" function int hek_model_dfe_tap(input int i);
  import "DPI-C" function int hek_model_irq();
  import "DPI-C" function int hek_model_irq_status();
  import "DPI-C" function void hek_model_truth(input real echo);
  import "DPI-C" function void hek_model_erle_start();
  import "DPI-C" function real hek_model_erle_db();
  import "DPI-C" function int hek_model_tail_gain(input int p);
  import "DPI-C" function int hek_model_tail_unit();

  // double-precision twin
  import "DPI-C" function void hek_twin_reset();
  import "DPI-C" function void hek_twin_cycle(
    input int adc_strobe,
    input int adc_data,
    input int pcs_symbol
  );
  import "DPI-C" function void hek_twin_apb_write(
    input int addr,
    input int unsigned data
  );
  import "DPI-C" function void hek_twin_truth(input real echo);
  import "DPI-C" function void hek_twin_measure_start();
  import "DPI-C" function real hek_twin_erle_db();
  import "DPI-C" function real hek_twin_snr_db();
  import "DPI-C" function real hek_twin_echo_tail_gain(input int p);

  // register offsets and stream codes, looked up in the C headers
  import "DPI-C" function int hek_dpi_const(input string name);
  import "DPI-C" function int hek_dpi_find(
    input string name,
    output int value
  );

  // model streams, in the order of the scoreboard
  typedef enum int {
    SPhase,
    SDac,
    STxReq,
    SResid,
    SEqIn,
    SFfe,
    SSlicer,
    SDecision,
    SStep,
    SEvent,
    SCount
  } tb_stream_e;

  function automatic string stream_name(tb_stream_e stream);
    case (stream)
      SPhase: return "PHASE";
      SDac: return "DAC";
      STxReq: return "TXREQ";
      SResid: return "RESID";
      SEqIn: return "EQIN";
      SFfe: return "FFE";
      SSlicer: return "SLICER";
      SDecision: return "DECISION";
      SStep: return "STEP";
      SEvent: return "EVENT";
      default: return "?";
    endcase
  endfunction

  function automatic string stream_header_name(tb_stream_e stream);
    return {"HEK_S_", stream_name(stream)};
  endfunction

  // interrupt status bits
  localparam int IrqLinkUp = 0;
  localparam int IrqLinkDown = 1;
  localparam int IrqAttemptFailed = 2;
  localparam int IrqFailed = 3;
  localparam int IrqTdrDone = 4;
  localparam int IrqTxCode = 5;
  localparam int IrqStrobeErr = 6;
  localparam int IrqCoefReady = 7;
  localparam int NumIrq = 8;

  // fields of HEK_TRAIN, HEK_CTRL, HEK_STATUS and readback
  localparam int unsigned TrainStart = 32'h1;
  localparam int unsigned TrainStop = 32'h2;
  localparam int TrainRetriesShift = 4;
  localparam int CtrlRole = 0;
  localparam int CtrlEcFreeze = 1;
  localparam int CtrlTimingFreeze = 4;
  localparam int CtrlLatencyShift = 8;
  localparam int CtrlFfeMainShift = 12;
  localparam int CoefBankShift = 8;
  localparam int CoefValid = 31;

  // fields of HEK_TAIL and their reset values, the poles of the POLE codes, and
  // k_p's fraction bits, largest LMS shift and the bits HEK_TAIL_GAIN drops
  localparam int TailPoleShift = 0;
  localparam int TailEnBit = 8;
  localparam int TailStepShift = 12;
  localparam int SpecTailPoleReset = 5;
  localparam int SpecTailStepReset = 18;
  localparam int TailGainFraction = 18;
  localparam int TailShiftMax = 18;
  localparam int TailGainReadShift = 10;
  localparam int TailPoleA[16] = '{4, 5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 8, 8, 9, 9};
  localparam int TailPoleB[16] = '{0, 6, 7, 8, 0, 7, 8, 9, 0, 8, 9, 0, 9, 0, 10, 0};

  // deterministic generator of the testbench (xorshift64*)
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(int seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD129_0F1B_3A55_6E63);
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(rng_next());
  endfunction

  function automatic longint unsigned rng_next();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform integer in lo..hi
  function automatic int rng_range(int lo, int hi);
    longint unsigned span;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'(rng_next() % span);
  endfunction

  // signed PAM3 code to a value, 2'b10 read as 0 like the block sends it
  function automatic int pam3_value(logic [1:0] code);
    case (code)
      2'b01:   return 1;
      2'b11:   return -1;
      default: return 0;
    endcase
  endfunction

  function automatic logic [1:0] pam3_code(int value);
    if (value > 0) return 2'b01;
    if (value < 0) return 2'b11;
    return 2'b00;
  endfunction

  function automatic real db10(real ratio);
    if (ratio <= 0.0) return -999.0;
    return 10.0 * $log10(ratio);
  endfunction

endpackage
