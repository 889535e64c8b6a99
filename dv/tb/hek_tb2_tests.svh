// Tests of the link testbench, selected by +TEST

localparam longint DataTargetSymbols = 200_000;
localparam longint OrderDataSymbols = 2_000;
localparam longint SweepDataSymbols = 5_000;
localparam int SweepPoints = 8;
localparam real BurstNoiseDb = -20.0;
localparam real NormalNoiseDb = -60.0;

// reset released on both ends, roles set and firmware running, no START yet
task automatic begin_link(longint budget);
  cycle_budget = budget;
  repeat (4) @(posedge clk);
  master.rst_n <= 1'b1;
  slave.rst_n  <= 1'b1;
  repeat (2) @(posedge clk);
  fork
    master.bring_up(1'b0);
    slave.bring_up(1'b0);
  join
endtask

task automatic start_end(int end_index);
  if (end_index == EndMaster) master.train_start(3);
  else slave.train_start(3);
endtask

task automatic start_both_in_one_slot();
  master.apb_max_gap = 0;
  slave.apb_max_gap  = 0;
  fork
    master.train_start(3);
    slave.train_start(3);
  join
  master.apb_max_gap = 3;
  slave.apb_max_gap  = 3;
endtask

task automatic wait_end_phase(int end_index, hek_phase_e target, longint max_cycles,
                              output bit reached);
  longint start;
  start   = cycle;
  reached = 1'b0;
  while (cycle - start < max_cycles) begin
    @(posedge clk);
    if (end_phase(end_index) == target) begin
      reached = 1'b1;
      return;
    end
  end
endtask

// both in DATA at once, or FAIL on either side
task automatic wait_link(longint max_cycles, output bit reached);
  longint start;
  start   = cycle;
  reached = 1'b0;
  while (cycle - start < max_cycles) begin
    @(posedge clk);
    if (end_phase(EndMaster) == PhData && end_phase(EndSlave) == PhData) begin
      reached = 1'b1;
      return;
    end
    if (end_phase(EndMaster) == PhFail || end_phase(EndSlave) == PhFail) break;
  end
  tb_error($sformatf(
           "no link: master %s, slave %s, far-end phase at the master %0.3f",
           master.phase_text(),
           slave.phase_text(),
           hek_line_far_phase(
               EndMaster
           )
           ));
endtask

task automatic expect_retries_left(int end_index, int expected);
  int phase;
  int retries_left;
  int cause;
  if (end_index == EndMaster) master.read_status(phase, retries_left, cause);
  else slave.read_status(phase, retries_left, cause);
  tb_check(retries_left == expected, $sformatf(
           "%s: %0d retries left, expected %0d", end_name(end_index), retries_left, expected));
endtask

// DATA entry against the end's own probe
function automatic longint data_after_probe(int end_index);
  longint slot;
  slot = end_index == EndMaster ? master.data_entry_slot : slave.data_entry_slot;
  return slot - ProbeEndSlot;
endfunction

// decisions in both directions, and the slicer SNR of both ends over them
task automatic run_data(longint symbols, output real snr[NumEnds]);
  longint start;
  longint limit;
  check_on = 1'b1;
  master.snr_on = 1'b1;
  slave.snr_on = 1'b1;
  start = cycle;
  limit = (symbols + 1000) * 12;
  while ((decisions[EndMaster] < symbols || decisions[EndSlave] < symbols) &&
         cycle - start < limit) begin
    @(posedge clk);
    if (end_phase(EndMaster) != PhData || end_phase(EndSlave) != PhData) begin
      tb_error($sformatf(
               "DATA lost after %0d and %0d decisions: master %s, slave %s",
               decisions[EndMaster],
               decisions[EndSlave],
               master.phase_text(),
               slave.phase_text()
               ));
      break;
    end
  end
  check_on = 1'b0;
  master.snr_on = 1'b0;
  slave.snr_on = 1'b0;
  snr[EndMaster] = slicer_snr_db(master.snr_error_sum, master.snr_count);
  snr[EndSlave] = slicer_snr_db(slave.snr_error_sum, slave.snr_count);
  for (int e = 0; e < NumEnds; e++) begin
    tb_check(decisions[e] >= symbols, $sformatf(
             "%s: %0d decisions checked, %0d needed", end_name(e), decisions[e], symbols));
    tb_check(symbol_errors[e] == 0, $sformatf(
             "%s: %0d symbol errors in %0d decisions", end_name(e), symbol_errors[e], decisions[e]
             ));
  end
endtask

function automatic void expect_phases(int end_index, string expected);
  string got;
  got = end_index == EndMaster ? master.phase_text() : slave.phase_text();
  tb_check(got == expected, $sformatf(
           "%s phases %s, expected %s", end_name(end_index), got, expected));
endfunction

function automatic bit phases_contain(int end_index, string part);
  string got;
  got = end_index == EndMaster ? master.phase_text() : slave.phase_text();
  for (int i = 0; i + part.len() <= got.len(); i++) begin
    if (got.substr(i, i + part.len() - 1) == part) return 1'b1;
  end
  return 1'b0;
endfunction

// Noise 40 dB above normal at one end's ADC for the whole of its next LOAD, so
// that its residual check fails there and nowhere else.
task automatic noise_in_next_load(int end_index);
  bit reached;
  wait_end_phase(end_index, PhLoad, 4_000_000, reached);
  if (!reached) return;
  hek_line_config(end_index, "noise_db", BurstNoiseDb);
  while (end_phase(end_index) == PhLoad) @(posedge clk);
  hek_line_config(end_index, "noise_db", NormalNoiseDb);
endtask

task automatic report_link(string label, real snr[NumEnds]);
  string text;
  for (int e = 0; e < NumEnds; e++) begin
    text = $sformatf("%s %s %s %0.1f ppm:", label, end_name(e), cable_name, ppm);
    text = {text, $sformatf(" DATA %0d symbols after its probe,", data_after_probe(e))};
    text = {text, $sformatf(" slicer SNR %0.2f dB,", snr[e])};
    text = {text, $sformatf(" %0d symbol errors in %0d,", symbol_errors[e], decisions[e])};
    text = {text, $sformatf(" far-end phase %0.3f", hek_line_far_phase(e))};
    figure(text);
  end
  check_link_snr(label);
endtask

// link2: both ends to DATA from one START each, then 200,000 symbols each way
task automatic test_link2();
  bit reached;
  real snr[NumEnds];
  begin_link(6_000_000);
  start_both_in_one_slot();
  wait_link(1_500_000, reached);
  if (!reached) return;
  run_data(DataTargetSymbols, snr);
  report_link("link2", snr);
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
  tb_check(data_after_probe(EndSlave) <= 60_000,
           "slave DATA later than 60,000 symbols after its probe");
  for (int e = 0; e < NumEnds; e++) begin
    tb_check(snr[e] >= 22.0, $sformatf("%s slicer SNR below 22 dB", end_name(e)));
  end
endtask

// start orders: each ends in DATA on both sides, checked over a short stretch
task automatic finish_order(string label, longint max_cycles);
  bit reached;
  real snr[NumEnds];
  wait_link(max_cycles, reached);
  if (!reached) return;
  run_data(OrderDataSymbols, snr);
  report_link(label, snr);
endtask

task automatic test_order_together();
  begin_link(4_000_000);
  start_both_in_one_slot();
  finish_order("order_together", 1_500_000);
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
endtask

task automatic test_order_master_first();
  begin_link(4_000_000);
  start_end(EndMaster);
  repeat (2000) @(posedge clk);
  start_end(EndSlave);
  finish_order("order_master_first", 1_500_000);
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
endtask

task automatic test_order_slave_first();
  begin_link(4_000_000);
  start_end(EndSlave);
  repeat (50_000) @(posedge clk);
  start_end(EndMaster);
  finish_order("order_slave_first", 1_500_000);
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
endtask

// the slave sees no quiet-to-loud change, the master's HOLD times out and its retry arms the slave
task automatic test_order_slave_in_probe();
  bit reached;
  begin_link(6_000_000);
  start_end(EndMaster);
  wait_end_phase(EndMaster, PhCorrelate, 100_000, reached);
  tb_check(reached, "the master did not reach CORRELATE");
  repeat (20_000) @(posedge clk);
  start_end(EndSlave);
  finish_order("order_slave_in_probe", 3_000_000);
  tb_check(master.irq_seen[IrqAttemptFailed] == 1, $sformatf(
           "master: %0d failed attempts, expected 1", master.irq_seen[IrqAttemptFailed]));
  tb_check(phases_contain(EndMaster, "LOAD HOLD BACKOFF QUIET PROBE"),
           "the master did not fail from HOLD and retry");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
  // the HOLD timeout with no loud block uses no retry
  expect_retries_left(EndMaster, 3);
  expect_retries_left(EndSlave, 3);
endtask

// the slave fails its residual check: the master must fail from HOLD, not enter CONVERGE
task automatic test_order_slave_resid();
  begin_link(6_000_000);
  fork
    noise_in_next_load(EndSlave);
  join_none
  start_both_in_one_slot();
  finish_order("order_slave_resid", 3_000_000);
  tb_check(slave.irq_seen[IrqAttemptFailed] == 1, $sformatf(
           "slave: %0d failed attempts, expected 1", slave.irq_seen[IrqAttemptFailed]));
  tb_check(phases_contain(EndSlave, "LOAD BACKOFF QUIET PROBE"),
           "the slave did not fail its residual check and retry");
  tb_check(phases_contain(EndMaster, "LOAD HOLD BACKOFF QUIET PROBE"),
           "the master did not fail from HOLD after the slave fell silent");
  tb_check(master.irq_seen[IrqAttemptFailed] == 1, $sformatf(
           "master: %0d failed attempts, expected 1", master.irq_seen[IrqAttemptFailed]));
  expect_retries_left(EndMaster, 2);
  expect_retries_left(EndSlave, 2);
endtask

// the master fails its own residual check while the armed slave waits
task automatic test_order_master_resid();
  begin_link(6_000_000);
  fork
    noise_in_next_load(EndMaster);
  join_none
  start_both_in_one_slot();
  finish_order("order_master_resid", 3_000_000);
  tb_check(master.irq_seen[IrqAttemptFailed] == 1, $sformatf(
           "master: %0d failed attempts, expected 1", master.irq_seen[IrqAttemptFailed]));
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD BACKOFF QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
  expect_retries_left(EndMaster, 2);
  expect_retries_left(EndSlave, 3);
endtask

// retrain from one side in DATA: the other sees link loss and its firmware answers with START
task automatic test_order_retrain(int end_index);
  bit reached;
  int other;
  other = 1 - end_index;
  begin_link(8_000_000);
  start_both_in_one_slot();
  wait_link(1_500_000, reached);
  if (!reached) return;
  repeat (5000) @(posedge clk);
  start_end(end_index);
  wait_end_phase(other, PhIdle, 20_000, reached);
  tb_check(reached, $sformatf("the %s did not see link loss", end_name(other)));
  finish_order(end_index == EndMaster ? "order_retrain_master" : "order_retrain_slave", 3_000_000);
  tb_check((other == EndMaster ? master.restarts : slave.restarts) == 1, $sformatf(
           "the %s's firmware did not answer LINK_DOWN with one START", end_name(other)));
  tb_check(phases_contain(other, "DATA IDLE QUIET"), $sformatf(
           "the %s did not go from DATA to IDLE and QUIET", end_name(other)));
endtask

// the slave is reset in the middle of its probe; the master fails from HOLD and retries
task automatic test_order_slave_reset();
  bit reached;
  begin_link(6_000_000);
  start_both_in_one_slot();
  wait_end_phase(EndSlave, PhCorrelate, 1_000_000, reached);
  tb_check(reached, "the slave did not start its probe");
  if (!reached) return;
  repeat (100_000) @(posedge clk);
  slave.firmware_stop();
  slave.reset_pulse(4);
  repeat (4) @(posedge clk);
  slave.bring_up(1'b1);
  finish_order("order_slave_reset", 3_000_000);
  tb_check(phases_contain(EndMaster, "LOAD HOLD BACKOFF QUIET PROBE"),
           "the master did not fail from HOLD after the slave's reset");
  tb_check(phases_contain(EndSlave, "CORR IDLE QUIET"),
           "the slave's reset did not fall in its probe");
  // loud blocks, then a quiet one: this HOLD failure uses a retry
  expect_retries_left(EndMaster, 2);
endtask

// A slave alone on a silent line never probes. Once it has seen a quiet block
// it waits in SEEK_LOUD, where the QUIET timeout does not run, so even a short
// timeout never ends the attempt. The master stays in reset.
localparam int ShortQuietTimeout = 2;

task automatic test_slave_alone();
  bit reached;
  cycle_budget = 1_000_000;
  repeat (4) @(posedge clk);
  slave.rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  slave.bring_up(1'b0);
  slave.apb_write(slave.addr_quiet, (ShortQuietTimeout << 24) | (8 << 16) | 16);
  start_end(EndSlave);
  wait_end_phase(EndSlave, PhProbe, 40 * ShortQuietTimeout * 1024 * 10, reached);
  tb_check(!reached, "the slave probed on a silent line");
  expect_phases(EndSlave, "QUIET");
  tb_check(slave.irq_seen[IrqAttemptFailed] == 0, $sformatf(
           "slave: %0d failed attempts on a silent line", slave.irq_seen[IrqAttemptFailed]));
  figure($sformatf(
         "slave_alone %s: slave phases %s after %0d slots, QUIET timeout %0d slots",
         cable_name,
         slave.phase_text(),
         40 * ShortQuietTimeout * 1024,
         ShortQuietTimeout * 1024
         ));
endtask

// A master alone whose own converter runs at PPM from the block's clock, so its
// slots are 9 cycles now and then: its residual check must pass into HOLD, and
// HOLD must time out with no slave. The slave stays in reset.
task automatic test_master_alone();
  bit reached;
  cycle_budget = 1_500_000;
  hek_line_config(EndSlave, "ppm", 0.0);
  hek_line_config(EndMaster, "ppm", ppm);
  repeat (4) @(posedge clk);
  master.rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  master.bring_up(1'b1);
  wait_end_phase(EndMaster, PhHold, 1_000_000, reached);
  tb_check(reached, "the master did not reach HOLD");
  wait_end_phase(EndMaster, PhBackoff, 100_000, reached);
  tb_check(reached, "the master's HOLD did not time out");
  repeat (200) @(posedge clk);
  tb_check(master.causes.size() == 1 && master.causes[0] == int'(CauseTimeout), $sformatf(
           "master causes %p, expected one TIMEOUT", master.causes));
  // a HOLD timeout with no loud block uses no retry
  expect_retries_left(EndMaster, 3);
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD BACKOFF");
  figure($sformatf(
         "master_alone %s %0.1f ppm: master phases %s", cable_name, ppm, master.phase_text()));
endtask

// Master-mode main tap: the slave-to-master path gets an extra delay of
// point/8 symbol, so the far end's pulse reaches the master's samples at eight
// places across one symbol.
task automatic test_sweep2(int point);
  bit reached;
  real snr[NumEnds];
  real delay;
  delay = real'(point) / real'(SweepPoints);
  hek_line_config(EndMaster, "delay", delay);
  begin_link(4_000_000);
  start_both_in_one_slot();
  wait_link(1_500_000, reached);
  if (!reached) return;
  run_data(SweepDataSymbols, snr);
  figure($sformatf(
         "sweep2 %s point %0d delay %0.3f: far-end phase at the master %0.3f symbol, SNR master %0.2f dB slave %0.2f dB, errors %0d and %0d",
         cable_name,
         point,
         delay,
         hek_line_far_phase(
             EndMaster
         ),
         snr[EndMaster],
         snr[EndSlave],
         symbol_errors[EndMaster],
         symbol_errors[EndSlave]
         ));
  check_link_snr($sformatf("sweep2 point %0d", point));
  expect_phases(EndMaster, "QUIET PROBE CORR LOAD HOLD CONV DATA");
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
endtask

// Documented start orders on a drawn line. The seed draws a one-way delay of up to
// 40 symbols, taken both ways, the slave's clock offset within 100 ppm either way
// (the suite line's PPM is not used) and the place of its converter's instants in
// the cycle, and then the gaps between the STARTs. Both ends must come to DATA
// without a link loss or a failed attempt beyond the order's own, hold it for
// 20,000 symbols after the later entry and meet the SNR and error checks.
localparam real DrawnDelayMax = 40.0;
localparam real DrawnPpmMax = 100.0;
localparam longint DrawnDataSymbols = 20_000;
localparam longint DrawnLinkCycles = 2_000_000;
localparam longint DrawnProbeCycles = (longint'(PnPeriod) + longint'(LeadInSlots)) * 10;

typedef enum int {
  DrawnTogether,
  DrawnMasterFirst,
  DrawnSlaveFirst,
  DrawnSlaveInProbe
} tb_drawn_order_e;

function automatic real draw_real(real low, real high);
  return low + (high - low) * real'(rng_range(0, 1_000_000)) / 1.0e6;
endfunction

task automatic test_order_drawn(tb_drawn_order_e order);
  bit reached;
  real snr[NumEnds];
  real delay;
  real slave_ppm;
  int skew;
  int gap;
  int master_failures;
  longint start;
  longint limit;
  string master_phases;
  delay = draw_real(0.0, DrawnDelayMax);
  slave_ppm = draw_real(-DrawnPpmMax, DrawnPpmMax);
  skew = rng_range(0, 31);
  hek_line_config(EndMaster, "delay", delay);
  hek_line_config(EndSlave, "delay", delay);
  hek_line_config(EndSlave, "ppm", slave_ppm);
  hek_line_config(EndSlave, "adc_skew", real'(skew));
  master_failures = 0;
  master_phases = "QUIET PROBE CORR LOAD HOLD CONV DATA";
  limit = DrawnLinkCycles;
  begin_link(DrawnLinkCycles + 4 * DrawnProbeCycles);

  // the STARTs
  gap = 0;
  case (order)
    DrawnTogether: start_both_in_one_slot();
    DrawnMasterFirst: begin
      // inside the master's quiet window, so that the slave sees a quiet block first
      gap = rng_range(100, 3_000);
      start_end(EndMaster);
      repeat (gap) @(posedge clk);
      start_end(EndSlave);
    end
    DrawnSlaveFirst: begin
      gap = rng_range(1_000, 100_000);
      start_end(EndSlave);
      repeat (gap) @(posedge clk);
      start_end(EndMaster);
    end
    default: begin
      gap = rng_range(0, int'(DrawnProbeCycles));
      start_end(EndMaster);
      wait_end_phase(EndMaster, PhProbe, 100_000, reached);
      tb_check(reached, "the master did not reach PROBE");
      repeat (gap) @(posedge clk);
      start_end(EndSlave);
      master_failures = 1;
      master_phases = "QUIET PROBE CORR LOAD HOLD BACKOFF QUIET PROBE CORR LOAD HOLD CONV DATA";
      limit += DrawnProbeCycles;
    end
  endcase

  // both in DATA, or the first sign that the order went astray
  start   = cycle;
  reached = 1'b0;
  while (cycle - start < limit) begin
    @(posedge clk);
    if (end_phase(EndMaster) == PhData && end_phase(EndSlave) == PhData) begin
      reached = 1'b1;
      break;
    end
    if (master.irq_seen[IrqLinkDown] > 0 || slave.irq_seen[IrqLinkDown] > 0 ||
        slave.irq_seen[IrqAttemptFailed] > 0 ||
        master.irq_seen[IrqAttemptFailed] > master_failures) begin
      break;
    end
  end
  repeat (2) @(posedge clk);
  figure($sformatf(
         "ORDER_DRAWN test=%s cable=%s delay=%0.3f slave_ppm=%0.2f slave_skew=%0d gap_cycles=%0d linked=%0d slave_m_c=%0d slave_mc_to_data=%0d slave_probe_end_to_data=%0d slave_phase_mc=%0.3f master_probe_end_to_data=%0d link_downs=%0d/%0d failed_attempts=%0d/%0d",
         test_name, cable_name, delay, slave_ppm, skew, gap, reached, slave.converge_entry_slot,
         slave.data_entry_slot < 0 ? -1 : slave.data_entry_slot - slave.converge_entry_slot,
         slave.data_entry_slot < 0 ? -1 : data_after_probe(EndSlave), slave.converge_far_phase,
         master.data_entry_slot < 0 ? -1 : data_after_probe(EndMaster),
         master.irq_seen[IrqLinkDown], slave.irq_seen[IrqLinkDown],
         master.irq_seen[IrqAttemptFailed], slave.irq_seen[IrqAttemptFailed]));
  tb_check(reached, $sformatf("no link: master %s, slave %s", master.phase_text(),
                              slave.phase_text()));
  if (!reached) return;

  // 20,000 symbols each way with no link loss
  run_data(DrawnDataSymbols, snr);
  report_link(test_name, snr);
  tb_check(master.irq_seen[IrqLinkDown] == 0 && slave.irq_seen[IrqLinkDown] == 0,
           "a link loss on the way");
  tb_check(data_after_probe(EndSlave) <= 60_000,
           "slave DATA later than 60,000 symbols after its probe");
  expect_phases(EndMaster, master_phases);
  expect_phases(EndSlave, "QUIET PROBE CORR LOAD CONV DATA");
  tb_check(master.irq_seen[IrqAttemptFailed] == master_failures, $sformatf(
           "master: %0d failed attempts, expected %0d", master.irq_seen[IrqAttemptFailed],
           master_failures));
  if (order == DrawnSlaveInProbe) expect_retries_left(EndMaster, 3);
endtask

task automatic run_test();
  int point;
  case (test_name)
    "link2": test_link2();
    "order_together": test_order_together();
    "order_master_first": test_order_master_first();
    "order_slave_first": test_order_slave_first();
    "order_slave_in_probe": test_order_slave_in_probe();
    "order_slave_resid": test_order_slave_resid();
    "order_master_resid": test_order_master_resid();
    "order_retrain_master": test_order_retrain(EndMaster);
    "order_retrain_slave": test_order_retrain(EndSlave);
    "order_slave_reset": test_order_slave_reset();
    "slave_alone": test_slave_alone();
    "master_alone": test_master_alone();
    "gate_bound": test_gate_bound(GateBoundWindows);
    "gate_bound_max": test_gate_bound(GateBoundMax);
    "gate_timeout": test_gate_timeout();
    "order_drawn_together": test_order_drawn(DrawnTogether);
    "order_drawn_master_first": test_order_drawn(DrawnMasterFirst);
    "order_drawn_slave_first": test_order_drawn(DrawnSlaveFirst);
    "order_drawn_slave_in_probe": test_order_drawn(DrawnSlaveInProbe);
    default: begin
      if (test_name.len() == 8 && test_name.substr(0, 6) == "sweep2_") begin
        point = test_name.substr(7, 7).atoi();
        test_sweep2(point);
      end else begin
        tb_error($sformatf("unknown test %s", test_name));
      end
    end
  endcase
  repeat (20) @(posedge clk);
endtask
