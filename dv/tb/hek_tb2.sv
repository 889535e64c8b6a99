// Helike-EC link testbench: a master and a slave back to back over one cable
`timescale 1ps / 1ps

module hek_tb2;
  import hek_pkg::*;
  import hek_tb_pkg::*;
  import hek_tb2_pkg::*;

  // 75 MHz, 13.333 ns
  localparam int HighPs = 6667;
  localparam int LowPs = 6666;
  localparam int MaxErrorLines = 20;

  // test selection
  string test_name;
  string cable_name;
  string table_path;
  real ppm;
  int seed;
  longint cycle_budget;

  logic clk;
  longint cycle;

  // both instances share the simulation clock; each paces itself by its ADC strobes
  hek_tb2_end #(.End(EndMaster)) master (.clk(clk));
  hek_tb2_end #(.End(EndSlave)) slave (.clk(clk));

  initial begin
    clk = 1'b0;
    forever begin
      #(HighPs) clk = 1'b1;
      #(LowPs) clk = 1'b0;
    end
  end

  // verdict
  int errors;
  int error_lines;
  bit test_done;
  string figures[$];

  function automatic void tb_error(string message);
    errors++;
    if (error_lines < MaxErrorLines) begin
      $display("ERROR seed=%0d cycle=%0d: %s", seed, cycle, message);
    end
    error_lines++;
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_error(message);
  endfunction

  function automatic void figure(string text);
    figures.push_back(text);
    $display("%s", text);
  endfunction

  function automatic int total_errors();
    return errors + master.errors + slave.errors;
  endfunction

  function automatic void finish_test(string reason = "");
    if (test_done) return;
    test_done = 1'b1;
    if (reason != "") $display("NOTE %s", reason);
    $display("PHASES master: %s", master.phase_times());
    $display("PHASES slave: %s", slave.phase_times());
    if (total_errors() == 0) begin
      $display("VERDICT %s cable=%s ppm=%0.1f seed=%0d cycles=%0d: PASSED", test_name, cable_name,
               ppm, seed, cycle);
      $finish;
    end else begin
      $display("VERDICT %s cable=%s ppm=%0.1f seed=%0d cycles=%0d: FAILED (%0d errors)", test_name,
               cable_name, ppm, seed, cycle, total_errors());
      $fatal(1, "test failed");
    end
  endfunction

  final begin
    if (!test_done) begin
      $display("VERDICT %s cable=%s ppm=%0.1f seed=%0d cycles=%0d: FAILED (stopped before the end)",
               test_name, cable_name, ppm, seed, cycle);
    end
  end

  // probe points and ports of either end
  function automatic hek_phase_e end_phase(int end_index);
    return end_index == EndMaster ? hek_phase_e'(master.dut.phase) : hek_phase_e'(slave.dut.phase);
  endfunction

  function automatic longint taken_count(int end_index);
    return end_index == EndMaster ? longint'(master.taken_record.size()) :
        longint'(slave.taken_record.size());
  endfunction

  function automatic int taken_symbol(int end_index, longint k);
    if (k < 0 || k >= taken_count(end_index)) return 2;
    return end_index == EndMaster ? int'(master.taken_record[k]) : int'(slave.taken_record[k]);
  endfunction

  // line: both blocks' outputs in, both ADC inputs out for the next cycle
  function automatic void step_line();
    int strobe[NumEnds];
    int data  [NumEnds];
    if (!master.rst_n) hek_line_config(EndMaster, "pair_restart", 0.0);
    if (!slave.rst_n) hek_line_config(EndSlave, "pair_restart", 0.0);
    hek_line_drive(EndMaster, int'(master.dac_strobe), int'(master.dac_symbol),
                   int'(master.pi_step), int'(master.pi_dir));
    hek_line_drive(EndSlave, int'(slave.dac_strobe), int'(slave.dac_symbol), int'(slave.pi_step),
                   int'(slave.pi_dir));
    hek_line_cycle();
    for (int e = 0; e < NumEnds; e++) hek_line_adc(e, strobe[e], data[e]);
    master.adc_strobe <= strobe[EndMaster] != 0;
    master.adc_data <= AdcWidth'(data[EndMaster]);
    slave.adc_strobe <= strobe[EndSlave] != 0;
    slave.adc_data <= AdcWidth'(data[EndSlave]);
  endfunction

  // Decisions of each end against the PCS symbols the other end took. The
  // offset is found from the first decisions of every DATA stretch and then held.
  localparam int SyncLength = 48;
  localparam longint SyncSpan = 4096;

  bit check_on;
  bit synced[NumEnds];
  int sync_buffer[NumEnds][$];
  longint sync_offset[NumEnds];
  longint decisions[NumEnds];
  longint symbol_errors[NumEnds];
  longint syncs[NumEnds];
  bit was_data[NumEnds];

  function automatic void check_decision(int end_index, int value);
    int other;
    longint newest;
    bit found;
    other = 1 - end_index;
    if (!synced[end_index]) begin
      sync_buffer[end_index].push_back(value);
      if (sync_buffer[end_index].size() < SyncLength) return;
      newest = taken_count(other) - longint'(SyncLength);
      found  = 1'b0;
      for (
          longint offset = newest; offset >= 0 && offset > newest - SyncSpan && !found; offset--
      ) begin
        found = 1'b1;
        foreach (sync_buffer[end_index][i]) begin
          if (taken_symbol(other, offset + longint'(i)) != sync_buffer[end_index][i]) begin
            found = 1'b0;
            break;
          end
        end
        if (found) sync_offset[end_index] = offset;
      end
      if (!found) begin
        tb_error($sformatf(
                 "%s: the first decisions in DATA match no stretch of the %s's symbols",
                 end_name(
                     end_index
                 ),
                 end_name(
                     other
                 )
                 ));
        symbol_errors[end_index] += longint'(SyncLength);
      end
      synced[end_index] = 1'b1;
      syncs[end_index]++;
      decisions[end_index] += longint'(SyncLength);
      sync_offset[end_index] += longint'(SyncLength);
      sync_buffer[end_index].delete();
      return;
    end
    if (taken_symbol(other, sync_offset[end_index]) != value) symbol_errors[end_index]++;
    sync_offset[end_index]++;
    decisions[end_index]++;
  endfunction

  function automatic void check_decisions();
    bit valid[NumEnds];
    int value[NumEnds];
    valid[EndMaster] = master.rst_n && master.pcs_rx_valid;
    valid[EndSlave]  = slave.rst_n && slave.pcs_rx_valid;
    value[EndMaster] = pam3_value(master.pcs_rx_symbol);
    value[EndSlave]  = pam3_value(slave.pcs_rx_symbol);
    for (int e = 0; e < NumEnds; e++) begin
      if (check_on && valid[e]) check_decision(e, value[e]);
      if (was_data[e] && end_phase(e) != PhData) begin
        synced[e] = 1'b0;
        sync_buffer[e].delete();
      end
      was_data[e] = end_phase(e) == PhData;
    end
  endfunction

  always @(posedge clk) begin : line_and_checkers
    check_decisions();
    step_line();
    cycle <= cycle + 1;
    if (master.abort_request || slave.abort_request)
      finish_test("stopped after the first mismatches");
    if (cycle_budget > 0 && cycle > cycle_budget) begin
      tb_error($sformatf("watchdog: the test ran past its budget of %0d cycles", cycle_budget));
      finish_test("watchdog");
    end
  end

  `include "hek_tb2_tests.svh"
  `include "hek_tb2_gate.svh"

  initial begin : main
    string ppm_text;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "link2";
    if (!$value$plusargs("CABLE=%s", cable_name)) cable_name = "c1000";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("PPM=%s", ppm_text)) ppm = ppm_text.atoreal();
    else ppm = 0.0;
    if (!$value$plusargs("TABLE=%s", table_path)) begin
      table_path = {"dv/tests/cases/", cable_name, ".tab"};
    end
    rng_seed(seed);
    $display("hek_tb2: test %s cable %s ppm %0.1f seed %0d", test_name, cable_name, ppm, seed);

    master.end_init(seed);
    slave.end_init(seed);
    if (hek_line_init(table_path, seed) != 0) begin
      tb_error($sformatf("the line could not load %s", table_path));
      finish_test("no line");
    end
    // the slave's converter runs at PPM from the master's, from a random place in the cycle
    hek_line_config(EndSlave, "ppm", ppm);
    hek_line_config(EndSlave, "adc_skew", real'(rng_range(0, 31)));

    run_test();
    finish_test();
  end

endmodule
