// Per-cycle monitor: channel loop, model in lockstep, scoreboard and port checks

typedef struct {
  longint index;
  longint a;
  longint b;
  longint c;
  longint cycle;
  longint slot;
} sb_item_t;

typedef struct {
  longint pair;
  int phase;
  int y;
  real echo;
  real offset;
  bit truth;
  bit pushed;
  int push;
} tb_sample_t;

// An ERLE window over the pairs first..last counted from probe start
typedef struct {
  bit armed;
  bit done;
  longint first;
  longint last;
  real echo_energy;
  real error_energy;
  longint samples;
  real model_db;
  real twin_db;
  longint unsigned line_hash;
  longint line_samples;
} tb_erle_t;

localparam int StreamLagCycles = 4000;
localparam int ContextLines = 5;
localparam int SyncLength = 48;

// debugging aid: one line per cycle in the window trace_first..trace_last
longint trace_first = -1;
longint trace_last = -1;

// model and DUT streams
sb_item_t expected_q[SCount][$];
sb_item_t observed_q[SCount][$];
int stream_code[SCount];
longint matched[SCount];
int mismatches;
int model_events[NumIrq];
bit model_running;
bit keep_going;

// A test may also hold the block's phase steps to the model's slots, and keep
// every step of both by slot (the direction, and the block's slot cycle)
bit step_slot_check;
bit step_log_on;
int block_step_dir[longint];
int block_step_cycle[longint];
int model_step_dir[longint];

// slot tracking from the strobes the block sees
longint slot_now;
longint attempt_now;
int slot_cycle;
int strobe_phase;
bit pair_closed;
bit slot_valid;
hek_phase_e prev_phase;
hek_phase_e slot_phase;
hek_phase_e last_slot_phase;
longint last_strobe_cycle;
longint last_pair_cycle;
int gap_seen[16];
int pair_gap_seen[16];
int pair_gap_filter[16];
longint slots_in_phase[16];

// every change of the phase probe point, in order
int phase_log[$];
longint phase_log_cycle[$];

// APB monitor
bit apb_armed;
int apb_access_cycles;
bit apb_trace;
int orphan_accesses;
int read_checks;
// reads of HEK_TAIL_GAIN that the model predicted in every bit, by the model's phase
int tail_gain_exact[16];
longint last_write_cycle;
bit irq_previous;
longint irq_rise_cycle;

// sample presented to the block in this cycle and its truth
real present_echo;
real present_offset;
bit present_truth;

// A test can hold the sign of the residual: every sample of a CONVERGE or DATA
// pair then gets tail_push_lsb times the sign of the model's u for that pair.
// tail_sigma keeps sgn(res) * sgn(push) by pair and phase (index 2n + p).
int tail_push_lsb;
bit present_pushed;
int present_push;
int tail_sigma[longint];
longint tail_push_against;
tb_sample_t sample_q[$];
int resid_phase_errors;

// The far end launches on a grid referenced to the block's phase-0 instants, set
// again after reset and at every QUIET entry, like a slave locked to our clock.
// Without this the reset length, or a pairing shifted by a strobe fault, would
// decide which T/2 phase carries the far end's main tap (see cable_ffe_main).
localparam real FarLeadSymbols = 0.05;
bit far_align_pending;
real far_lead = FarLeadSymbols;
real far_phase_now;
longint chan_instants;

// the channel's far-end phase at the latest phase-0 sample the block took, and its pair
real present_far_phase;
real phase0_far_phase;
longint phase0_pair = -1;

// A test may keep the block's phase steps from the channel for a while, so
// that the strobes hold their spacing; the steps still count at the port.
bit chan_steps_held;

// strobe faults
int extra_countdown;
int early_countdown;
bit early_suppress;
int last_adc_data;

// transmit bookkeeping
logic [1:0] taken_q[$];
bit request_previous;
longint symbols_taken;
longint symbols_sent;
int bad_codes_taken;
bit dac_previous;
bit txreq_previous;
bit rxvalid_previous;
bit step_previous;

// decisions against the far end
bit far_check_on;
int sync_buffer[$];
bit far_synced;
longint far_offset;
longint far_decisions;
longint far_errors;
longint far_syncs;
longint decisions_total;

// slicer SNR over DATA symbols
bit snr_on;
real snr_error_sum;
longint snr_count;

// ERLE windows
tb_erle_t erle[2];

// A test may open the channel again with the same seed (channel_replay) and
// run a second pass on exactly the same line: the channel's time then starts
// again at cycle chan_epoch, and adc_hash covers every ADC sample since.
longint chan_epoch;
bit replay_request;
longint unsigned adc_hash;
longint adc_hash_samples;

// index of the far-end symbol launched about now; the far end counts from the channel's time 0
function automatic longint far_symbol_now();
  return longint'(real'((cycle - chan_epoch) / 10) * (1.0 + 1.0e-6 * ppm));
endfunction

// load pulse
longint loaded_attempt_slot;
int loaded_pulses;

function automatic void scoreboard_init();
  for (int s = 0; s < int'(SCount); s++) begin
    stream_code[s] = hek_dpi_const(stream_header_name(tb_stream_e'(s)));
  end
  attempt_now = -1;
  attempt_slot = -1;
  loaded_attempt_slot = -1;
  prev_phase = PhIdle;
  slot_phase = PhIdle;
  last_slot_phase = PhIdle;
endfunction

function automatic void flush_streams();
  for (int s = 0; s < int'(SCount); s++) begin
    expected_q[s].delete();
    observed_q[s].delete();
  end
  sample_q.delete();
  taken_q.delete();
  sync_buffer.delete();
  far_synced = 1'b0;
endfunction

function automatic void report_mismatch(tb_stream_e stream, string what, sb_item_t exp_item,
                                        sb_item_t got_item);
  mismatches++;
  errors++;
  if (mismatches <= ContextLines + 1) begin
    $display(
        "MISMATCH seed=%0d cycle=%0d slot=%0d stream=%s %s: expected index %0d (%0d, %0d, %0d) got index %0d (%0d, %0d, %0d)",
        seed, cycle, slot_now, stream_name(stream), what, exp_item.index, exp_item.a, exp_item.b,
        exp_item.c, got_item.index, got_item.a, got_item.b, got_item.c);
  end
endfunction

function automatic bit items_equal(tb_stream_e stream, sb_item_t exp_item, sb_item_t got_item);
  case (stream)
    SPhase, SDac: return exp_item.a == got_item.a;
    SStep:
    return exp_item.a == got_item.a && (!step_slot_check || exp_item.index == got_item.index);
    STxReq: return 1'b1;
    SResid, SEqIn: return exp_item.a == got_item.a && exp_item.b == got_item.b;
    SFfe, SDecision: return exp_item.b == got_item.b;
    SSlicer:
    return exp_item.a == got_item.a && exp_item.b == got_item.b && exp_item.c == got_item.c;
    default: return 1'b1;
  endcase
endfunction

function automatic void observe(tb_stream_e stream, longint index, longint a, longint b, longint c);
  sb_item_t item;
  item.index = index;
  item.a = a;
  item.b = b;
  item.c = c;
  item.cycle = cycle;
  item.slot = slot_now;
  observed_q[stream].push_back(item);
endfunction

function automatic void pop_model();
  longint   index;
  longint   a;
  longint   b;
  longint   c;
  sb_item_t item;
  for (int s = 0; s < int'(SCount); s++) begin
    while (hek_model_pop(
        stream_code[s], index, a, b, c
    ) != 0) begin
      item.index = index;
      item.a = a;
      item.b = b;
      item.c = c;
      item.cycle = cycle;
      item.slot = slot_now;
      if (cycle >= trace_first && cycle <= trace_last) begin
        $display("TRACE cycle %0d model %s index %0d (%0d, %0d, %0d)", cycle, stream_name(
                 tb_stream_e'(s)), index, a, b, c);
      end
      if (tb_stream_e'(s) == SStep && step_log_on) model_step_dir[index] = int'(a);
      if (tb_stream_e'(s) == SEvent) begin
        if (a >= 0 && a < longint'(NumIrq)) model_events[int'(a)]++;
      end else begin
        expected_q[s].push_back(item);
      end
    end
  end
endfunction

function automatic void match_streams();
  sb_item_t empty_item;
  empty_item = '{default: -1};
  for (int s = 0; s < int'(SCount); s++) begin
    while (expected_q[s].size() > 0 && observed_q[s].size() > 0) begin
      if (!items_equal(tb_stream_e'(s), expected_q[s][0], observed_q[s][0])) begin
        report_mismatch(tb_stream_e'(s), "differs", expected_q[s][0], observed_q[s][0]);
      end
      matched[s]++;
      void'(expected_q[s].pop_front());
      void'(observed_q[s].pop_front());
    end
    if (expected_q[s].size() > 0 && cycle - expected_q[s][0].cycle > longint'(StreamLagCycles)) begin
      report_mismatch(tb_stream_e'(s), "missing from the block", expected_q[s][0], empty_item);
      void'(expected_q[s].pop_front());
    end
    if (observed_q[s].size() > 0 && cycle - observed_q[s][0].cycle > longint'(StreamLagCycles)) begin
      report_mismatch(tb_stream_e'(s), "not expected by the model", empty_item, observed_q[s][0]);
      void'(observed_q[s].pop_front());
    end
  end
  if (mismatches > ContextLines && !keep_going) finish_test("stopped after the first mismatches");
endfunction

// Before a cycle is fed to it, the model holds the state of that cycle: the
// phase and the interrupt output are compared every cycle. Status bits the
// model cannot time exactly (readback and TDR completion) only bound irq_o.
function automatic void check_model_state();
  sb_item_t exp_item;
  sb_item_t got_item;
  int unsigned status;
  int unsigned status_known;
  int unsigned enable;
  int unsigned enable_known;
  bit must_be_high;
  bit must_be_low;
  exp_item = '{default: 0};
  got_item = '{default: 0};
  exp_item.index = cycle;
  got_item.index = cycle;
  exp_item.a = longint'(hek_model_phase());
  got_item.a = longint'(dut.phase);
  if (exp_item.a != got_item.a) report_mismatch(SPhase, "in this cycle", exp_item, got_item);
  void'(hek_model_apb_read(addr_irq_status, status, status_known));
  void'(hek_model_apb_read(addr_irq_enable, enable, enable_known));
  must_be_high = (status & status_known & enable) != 0;
  must_be_low  = !must_be_high && (~status_known & enable) == 0;
  if ((must_be_high && !irq) || (must_be_low && irq)) begin
    exp_item.a = longint'(must_be_high);
    exp_item.b = longint'(status);
    exp_item.c = longint'(status_known);
    got_item.a = longint'(irq);
    report_mismatch(SEvent, "irq_o in this cycle", exp_item, got_item);
  end
endfunction

// the slot tracking follows the strobes exactly as the block sees them
function automatic void track_slot();
  hek_phase_e phase;
  phase = hek_phase_e'(dut.phase);
  if (phase == PhQuiet && prev_phase != PhQuiet) begin
    strobe_phase = 0;
    far_align_pending = 1'b1;
  end
  if (pair_closed) begin
    if (slot_valid) begin
      last_slot_phase = slot_phase;
    end
    slot_now++;
    slot_cycle = 0;
    slot_valid = 1'b1;
    slot_phase = phase;
    if (phase == PhProbe && last_slot_phase != PhProbe) attempt_now = 0;
    else if (attempt_now >= 0) attempt_now++;
    slots_in_phase[int'(phase)]++;
    observe(SPhase, slot_now, longint'(phase), 0, 0);
  end else begin
    slot_cycle++;
  end
  pair_closed = 1'b0;
endfunction

function automatic void capture_strobe();
  tb_sample_t sample;
  int gap;
  gap = int'(cycle - last_strobe_cycle);
  if (last_strobe_cycle > 0 && gap < 16) gap_seen[gap]++;
  last_strobe_cycle = cycle;
  sample.pair = attempt_now;
  sample.phase = strobe_phase;
  sample.y = int'($signed(adc_data));
  sample.echo = present_echo;
  sample.offset = present_offset;
  sample.truth = present_truth;
  sample.pushed = present_pushed;
  sample.push = present_push;
  sample_q.push_back(sample);
  if (strobe_phase == 0) begin
    phase0_far_phase = present_far_phase;
    phase0_pair = attempt_now;
  end
  if (strobe_phase == 1) begin
    gap = int'(cycle - last_pair_cycle);
    if (last_pair_cycle > 0 && gap < 16) begin
      pair_gap_seen[gap]++;
      if (slot_phase inside {PhLoad, PhHold, PhConverge, PhData}) begin
        pair_gap_filter[gap]++;
      end
    end
    last_pair_cycle = cycle;
    pair_closed = 1'b1;
  end
  strobe_phase = 1 - strobe_phase;
endfunction

function automatic void erle_arm(int window, longint first, longint last);
  erle[window] = '{default: 0};
  erle[window].armed = 1'b1;
  erle[window].first = first;
  erle[window].last = last;
endfunction

function automatic void erle_feed(int window, tb_sample_t sample, longint resid);
  real estimate;
  real error;
  if (!erle[window].armed || erle[window].done || !sample.truth) return;
  if (sample.pair < erle[window].first || sample.pair > erle[window].last) return;
  estimate = real'(sample.y) - real'(resid) / 256.0;
  error = sample.echo + sample.offset - estimate;
  erle[window].echo_energy += sample.echo * sample.echo;
  erle[window].error_energy += error * error;
  erle[window].samples++;
  if (sample.pair == erle[window].last && sample.phase == 1) begin
    erle[window].done = 1'b1;
    erle[window].line_hash = adc_hash;
    erle[window].line_samples = adc_hash_samples;
  end
endfunction

function automatic real erle_db(int window);
  return db10(erle[window].echo_energy / erle[window].error_energy);
endfunction

// model and twin ERLE use the same window, marked at the strobe that feeds them
function automatic void erle_truth_marks(bit at_start, int phase);
  for (int w = 0; w < 2; w++) begin
    if (!erle[w].armed) continue;
    if (at_start && attempt_now == erle[w].first && phase == 0) begin
      hek_model_erle_start();
      hek_twin_measure_start();
    end
    if (!at_start && attempt_now == erle[w].last && phase == 1) begin
      erle[w].model_db = hek_model_erle_db();
      erle[w].twin_db  = hek_twin_erle_db();
    end
  end
endfunction

// Decisions are checked against the far-end symbols. The offset between the
// two is found once at DATA entry from the first decisions and then held.
function automatic void check_decision(int value);
  longint newest;
  bit found;
  decisions_total++;
  if (!far_check_on) return;
  if (!far_synced) begin
    sync_buffer.push_back(value);
    if (sync_buffer.size() < SyncLength) return;
    newest = far_symbol_now() + 16;
    found  = 1'b0;
    for (longint offset = newest; offset >= 0 && offset > newest - 20_000 && !found; offset--) begin
      found = 1'b1;
      foreach (sync_buffer[i]) begin
        if (hek_chan_far_symbol(offset + longint'(i)) != sync_buffer[i]) begin
          found = 1'b0;
          break;
        end
      end
      if (found) far_offset = offset;
    end
    if (!found) begin
      tb_error("the first decisions in DATA match no stretch of far-end symbols");
      far_errors += longint'(SyncLength);
    end
    far_synced = 1'b1;
    far_syncs++;
    far_decisions = longint'(SyncLength);
    sync_buffer.delete();
    return;
  end
  if (hek_chan_far_symbol(far_offset + far_decisions) != value) far_errors++;
  far_decisions++;
endfunction

// The per-cycle checks below build their messages only when they fail, and the
// cast to bit makes an unknown condition fail, as in tb_check.
function automatic void check_ports_in_reset();
  if (!bit'(!dac_strobe && dac_symbol == 0 && !pcs_tx_req && !pcs_rx_valid &&
            pcs_rx_symbol == 0 && !pi_step && !pi_dir && prdata == 0 && !pready && !pslverr &&
            !irq)) begin
    tb_error("an output is not zero during reset");
  end
endfunction

function automatic void check_ports();
  hek_phase_e phase;
  phase = hek_phase_e'(dut.phase);
  if (!bit'(!$isunknown(
          {
            dac_strobe,
            dac_symbol,
            pcs_tx_req,
            pcs_rx_valid,
            pcs_rx_symbol,
            pi_step,
            pi_dir,
            pready,
            pslverr,
            irq
          }
      ))) begin
    tb_error("an output is unknown");
  end
  if (!bit'(dac_symbol != 2'b10)) tb_error("dac_symbol_o carries the code 2'b10");
  if (!bit'(pcs_rx_symbol != 2'b10)) tb_error("pcs_rx_symbol_o carries the code 2'b10");
  if (!bit'(!(dac_strobe && dac_previous))) tb_error("dac_strobe_o longer than one cycle");
  if (!bit'(!(pcs_tx_req && txreq_previous))) tb_error("pcs_tx_req_o longer than one cycle");
  if (!bit'(!(pcs_rx_valid && rxvalid_previous))) tb_error("pcs_rx_valid_o longer than one cycle");
  if (!bit'(!(pi_step && step_previous))) tb_error("pi_step_o longer than one cycle");
  if (!bit'(!pcs_tx_req || phase == PhConverge || phase == PhData)) begin
    tb_error($sformatf("pcs_tx_req_o in phase %0d", phase));
  end
  if (!bit'(!pcs_rx_valid || phase == PhData)) begin
    tb_error($sformatf("pcs_rx_valid_o in phase %0d", phase));
  end
  if (slot_valid) begin
    if (!bit'(!pcs_tx_req || slot_cycle == TxReqCycle)) begin
      tb_error($sformatf("pcs_tx_req_o in slot cycle %0d", slot_cycle));
    end
    if (!bit'(!dac_strobe || slot_cycle == DacCycle)) begin
      tb_error($sformatf("dac_strobe_o in slot cycle %0d", slot_cycle));
    end
    if (!bit'(!pi_step || slot_cycle == DacCycle)) begin
      tb_error($sformatf("pi_step_o in slot cycle %0d", slot_cycle));
    end
  end
  if (irq && !irq_previous) irq_rise_cycle = cycle;
  irq_previous = irq;
  dac_previous = dac_strobe;
  txreq_previous = pcs_tx_req;
  rxvalid_previous = pcs_rx_valid;
  step_previous = pi_step;
endfunction

// APB protocol and the model's view of every completed transfer
function automatic void check_apb();
  bit access;
  int unsigned exp_data;
  int unsigned exp_mask;
  int exp_ok;
  int index;
  int addr;
  access = psel && penable;
  addr   = int'(paddr) & 32'hFC;
  if (apb_trace && access && pready) begin
    $display("APB cycle %0d %s 0x%02x data 0x%08x%s", cycle, pwrite ? "write" : "read ", addr,
             pwrite ? pwdata : prdata, pslverr ? " pslverr" : "");
  end
  if (!bit'(!pslverr || pready)) tb_error("pslverr_o without pready_o");
  if (!bit'(prdata == 0 || (access && pready && !pwrite))) begin
    tb_error("prdata_o not zero outside a read");
  end
  if (!access) begin
    if (!bit'(!pready)) tb_error("pready_o outside an access phase");
  end else if (!apb_armed) begin
    orphan_accesses++;
    if (!bit'(pready && pslverr)) begin
      tb_error("an access without setup did not end at once with pslverr_o");
    end
  end else begin
    apb_access_cycles++;
    if (apb_access_cycles == 1) begin
      if (!bit'(!pready)) tb_error("pready_o in the first access cycle");
    end else if (!bit'(pready)) begin
      tb_error("no pready_o in the second access cycle");
    end
    if (pready && pwrite) begin
      if (!bit'(pslverr == access_error(addr, 1'b1))) begin
        tb_error($sformatf("write of 0x%02x: pslverr %0d against the register map", addr, pslverr));
      end
      last_write_cycle = cycle;
      if (!pslverr) begin
        hek_model_apb_write(addr, pwdata);
        hek_twin_apb_write(addr, pwdata);
      end
    end
    if (pready && !pwrite) begin
      exp_ok = hek_model_apb_read(addr, exp_data, exp_mask);
      read_checks++;
      if (!bit'(pslverr == (exp_ok == 0))) begin
        tb_error($sformatf("read of 0x%02x: pslverr %0d, model %0d", addr, pslverr, exp_ok == 0));
      end
      if (!bit'(pslverr == access_error(addr, 1'b0))) begin
        tb_error($sformatf("read of 0x%02x: pslverr %0d against the register map", addr, pslverr));
      end
      if (!pslverr) begin
        if (!bit'((prdata & exp_mask) == (exp_data & exp_mask))) begin
          tb_error($sformatf(
                   "read of 0x%02x: 0x%08x, model 0x%08x under mask 0x%08x",
                   addr,
                   prdata,
                   exp_data,
                   exp_mask
                   ));
        end
        if (addr == addr_tail_gain && exp_mask == 32'hFFFF_FFFF && prdata == exp_data) begin
          tail_gain_exact[hek_model_phase()]++;
        end
        index = reg_index(addr);
        if (index >= 0) begin
          if (!bit'((prdata & ~regs[index].read_mask) == 0)) begin
            tb_error($sformatf("read of %s: unused bits set in 0x%08x", regs[index].name, prdata));
          end
        end
      end
    end
  end
  if (psel && !penable) begin
    apb_armed = 1'b1;
    apb_access_cycles = 0;
  end else if (!(access && !pready)) begin
    apb_armed = 1'b0;
  end
endfunction

function automatic void observe_block();
  tb_sample_t sample;
  hek_phase_e phase;
  phase = hek_phase_e'(dut.phase);
  if (dac_strobe) begin
    observe(SDac, slot_now, longint'(pam3_value(dac_symbol)), 0, 0);
    symbols_sent++;
    if (request_previous) begin
      if (!bit'(taken_q.size() > 0 && pam3_code(pam3_value(taken_q[0])) == dac_symbol)) begin
        tb_error("the DAC symbol is not the PCS symbol taken in this slot");
      end
      if (taken_q.size() > 0) void'(taken_q.pop_front());
    end else begin
      if (!bit'(slot_phase != PhConverge && slot_phase != PhData)) begin
        tb_error("a CONVERGE or DATA slot sent a symbol that was not taken from the PCS");
      end
    end
  end else if (request_previous) begin
    tb_error("a PCS symbol was taken and not sent in the next cycle");
    if (taken_q.size() > 0) void'(taken_q.pop_front());
  end
  if (pcs_tx_req) observe(STxReq, slot_now, 0, 0, 0);
  if (dut.residual.valid) begin
    observe(SResid, 0, longint'(dut.residual.phase), longint'($signed(dut.residual.value)), 0);
    if (sample_q.size() == 0) begin
      tb_error("a residual came out with no sample in");
    end else begin
      sample = sample_q.pop_front();
      if (sample.phase != int'(dut.residual.phase)) resid_phase_errors++;
      for (int w = 0; w < 2; w++) erle_feed(w, sample, longint'($signed(dut.residual.value)));
      if (sample.pushed) note_push(sample, longint'($signed(dut.residual.value)));
    end
  end
  if (dut.eq_in.valid) begin
    observe(SEqIn, 0, longint'(dut.eq_in.phase), longint'($signed(dut.eq_in.value)), 0);
  end
  if (dut.ffe_out.valid) observe(SFfe, 0, 0, longint'($signed(dut.ffe_out.value)), 0);
  if (dut.slicer.valid) begin
    observe(SSlicer, 0, longint'($signed(dut.slicer.q)), longint'($signed(dut.slicer.d)),
            longint'($signed(dut.slicer.err)));
    if (snr_on && dut.slicer.data) begin
      snr_error_sum += real'($signed(dut.slicer.err)) * real'($signed(dut.slicer.err));
      snr_count++;
    end
  end
  if (pcs_rx_valid) begin
    observe(SDecision, 0, 0, longint'(pam3_value(pcs_rx_symbol)), 0);
    check_decision(pam3_value(pcs_rx_symbol));
  end
  if (pi_step) begin
    observe(SStep, slot_now, longint'(pi_dir), 0, 0);
    if (step_log_on) begin
      block_step_dir[slot_now] = int'(pi_dir);
      block_step_cycle[slot_now] = slot_cycle;
    end
  end
  if (dut.ec_loaded) begin
    loaded_pulses++;
    loaded_attempt_slot = attempt_now;
  end
  if (phase != prev_phase) begin
    phase_log.push_back(int'(phase));
    phase_log_cycle.push_back(cycle);
  end
  if (prev_phase == PhData && phase != PhData) begin
    sync_buffer.delete();
    far_synced = 1'b0;
  end
  prev_phase = phase;
endfunction

// Move the far end's launch grid so that a launch falls far_lead symbols ahead of
// the instant at ticks (T/320 units), by less than half a symbol.
function automatic void far_align(real ticks);
  real position;
  real delta;
  position = (ticks / 320.0 - far_phase_now) * (1.0 + 1.0e-6 * ppm);
  delta = position - $floor(position) - far_lead;
  if (delta >= 0.5) delta -= 1.0;
  if (delta < -0.5) delta += 1.0;
  far_phase_now += delta;
  hek_chan_config("far_phase", far_phase_now);
endfunction

// The model has already begun the slot of the coming strobe, so its u is that
// of the sample's own pair.
function automatic void push_sample(inout int data);
  int unit;
  int phase;
  phase = hek_model_phase();
  present_pushed = tail_push_lsb != 0 && (phase == int'(PhConverge) || phase == int'(PhData));
  present_push = 0;
  if (!present_pushed) return;
  unit = hek_model_tail_unit();
  present_push = unit > 0 ? tail_push_lsb : (unit < 0 ? -tail_push_lsb : 0);
  data += present_push;
  if (data > 2047) data = 2047;
  if (data < -2048) data = -2048;
endfunction

function automatic int sign_of(longint value);
  return value > 0 ? 1 : (value < 0 ? -1 : 0);
endfunction

function automatic void note_push(tb_sample_t sample, longint resid);
  tail_sigma[2 * sample.pair + sample.phase] = sign_of(resid) * sign_of(sample.push);
  if (sample.push != 0 && sign_of(resid) != sign_of(sample.push)) tail_push_against++;
endfunction

// channel step and the strobe faults between the channel and the block
function automatic void step_channel();
  int chan_strobe;
  int chan_data;
  int strobe_out;
  int data_out;
  bit truth;
  int steps_before;
  steps_before = hek_chan_pi_steps();
  // Before the block's first clock edge its outputs still hold their random
  // start values, reset or not, so the line takes nothing from it in reset.
  // Otherwise a stray DAC strobe there leaves an echo in QUIET on some seeds.
  hek_chan_cycle(int'(dac_strobe && rst_n), rst_n ? pam3_value(dac_symbol) : 0,
                 int'(pi_step && rst_n && !chan_steps_held), int'(pi_dir && rst_n), chan_strobe,
                 chan_data);
  // instant i lies at 16 + 160 i ticks plus 5 ticks per net step
  if (chan_strobe != 0) begin
    if (far_align_pending && strobe_phase == 0 && strobes_on && glitch_request == GlitchNone &&
        extra_countdown == 0 && early_countdown == 0 && !early_suppress) begin
      far_align(16.0 + 160.0 * real'(chan_instants) + 5.0 * real'(steps_before));
      far_align_pending = 1'b0;
    end
    chan_instants++;
  end
  if (chan_strobe != 0) begin
    adc_hash = (adc_hash ^ longint'(unsigned'(chan_data & 32'hFFF))) * 64'h0000_0100_0000_01B3;
    adc_hash_samples++;
  end
  strobe_out = chan_strobe;
  data_out = chan_data;
  truth = chan_strobe != 0;
  if (chan_strobe != 0) begin
    present_echo      = hek_chan_echo();
    present_offset    = hek_chan_offset();
    present_far_phase = hek_chan_far_phase();
    push_sample(data_out);
  end
  if (extra_countdown > 0) begin
    extra_countdown--;
    if (extra_countdown == 0) begin
      strobe_out = 1;
      data_out = last_adc_data;
      truth = 1'b0;
      glitches_done++;
    end
  end
  if (early_countdown > 0) begin
    early_countdown--;
    if (early_countdown == 0) begin
      strobe_out = 1;
      data_out = last_adc_data;
      truth = 1'b0;
      early_suppress = 1'b1;
      glitches_done++;
    end
  end else if (early_suppress && chan_strobe != 0) begin
    strobe_out = 0;
    early_suppress = 1'b0;
  end
  if (glitch_request == GlitchExtraAt && slot_valid && !pair_closed && slot_now == extra_at_slot &&
      slot_cycle + 1 >= extra_at_cycle && strobe_out == 0) begin
    strobe_out = 1;
    data_out = last_adc_data;
    truth = 1'b0;
    glitches_done++;
    glitch_request = GlitchNone;
  end
  if (chan_strobe != 0 && glitch_request != GlitchNone && glitch_request != GlitchExtraAt) begin
    case (glitch_request)
      GlitchMissing: begin
        strobe_out = 0;
        glitches_done++;
      end
      GlitchExtra: extra_countdown = 2;
      GlitchEarly: early_countdown = 3;
      default: ;
    endcase
    glitch_request = GlitchNone;
  end
  if (!strobes_on) strobe_out = 0;
  if (strobe_out != 0) last_adc_data = data_out;
  present_truth = truth && strobe_out != 0;
  adc_strobe <= strobe_out != 0;
  adc_data   <= AdcWidth'(data_out);
endfunction

function automatic void step_pcs();
  int value;
  if (pcs_tx_req && rst_n) begin
    taken_q.push_back(pcs_tx_symbol);
    symbols_taken++;
    if (pcs_tx_symbol == 2'b10) bad_codes_taken++;
  end
  request_previous = pcs_tx_req && rst_n;
  if (pcs_tx_req || cycle == chan_epoch) begin
    if (rng_range(0, 999) < pcs_bad_permille) begin
      pcs_tx_symbol <= 2'b10;
    end else begin
      value = rng_range(-1, 1);
      pcs_tx_symbol <= pam3_code(value);
    end
  end
endfunction

function automatic void trace_cycle();
  longint value;
  string  text;
  if (cycle < trace_first || cycle > trace_last) return;
  text = "";
  if (dut.residual.valid) begin
    value = longint'($signed(dut.residual.value));
    text  = {text, $sformatf(" res p%0d %0d", dut.residual.phase, value)};
  end
  if (dut.eq_in.valid) begin
    value = longint'($signed(dut.eq_in.value));
    text  = {text, $sformatf(" eq p%0d %0d", dut.eq_in.phase, value)};
  end
  if (dac_strobe) text = {text, $sformatf(" dac %0d", pam3_value(dac_symbol))};
  if (pcs_tx_req) text = {text, " txreq"};
  if (pcs_rx_valid) text = {text, $sformatf(" rx %0d", pam3_value(pcs_rx_symbol))};
  if (pi_step) text = {text, " step"};
  $display("TRACE cycle %0d slot %0d.%0d phase %0d model %0d strobe %0d/%0d data %0d%s", cycle,
           slot_now, slot_cycle, dut.phase, hek_model_phase(), adc_strobe, strobe_phase,
           $signed(adc_data), text);
endfunction

// the channel of a replay starts in this cycle, from the state hek_chan_init gives
function automatic void channel_restart();
  if (hek_chan_init(table_path, seed) != 0) begin
    tb_error($sformatf("channel could not load %s", table_path));
    finish_test("no channel");
  end
  hek_chan_config("ppm", ppm);
  hek_chan_config("far_start", -1.0);
  chan_epoch = cycle;
  chan_instants = 0;
  far_phase_now = 0.0;
  adc_hash = 0;
  adc_hash_samples = 0;
endfunction

function automatic void monitor_cycle();
  trace_cycle();
  if (replay_request) begin
    channel_restart();
    replay_request = 1'b0;
  end
  if (!rst_n) begin
    if (model_running || cycle == 0) begin
      hek_model_reset();
      hek_twin_reset();
      flush_streams();
      if (no_tail_block) begin
        hek_model_apb_write(addr_tail, 32'h0000_F005);
        hek_twin_apb_write(addr_tail, 32'h0000_F005);
        hek_model_apb_write(addr_pn_seed, 32'h0000_7FFF);
        hek_twin_apb_write(addr_pn_seed, 32'h0000_7FFF);
      end
    end
    model_running = 1'b0;
    if (cycle > 0) check_ports_in_reset();
    // the first strobe the block sees after reset is phase 0, for the channel too
    hek_chan_config("pair_restart", 0.0);
    far_align_pending = 1'b1;
    apb_armed = 1'b0;
    strobe_phase = 0;
    pair_closed = 1'b0;
    slot_valid = 1'b0;
    slot_cycle = 0;
    prev_phase = PhIdle;
    slot_phase = PhIdle;
    request_previous = 1'b0;
    dac_previous = 1'b0;
    txreq_previous = 1'b0;
    rxvalid_previous = 1'b0;
    step_previous = 1'b0;
    irq_previous = 1'b0;
  end else begin
    model_running = 1'b1;
    check_apb();
    track_slot();
    if (adc_strobe) begin
      erle_truth_marks(1'b1, strobe_phase);
      capture_strobe();
    end
    check_model_state();
    hek_model_cycle(int'(adc_strobe), int'($signed(adc_data)), int'($signed(pcs_tx_symbol)));
    hek_twin_cycle(int'(adc_strobe), int'($signed(adc_data)), int'($signed(pcs_tx_symbol)));
    if (adc_strobe) begin
      hek_model_truth(present_truth ? present_echo : 0.0);
      hek_twin_truth(present_truth ? present_echo : 0.0);
      erle_truth_marks(1'b0, 1 - strobe_phase);
    end
    pop_model();
    check_ports();
    observe_block();
    match_streams();
  end
  step_pcs();
  step_channel();
  tb_slot <= slot_now;
  attempt_slot <= attempt_now;
  cycle <= cycle + 1;
  if (cycle_budget > 0 && cycle > cycle_budget) begin
    tb_error($sformatf("watchdog: the test ran past its budget of %0d cycles", cycle_budget));
    finish_test("watchdog");
  end
endfunction

always @(posedge clk) monitor_cycle();
