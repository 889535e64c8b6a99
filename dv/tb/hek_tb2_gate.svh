// Slicer SNR checks from DATA entry at both ends, and the test of the MSE gate's bound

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
// bound of GateBoundWindows window ends after m0 runs out, with GATE_EXPIRED set.
// The scoreboard holds the block's phase to the model's in every cycle, and the
// test holds the model's DATA slot to the bound worked out from its own m_c and m0.
localparam int GateBoundWindows = 4;

task automatic test_gate_bound();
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
  begin_link(4_000_000);
  master.apb_write(master.addr_data_gate, GateBoundWindows << 16);
  slave.apb_write(slave.addr_data_gate, GateBoundWindows << 16);
  for (int e = 0; e < NumEnds; e++) begin
    converge_slot[e] = -1;
    data_slot[e] = -1;
    gate_start[e] = -1;
  end
  start_both_in_one_slot();

  // m_c, m0 and the DATA slot of each end's model, in the model's own slot count
  start = cycle;
  while (cycle - start < 1_500_000 && (data_slot[EndMaster] < 0 || data_slot[EndSlave] < 0)) begin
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
    window_end += 256 * (GateBoundWindows - 1);
    figure($sformatf(
           "gate_bound %s %s %0.1f ppm: m_c %0d, wait from m_c + %0d, DATA at m_c + %0d, bound end m_c + %0d",
           end_name(e), cable_name, ppm, converge_slot[e], gate_start[e] - converge_slot[e],
           data_slot[e] - converge_slot[e], window_end - converge_slot[e]));
    tb_check(converge_slot[e] >= 0 && gate_start[e] >= converge_slot[e] &&
                 data_slot[e] == window_end + 3, $sformatf(
             "%s: the model's DATA slot is not 3 after the %0d-th window end after m0",
             end_name(e), GateBoundWindows));
    if (e == EndMaster) master.data_snr_figures("gate_bound master", entry_db, whole_db, gate_bit);
    else slave.data_snr_figures("gate_bound slave", entry_db, whole_db, gate_bit);
    tb_check(gate_bit, $sformatf("%s: GATE_EXPIRED clear after the bound ran out", end_name(e)));
  end
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
endtask
