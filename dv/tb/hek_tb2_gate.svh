// Slicer SNR checks from DATA entry at both ends, and the tests of the MSE gate

import "DPI-C" function longint hek_model_gate_start();

// both ends against 22 dB over the first 2,000 DATA symbols and over the run
task automatic check_link_snr(string label);
  real entry_db[NumEnds];
  real whole_db[NumEnds];
  bit gate_bit[NumEnds];
  master.check_data_snr({label, " master"}, entry_db[EndMaster], whole_db[EndMaster],
                        gate_bit[EndMaster]);
  slave.check_data_snr({label, " slave"}, entry_db[EndSlave], whole_db[EndSlave],
                       gate_bit[EndSlave]);
  figure($sformatf(
         "%s %s %0.1f ppm: slicer SNR master %0.2f dB first 2000, %0.2f dB run, GATE_EXPIRED %0d; slave %0.2f dB first 2000, %0.2f dB run, GATE_EXPIRED %0d",
         label, cable_name, ppm, entry_db[EndMaster], whole_db[EndMaster], gate_bit[EndMaster],
         entry_db[EndSlave], whole_db[EndSlave], gate_bit[EndSlave]));
endtask

// gate_bound: a GATE_THR of 0 is never passed, so each end enters DATA when its
// bound of window ends after m0 runs out, with GATE_EXPIRED set. The scoreboard
// holds the block's phase to the model's in every cycle, and the test holds the
// model's DATA slot to the bound worked out from its own m_c and m0.
// gate_bound_max takes the largest bound, 255 windows.
localparam int GateBoundWindows = 4;
localparam int GateBoundMax = 255;

task automatic test_gate_bound(int windows);
  longint converge_slot[NumEnds];
  longint data_slot[NumEnds];
  longint gate_start[NumEnds];
  longint window_end;
  longint start;
  real snr[NumEnds];
  real entry_db;
  real whole_db;
  bit gate_bit;
  bit reached;
  int phase;
  begin_link(6_000_000);
  master.apb_write(master.addr_data_gate, windows << 16);
  slave.apb_write(slave.addr_data_gate, windows << 16);
  for (int e = 0; e < NumEnds; e++) begin
    converge_slot[e] = -1;
    data_slot[e] = -1;
    gate_start[e] = -1;
  end
  start_both_in_one_slot();

  // m_c, m0 and the DATA slot of each end's model, in the model's own slot count
  start = cycle;
  while (cycle - start < 3_000_000 && (data_slot[EndMaster] < 0 || data_slot[EndSlave] < 0)) begin
    @(posedge clk);
    for (int e = 0; e < NumEnds; e++) begin
      hek_model_select(e);
      phase = hek_model_phase();
      if (phase == int'(PhConverge) && converge_slot[e] < 0) converge_slot[e] = hek_model_slot();
      if (phase == int'(PhData) && data_slot[e] < 0) begin
        data_slot[e]  = hek_model_slot();
        gate_start[e] = hek_model_gate_start();
      end
    end
    if (end_phase(EndMaster) == PhFail || end_phase(EndSlave) == PhFail) break;
  end
  wait_link(200_000, reached);
  if (!reached) return;
  run_data(OrderDataSymbols, snr);

  for (int e = 0; e < NumEnds; e++) begin
    // window ends are the symbols with (m - m_c) mod 256 = 255, m0 itself not counted
    window_end = converge_slot[e] + 256 * ((gate_start[e] - converge_slot[e]) / 256) + 255;
    if (window_end <= gate_start[e]) window_end += 256;
    window_end += 256 * (windows - 1);
    figure($sformatf(
           "%s %s %s %0.1f ppm: m_c %0d, wait from m_c + %0d, DATA at m_c + %0d, bound end m_c + %0d",
           test_name, end_name(e), cable_name, ppm, converge_slot[e], gate_start[e] - converge_slot[e],
           data_slot[e] - converge_slot[e], window_end - converge_slot[e]));
    tb_check(converge_slot[e] >= 0 && gate_start[e] >= converge_slot[e] &&
                 data_slot[e] == window_end + 3, $sformatf(
             "%s: the model's DATA slot is not 3 after the %0d-th window end after m0",
             end_name(e), windows));
    if (e == EndMaster) master.data_snr_figures({test_name, " master"}, entry_db, whole_db, gate_bit);
    else slave.data_snr_figures({test_name, " slave"}, entry_db, whole_db, gate_bit);
    tb_check(gate_bit, $sformatf("%s: GATE_EXPIRED clear after the bound ran out", end_name(e)));
  end
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
endtask

// gate_timeout: the slave's CONVERGE timeout falls due while its gate waits on a
// GATE_THR of 0 and is held off. The master's signal then drops by 60 dB at the
// slave's ADC, so an activity window ends inactive, its window end is a bad symbol
// that ends the wait, and the timeout follows one slot after that symbol's
// decision slot. The line, not a register write, makes the bad symbol, so the
// slot does not hang on the cycle in which the block judges a symbol. The
// scoreboard holds every slot to the model.
localparam int GateTimeout = 6;
localparam real SilentDb = -60.0;

task automatic test_gate_timeout();
  longint converge_slot;
  longint gate_start;
  longint drop_slot;
  longint fail_slot;
  longint start;
  bit reached;
  int phase;
  int retries_left;
  int cause;
  begin_link(4_000_000);
  slave.apb_write(slave.addr_data_gate, 32'h00FF_0000);
  slave.apb_write(slave.addr_converge, 32'h0040_0A00 | GateTimeout);
  start_both_in_one_slot();

  // past the timeout with the slave's wait running, in the slave model's slot count
  converge_slot = -1;
  start = cycle;
  while (cycle - start < 1_500_000) begin
    @(posedge clk);
    hek_model_select(EndSlave);
    if (converge_slot < 0 && hek_model_phase() == int'(PhConverge)) converge_slot = hek_model_slot();
    if (converge_slot >= 0 && (hek_model_phase() != int'(PhConverge) ||
        hek_model_slot() >= converge_slot + GateTimeout * 1024 + 100)) break;
  end
  hek_model_select(EndSlave);
  gate_start = hek_model_gate_start();
  tb_check(converge_slot >= 0 && hek_model_phase() == int'(PhConverge) &&
               end_phase(EndSlave) == PhConverge && gate_start >= converge_slot &&
               gate_start < converge_slot + GateTimeout * 1024 - 4, $sformatf(
           "slave: not waiting on the gate when its timeout fell due (m_c %0d, wait from %0d, phase %0d)",
           converge_slot, gate_start, end_phase(EndSlave)));
  tb_check(slave.irq_seen[IrqAttemptFailed] == 0, "slave: the timeout was taken during the wait");
  if (end_phase(EndSlave) != PhConverge) return;

  hek_line_config(EndSlave, "far_gain_db", SilentDb);
  hek_model_select(EndSlave);
  drop_slot = hek_model_slot();
  wait_end_phase(EndSlave, PhBackoff, 20_000, reached);
  tb_check(reached, "slave: no BACKOFF after the far end fell silent");
  if (!reached) return;
  hek_model_select(EndSlave);
  fail_slot = hek_model_slot();
  slave.read_status(phase, retries_left, cause);
  figure($sformatf(
         "gate_timeout %s %0.1f ppm: slave m_c %0d, wait from m_c + %0d, timeout due at m_c + %0d, far end silent from m_c + %0d, BACKOFF at m_c + %0d",
         cable_name, ppm, converge_slot, gate_start - converge_slot, GateTimeout * 1024,
         drop_slot - converge_slot, fail_slot - converge_slot));
  tb_check(cause == int'(CauseTimeout) && retries_left == 2, $sformatf(
           "slave: cause %0d and %0d retries left after the timeout", cause, retries_left));
  // the next window end after the drop, or the one after it, ends inactive, and
  // the timeout comes one slot after that window end's decision slot
  tb_check(fail_slot > drop_slot + 3 && fail_slot <= drop_slot + 2 * 256 + 4 &&
               (fail_slot - 4 - converge_slot) % 256 == 255, $sformatf(
           "slave: BACKOFF %0d slots after the far end fell silent, not 4 after a window end",
           fail_slot - drop_slot));
  tb_check(phases_contain(EndSlave, "LOAD CONV BACKOFF"), "slave: CONVERGE did not end in BACKOFF");
  tb_check(slave.irq_seen[IrqLinkUp] == 0, "slave: DATA entered during the wait");
endtask
