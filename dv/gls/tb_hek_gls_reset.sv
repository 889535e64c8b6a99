// Gate-level reset check: the netlist starts from X and must leave reset with known outputs
`timescale 1ns / 1ps

module tb_hek_gls_reset;

  localparam real HalfPeriod = 6.667;
  localparam int ResetCycles = 8;
  localparam int IdleCycles = 2000;
  localparam int TrainCycles = 20000;
  localparam int StrobeSpacing = 5;
  localparam logic [7:0] AddrId = 8'h00;
  localparam logic [7:0] AddrTrain = 8'h08;
  localparam logic [7:0] AddrStatus = 8'h0C;
  localparam logic [31:0] IdValue = 32'h4845_4B01;
  localparam logic [31:0] TrainStartRetries3 = 32'h0000_0031;

  // A two-state clock, so that time zero shows no falling edge
  bit clk;
  logic rst_n;
  logic adc_strobe;
  logic [11:0] adc_data;
  logic [1:0] pcs_tx_symbol;
  logic psel;
  logic penable;
  logic pwrite;
  logic [7:0] paddr;
  logic [31:0] pwdata;

  logic dac_strobe;
  logic [1:0] dac_symbol;
  logic pcs_tx_req;
  logic pcs_rx_valid;
  logic [1:0] pcs_rx_symbol;
  logic pi_step;
  logic pi_dir;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int errors;
  int cycle;
  bit in_reset;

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

  initial forever #(HalfPeriod) clk = ~clk;

  // ADC samples at 15 MS/s with known values
  always @(posedge clk) begin
    adc_strobe <= rst_n && (cycle % StrobeSpacing == 0);
    adc_data   <= 12'($urandom_range(0, 4095));
    cycle      <= cycle + 1;
  end

  function automatic logic [47:0] outputs();
    return {
      dac_strobe,
      dac_symbol,
      pcs_tx_req,
      pcs_rx_valid,
      pcs_rx_symbol,
      pi_step,
      pi_dir,
      prdata,
      pready,
      pslverr,
      irq
    };
  endfunction

  // Outputs sampled just before each rising edge
  always @(negedge clk) begin
    if ($isunknown(outputs())) begin
      errors++;
      if (errors <= 10) $display("cycle %0d: unknown output bits %b", cycle, outputs());
    end else if (in_reset && outputs() != '0) begin
      errors++;
      if (errors <= 10) $display("cycle %0d: output not zero in reset %h", cycle, outputs());
    end
  end

  task automatic apb(input bit write, input logic [7:0] addr, input logic [31:0] data,
                     output logic [31:0] read_data);
    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    if (pslverr) begin
      errors++;
      $display("APB %s at 0x%02x ended with pslverr", write ? "write" : "read", addr);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    in_reset      = 1'b1;
    cycle         = 0;
    rst_n         = 1'b0;
    adc_strobe    = 1'b0;
    adc_data      = '0;
    pcs_tx_symbol = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;

    // Reset from X: outputs are zero before the first clock edge, then the reset
    // is released on a falling edge
    #(HalfPeriod / 2);
    if ($isunknown(outputs()) || outputs() != '0) begin
      errors++;
      $display("outputs before the first clock edge in reset: %b", outputs());
    end
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // Idle with ADC strobes, then the ID register
    repeat (IdleCycles) @(posedge clk);
    apb(1'b0, AddrId, '0, value);
    if (value !== IdValue) begin
      errors++;
      $display("HEK_ID reads 0x%08x, expected 0x%08x", value, IdValue);
    end

    // Start a training attempt and let it run
    apb(1'b1, AddrTrain, TrainStartRetries3, value);
    repeat (TrainCycles) @(posedge clk);
    apb(1'b0, AddrStatus, '0, value);
    if (value[3:0] == 4'd0) begin
      errors++;
      $display("the phase is still IDLE after START (HEK_STATUS 0x%08x)", value);
    end

    $display("gate-level reset: %0d cycles, %0d errors", cycle, errors);
    if (errors != 0) $error("gate-level reset check failed");
    $finish;
  end

endmodule
