// Helike-EC top-level testbench
`timescale 1ps / 1ps

module hek_tb;
  import hek_pkg::*;
  import hek_tb_pkg::*;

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

  // clock and reset
  logic clk;
  logic rst_n;

  // ports of the block
  logic adc_strobe;
  logic [AdcWidth-1:0] adc_data;
  logic dac_strobe;
  logic [1:0] dac_symbol;
  logic pcs_tx_req;
  logic [1:0] pcs_tx_symbol;
  logic pcs_rx_valid;
  logic [1:0] pcs_rx_symbol;
  logic pi_step;
  logic pi_dir;
  logic psel;
  logic penable;
  logic pwrite;
  logic [7:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // cycle count and slot from probe start, kept by the scoreboard
  longint cycle;
  longint tb_slot;
  longint attempt_slot;

  // verdict bookkeeping
  int errors;
  int error_lines;
  bit test_done;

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

  initial begin
    clk = 1'b0;
    forever begin
      #(HighPs) clk = 1'b1;
      #(LowPs) clk = 1'b0;
    end
  end

  // failure reporting
  function automatic void tb_error(string message);
    errors++;
    if (error_lines < MaxErrorLines) begin
      $display("ERROR seed=%0d cycle=%0d slot=%0d: %s", seed, cycle, attempt_slot, message);
    end
    error_lines++;
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_error(message);
  endfunction

  // one verdict line per run; a failed run exits non-zero
  function automatic void finish_test(string reason = "");
    if (test_done) return;
    test_done = 1'b1;
    if (reason != "") $display("NOTE %s", reason);
    if (errors == 0) begin
      $display("VERDICT %s cable=%s ppm=%0.1f seed=%0d cycles=%0d: PASSED", test_name, cable_name,
               ppm, seed, cycle);
      $finish;
    end else begin
      $display("VERDICT %s cable=%s ppm=%0.1f seed=%0d cycles=%0d: FAILED (%0d errors)", test_name,
               cable_name, ppm, seed, cycle, errors);
      $fatal(1, "test failed");
    end
  endfunction

  // a run stopped by an assertion or $stop still leaves a verdict
  final begin
    if (!test_done) begin
      $display("VERDICT %s cable=%s ppm=%0.1f seed=%0d cycles=%0d: FAILED (stopped before the end)",
               test_name, cable_name, ppm, seed, cycle);
    end
  end

  `include "hek_tb_regs.svh"
  `include "hek_tb_bfm.svh"
  `include "hek_tb_data_snr.svh"
  `include "hek_tb_scoreboard.svh"
  `include "hek_tb_tests.svh"
  `include "hek_tb_corner.svh"
  `include "hek_tb_tail.svh"
  `include "hek_tb_timing.svh"

  initial begin : main
    string ppm_text;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    adc_strobe = 1'b0;
    adc_data = '0;
    pcs_tx_symbol = 2'b00;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_apb";
    if (!$value$plusargs("CABLE=%s", cable_name)) cable_name = "c_noecho";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("PPM=%s", ppm_text)) ppm = ppm_text.atoreal();
    else ppm = 0.0;
    if (!$value$plusargs("TABLE=%s", table_path)) begin
      table_path = {"dv/tests/cases/", cable_name, ".tab"};
    end
    if (!$value$plusargs("APB_TRACE=%d", apb_trace)) apb_trace = 1'b0;
    // debugging aid: count mismatches but run the test to its end
    if (!$value$plusargs("KEEP_GOING=%d", keep_going)) keep_going = 1'b0;
    if (!$value$plusargs("TAP_DUMP=%d", tap_dump)) tap_dump = 1'b0;
    if (!$value$plusargs("TRACE_FIRST=%d", trace_first)) trace_first = -1;
    if (!$value$plusargs("TRACE_LAST=%d", trace_last)) trace_last = -1;
    // debugging aid: run against a block that predates the echo tail, with the
    // model's tail off and the tail registers left alone; never in the suite
    if (!$value$plusargs("NO_TAIL_BLOCK=%d", no_tail_block)) no_tail_block = 1'b0;
    if (no_tail_block) $display("NOTE the block has no echo tail: the model's tail is off");
    // debugging aid: look past an assertion inside the block; never in the suite
    if ($test$plusargs("RTL_ASSERT_OFF")) begin
      $display("NOTE the block's own assertions are off");
      $assertoff(0, dut);
    end
    rng_seed(seed);
    $display("hek_tb: test %s cable %s ppm %0.1f seed %0d", test_name, cable_name, ppm, seed);

    regs_init();
    scoreboard_init();
    channel_restart();

    run_test();
    finish_test();
  end

endmodule
