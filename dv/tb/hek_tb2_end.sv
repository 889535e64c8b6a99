// One end of the link testbench: the block, its bus tasks, PCS source and model
`timescale 1ps / 1ps

module hek_tb2_end #(
    parameter int End = 0
) (
    input logic clk
);
  import hek_pkg::*;
  import hek_tb_pkg::*;
  import hek_tb2_pkg::*;

  localparam int HighPs = 6667;
  localparam int LowPs = 6666;
  localparam int MaxErrorLines = 20;
  localparam int StreamLagCycles = 4000;
  localparam int ContextLines = 5;

  string name = end_name(End);
  int seed;

  // ports of the block
  logic rst_n = 1'b0;
  logic adc_strobe = 1'b0;
  logic [AdcWidth-1:0] adc_data = '0;
  logic dac_strobe;
  logic [1:0] dac_symbol;
  logic pcs_tx_req;
  logic [1:0] pcs_tx_symbol = 2'b00;
  logic pcs_rx_valid;
  logic [1:0] pcs_rx_symbol;
  logic pi_step;
  logic pi_dir;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [7:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hek_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_strobe_i   (adc_strobe),
      .adc_data_i     (adc_data),
      .dac_strobe_o   (dac_strobe),
      .dac_symbol_o   (dac_symbol),
      .pcs_tx_req_o   (pcs_tx_req),
      .pcs_tx_symbol_i(pcs_tx_symbol),
      .pcs_rx_valid_o (pcs_rx_valid),
      .pcs_rx_symbol_o(pcs_rx_symbol),
      .pi_step_o      (pi_step),
      .pi_dir_o       (pi_dir),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // cycles and slots of this end
  longint cycle;
  longint tb_slot;
  longint attempt_slot;

  // failures of this end, counted into the verdict by the top
  int errors;
  int error_lines;
  bit abort_request;

  function automatic void tb_error(string message);
    errors++;
    if (error_lines < MaxErrorLines) begin
      $display("ERROR %s seed=%0d cycle=%0d slot=%0d: %s", name, seed, cycle, attempt_slot,
               message);
    end
    error_lines++;
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_error(message);
  endfunction

  `include "hek_tb_regs.svh"
  `include "hek_tb_bfm.svh"
  `include "hek_tb_data_snr.svh"

  // model streams
  typedef struct {
    longint index;
    longint a;
    longint b;
    longint c;
    longint cycle;
    longint slot;
  } sb_item_t;

  sb_item_t expected_q[SCount][$];
  sb_item_t observed_q[SCount][$];
  int stream_code[SCount];
  longint matched[SCount];
  int mismatches;
  bit keep_going;
  bit model_running;

  // slot tracking from the strobes this block sees
  longint slot_now;
  longint attempt_now = -1;
  int slot_cycle;
  int strobe_phase;
  bit pair_closed;
  bit slot_valid;
  hek_phase_e prev_phase = PhIdle;
  hek_phase_e slot_phase = PhIdle;
  hek_phase_e last_slot_phase = PhIdle;

  // phase changes of the block, in order, with the attempt slot of each
  int phase_log[$];
  longint phase_log_cycle[$];
  longint data_entry_slot = -1;
  longint converge_entry_slot = -1;
  real converge_far_phase = -1.0;

  // APB monitor
  bit apb_armed;
  int apb_access_cycles;
  int read_checks;

  // PCS source and what the block took from it
  longint unsigned pcs_state;
  byte taken_record[$];
  logic [1:0] taken_q[$];
  bit request_previous;
  bit dac_previous;
  bit txreq_previous;
  bit rxvalid_previous;
  bit step_previous;

  // slicer SNR over DATA symbols
  bit snr_on;
  real snr_error_sum;
  longint snr_count;

  // slicer SNR in CONVERGE over blocks of 4,096 symbols, the last full block kept
  localparam int ConvergeBlock = 4096;
  real converge_error_sum;
  int converge_count;
  real converge_last_snr = -999.0;
  int converge_blocks;

  // firmware
  bit firmware_on;
  bit firmware_busy;
  int irq_seen[NumIrq];
  int causes[$];
  int restarts;

  function automatic void end_init(int run_seed);
    seed = run_seed;
    // debugging aid: count mismatches but run the test to its end
    if (!$value$plusargs("KEEP_GOING=%d", keep_going)) keep_going = 1'b0;
    pcs_state = 64'hD1B5_4A32_D192_ED03 ^ (longint'(run_seed) << 8) ^ longint'(End + 1);
    regs_init();
    for (int s = 0; s < int'(SCount); s++) begin
      stream_code[s] = hek_dpi_const(stream_header_name(tb_stream_e'(s)));
    end
  endfunction

  function automatic void flush_streams();
    for (int s = 0; s < int'(SCount); s++) begin
      expected_q[s].delete();
      observed_q[s].delete();
    end
    taken_q.delete();
  endfunction

  function automatic void report_mismatch(tb_stream_e stream, string what, sb_item_t exp_item,
                                          sb_item_t got_item);
    mismatches++;
    errors++;
    if (mismatches <= ContextLines + 1) begin
      $display(
          "MISMATCH %s seed=%0d cycle=%0d slot=%0d stream=%s %s: expected index %0d (%0d, %0d, %0d) got index %0d (%0d, %0d, %0d)",
          name, seed, cycle, slot_now, stream_name(stream), what, exp_item.index, exp_item.a,
          exp_item.b, exp_item.c, got_item.index, got_item.a, got_item.b, got_item.c);
    end
  endfunction

  function automatic bit items_equal(tb_stream_e stream, sb_item_t exp_item, sb_item_t got_item);
    case (stream)
      SPhase, SDac, SStep: return exp_item.a == got_item.a;
      STxReq: return 1'b1;
      SResid, SEqIn: return exp_item.a == got_item.a && exp_item.b == got_item.b;
      SFfe, SDecision: return exp_item.b == got_item.b;
      SSlicer:
      return exp_item.a == got_item.a && exp_item.b == got_item.b && exp_item.c == got_item.c;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void observe(tb_stream_e stream, longint index, longint a, longint b,
                                  longint c);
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
        if (tb_stream_e'(s) == SEvent) continue;
        item.index = index;
        item.a = a;
        item.b = b;
        item.c = c;
        item.cycle = cycle;
        item.slot = slot_now;
        expected_q[s].push_back(item);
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
      if (expected_q[s].size() > 0 && cycle - expected_q[s][0].cycle > longint'(StreamLagCycles))
      begin
        report_mismatch(tb_stream_e'(s), "missing from the block", expected_q[s][0], empty_item);
        void'(expected_q[s].pop_front());
      end
      if (observed_q[s].size() > 0 && cycle - observed_q[s][0].cycle > longint'(StreamLagCycles))
      begin
        report_mismatch(tb_stream_e'(s), "not expected by the model", empty_item, observed_q[s][0]);
        void'(observed_q[s].pop_front());
      end
    end
    if (mismatches > ContextLines && !keep_going) abort_request = 1'b1;
  endfunction

  // The model holds the state of a cycle before that cycle is fed to it, so the
  // phase and irq_o are compared every cycle.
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

  function automatic void track_slot();
    hek_phase_e phase;
    phase = hek_phase_e'(dut.phase);
    if (phase == PhQuiet && prev_phase != PhQuiet) strobe_phase = 0;
    if (pair_closed) begin
      if (slot_valid) last_slot_phase = slot_phase;
      slot_now++;
      slot_cycle = 0;
      slot_valid = 1'b1;
      slot_phase = phase;
      if (phase == PhProbe && last_slot_phase != PhProbe) attempt_now = 0;
      else if (attempt_now >= 0) attempt_now++;
      observe(SPhase, slot_now, longint'(phase), 0, 0);
    end else begin
      slot_cycle++;
    end
    pair_closed = 1'b0;
  endfunction

  function automatic void capture_strobe();
    if (strobe_phase == 1) pair_closed = 1'b1;
    strobe_phase = 1 - strobe_phase;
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
    if (!bit'(!(pcs_rx_valid && rxvalid_previous))) begin
      tb_error("pcs_rx_valid_o longer than one cycle");
    end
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
    dac_previous = dac_strobe;
    txreq_previous = pcs_tx_req;
    rxvalid_previous = pcs_rx_valid;
    step_previous = pi_step;
  endfunction

  // APB protocol, and every completed transfer against the model
  function automatic void check_apb();
    bit access;
    int unsigned exp_data;
    int unsigned exp_mask;
    int exp_ok;
    int addr;
    access = psel && penable;
    addr   = int'(paddr) & 32'hFC;
    if (!bit'(!pslverr || pready)) tb_error("pslverr_o without pready_o");
    if (!bit'(prdata == 0 || (access && pready && !pwrite))) begin
      tb_error("prdata_o not zero outside a read");
    end
    if (!access) begin
      if (!bit'(!pready)) tb_error("pready_o outside an access phase");
    end else if (!apb_armed) begin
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
          tb_error($sformatf("write of 0x%02x: pslverr %0d against the register map", addr, pslverr
                   ));
        end
        if (!pslverr) hek_model_apb_write(addr, pwdata);
      end
      if (pready && !pwrite) begin
        exp_ok = hek_model_apb_read(addr, exp_data, exp_mask);
        read_checks++;
        if (!bit'(pslverr == (exp_ok == 0))) begin
          tb_error($sformatf("read of 0x%02x: pslverr %0d, model %0d", addr, pslverr, exp_ok == 0));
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
    hek_phase_e phase;
    phase = hek_phase_e'(dut.phase);
    if (dac_strobe) begin
      observe(SDac, slot_now, longint'(pam3_value(dac_symbol)), 0, 0);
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
    end
    if (dut.eq_in.valid) begin
      observe(SEqIn, 0, longint'(dut.eq_in.phase), longint'($signed(dut.eq_in.value)), 0);
    end
    if (dut.ffe_out.valid) observe(SFfe, 0, 0, longint'($signed(dut.ffe_out.value)), 0);
    if (dut.slicer.valid) begin
      observe(SSlicer, 0, longint'($signed(dut.slicer.q)), longint'($signed(dut.slicer.d)),
              longint'($signed(dut.slicer.err)));
      if (phase == PhConverge) begin
        converge_error_sum += real'($signed(dut.slicer.err)) * real'($signed(dut.slicer.err));
        converge_count++;
        if (converge_count == ConvergeBlock) begin
          converge_last_snr = slicer_snr_db(converge_error_sum, longint'(converge_count));
          converge_blocks++;
          converge_error_sum = 0.0;
          converge_count = 0;
        end
      end
      if (snr_on && dut.slicer.data) begin
        snr_error_sum += real'($signed(dut.slicer.err)) * real'($signed(dut.slicer.err));
        snr_count++;
      end
    end
    if (pcs_rx_valid) observe(SDecision, 0, 0, longint'(pam3_value(pcs_rx_symbol)), 0);
    if (pi_step) observe(SStep, slot_now, longint'(pi_dir), 0, 0);
    if (phase != prev_phase) begin
      if (prev_phase == PhConverge) begin
        $display(
            "NOTE %s cycle %0d: CONVERGE ends after %0d blocks of %0d symbols, slicer SNR %0.2f dB in the last",
            name, cycle, converge_blocks, ConvergeBlock, converge_last_snr);
      end
      converge_error_sum = 0.0;
      converge_count = 0;
      converge_blocks = 0;
      phase_log.push_back(int'(phase));
      phase_log_cycle.push_back(cycle);
      if (phase == PhData) data_entry_slot = attempt_now;
      if (phase == PhConverge) begin
        converge_entry_slot = attempt_now;
        converge_far_phase  = hek_line_far_phase(End);
      end
    end
    prev_phase = phase;
  endfunction

  // random PAM3, held until taken; every symbol taken is kept for the far end's checker
  function automatic int pcs_next();
    pcs_state ^= pcs_state >> 12;
    pcs_state ^= pcs_state << 25;
    pcs_state ^= pcs_state >> 27;
    return int'((pcs_state * 64'h2545_F491_4F6C_DD1D) % 3) - 1;
  endfunction

  function automatic void step_pcs();
    if (pcs_tx_req && rst_n) begin
      taken_q.push_back(pcs_tx_symbol);
      taken_record.push_back(byte'(pam3_value(pcs_tx_symbol)));
    end
    request_previous = pcs_tx_req && rst_n;
    if (pcs_tx_req || cycle == 0) pcs_tx_symbol <= pam3_code(pcs_next());
  endfunction

  function automatic void monitor_cycle();
    hek_model_select(End);
    if (!rst_n) begin
      if (model_running || cycle == 0) begin
        hek_model_reset();
        flush_streams();
      end
      model_running = 1'b0;
      if (cycle > 0) check_ports_in_reset();
      apb_armed = 1'b0;
      strobe_phase = 0;
      pair_closed = 1'b0;
      slot_valid = 1'b0;
      slot_cycle = 0;
      attempt_now = -1;
      if (prev_phase != PhIdle) begin
        phase_log.push_back(int'(PhIdle));
        phase_log_cycle.push_back(cycle);
      end
      prev_phase = PhIdle;
      slot_phase = PhIdle;
      request_previous = 1'b0;
      dac_previous = 1'b0;
      txreq_previous = 1'b0;
      rxvalid_previous = 1'b0;
      step_previous = 1'b0;
    end else begin
      model_running = 1'b1;
      check_apb();
      track_slot();
      if (adc_strobe) capture_strobe();
      check_model_state();
      hek_model_cycle(int'(adc_strobe), int'($signed(adc_data)), int'($signed(pcs_tx_symbol)));
      pop_model();
      check_ports();
      observe_block();
      match_streams();
    end
    step_pcs();
    tb_slot <= slot_now;
    attempt_slot <= attempt_now;
    cycle <= cycle + 1;
  endfunction

  always @(posedge clk) monitor_cycle();

  // Firmware: START with RETRIES(3) is written by the test; every LINK_DOWN is
  // answered with START, and the other sources are counted and cleared.
  localparam logic [31:0] FirmwareIrqs = (32'h1 << IrqLinkUp) | (32'h1 << IrqLinkDown) |
      (32'h1 << IrqAttemptFailed) | (32'h1 << IrqFailed);

  task automatic firmware();
    logic [31:0] status;
    int phase;
    int retries_left;
    int cause;
    firmware_busy = 1'b1;
    apb_write(addr_irq_enable, FirmwareIrqs);
    while (firmware_on) begin
      @(posedge clk);
      if (!irq || !rst_n) continue;
      apb_read(addr_irq_status, status);
      apb_write(addr_irq_status, status & FirmwareIrqs);
      for (int b = 0; b < NumIrq; b++) if (status[b]) irq_seen[b]++;
      if (status[IrqAttemptFailed] || status[IrqFailed]) begin
        read_status(phase, retries_left, cause);
        causes.push_back(cause);
        $display("NOTE %s cycle %0d: attempt failed with cause %0d, phase %0d, %0d retries left",
                 name, cycle, cause, phase, retries_left);
      end
      if (status[IrqLinkDown]) begin
        train_start(3);
        restarts++;
      end
    end
    firmware_busy = 1'b0;
  endtask

  task automatic firmware_stop();
    firmware_on = 1'b0;
    while (firmware_busy) @(posedge clk);
  endtask

  task automatic firmware_start();
    firmware_stop();
    firmware_on = 1'b1;
    fork
      firmware();
    join_none
  endtask

  // bring-up after a reset: role, then START with three retries
  task automatic bring_up(bit start);
    ctrl_write(End == EndSlave, 1'b0, 1);
    firmware_start();
    if (start) train_start(3);
  endtask

  function automatic string phase_text();
    string text;
    text = "";
    foreach (phase_log[i]) text = {text, i == 0 ? "" : " ", phase_short(phase_log[i])};
    return text;
  endfunction

  // the same with the cycle of each change, for the log
  function automatic string phase_times();
    string text;
    text = "";
    foreach (phase_log[i]) begin
      text = {
        text,
        $sformatf("%s%s@%0d", i == 0 ? "" : " ", phase_short(phase_log[i]), phase_log_cycle[i])
      };
    end
    return text;
  endfunction

  function automatic string phase_short(int phase);
    case (phase)
      0: return "IDLE";
      1: return "QUIET";
      2: return "PROBE";
      3: return "CORR";
      4: return "LOAD";
      5: return "CONV";
      6: return "DATA";
      7: return "BACKOFF";
      8: return "FAIL";
      9: return "HOLD";
      default: return "?";
    endcase
  endfunction

endmodule
