`timescale 1ns / 1ps
// Unit testbench of hek_regs, with the expected map typed from the specification
module tb_hek_regs;
  import hek_pkg::*;

  import "DPI-C" function int hek_header_offset(input int index);
  import "DPI-C" function longint hek_header_reset(input int offset);
  import "DPI-C" function longint hek_header_fields(input int offset);

  typedef enum int {
    AccessRw,
    AccessRo,
    AccessWo,
    AccessW1c
  } access_e;

  // register map of the specification
  localparam int NumRegs = 30;
  localparam logic [31:0] NoReset = 32'hDEAD_BEEF;

  logic [7:0] map_offset[NumRegs];
  access_e map_access[NumRegs];
  logic [31:0] map_fields[NumRegs];
  logic [31:0] map_reset[NumRegs];
  string map_name[NumRegs];

  task automatic define_reg(input int index, input string name, input logic [7:0] offset,
                            input access_e access, input logic [31:0] fields,
                            input logic [31:0] reset_value);
    map_name[index]   = name;
    map_offset[index] = offset;
    map_access[index] = access;
    map_fields[index] = fields;
    map_reset[index]  = reset_value;
  endtask

  task automatic define_map();
    define_reg(0, "HEK_ID", 8'h00, AccessRo, 32'hFFFF_FFFF, 32'h4845_4B01);
    define_reg(1, "HEK_CTRL", 8'h04, AccessRw, 32'h0000_F71F, 32'h0000_3100);
    define_reg(2, "HEK_TRAIN", 8'h08, AccessRw, 32'h0000_0033, 32'h0000_0030);
    define_reg(3, "HEK_STATUS", 8'h0C, AccessRo, 32'h0003_073F, NoReset);
    define_reg(4, "HEK_IRQ_STATUS", 8'h10, AccessW1c, 32'h0000_00FF, 32'h0000_0000);
    define_reg(5, "HEK_IRQ_ENABLE", 8'h14, AccessRw, 32'h0000_00FF, 32'h0000_0000);
    define_reg(6, "HEK_TDR", 8'h18, AccessRo, 32'hFFFF_F0FF, NoReset);
    define_reg(7, "HEK_TDR_START", 8'h1C, AccessRw, 32'h0000_00FF, 32'h0000_0008);
    define_reg(8, "HEK_QUIET", 8'h20, AccessRw, 32'hFFFF_FFFF, 32'h4008_0010);
    define_reg(9, "HEK_RESID", 8'h24, AccessRw, 32'h00FF_FFFF, 32'h007A_0040);
    define_reg(10, "HEK_CLIP", 8'h28, AccessRw, 32'h0000_FFFF, 32'h0000_0010);
    define_reg(11, "HEK_CONVERGE", 8'h2C, AccessRw, 32'h00FF_0FFF, 32'h0040_0A30);
    define_reg(12, "HEK_MSE_THR", 8'h30, AccessRw, 32'hFFFF_FFFF, 32'h4000_1000);
    define_reg(13, "HEK_BACKOFF", 8'h34, AccessRw, 32'hFF07_FFFF, 32'h4004_ACE1);
    define_reg(14, "HEK_EC_GEAR", 8'h38, AccessRw, 32'h00FF_FFFF, 32'h000D_CCAB);
    define_reg(15, "HEK_FFE_GEAR", 8'h3C, AccessRw, 32'h00FF_FFFF, 32'h0006_C4A2);
    define_reg(16, "HEK_DFE_GEAR", 8'h40, AccessRw, 32'h00FF_FFFF, 32'h0006_C4A2);
    define_reg(17, "HEK_TIMING", 8'h44, AccessRw, 32'h0000_0F0F, 32'h0000_0D03);
    define_reg(18, "HEK_STEP", 8'h48, AccessWo, 32'h0000_0003, 32'h0000_0000);
    define_reg(19, "HEK_AGC", 8'h4C, AccessRw, 32'h03FF_FF3F, 32'h01F4_4010);
    define_reg(20, "HEK_AGC_DC", 8'h50, AccessRo, 32'hFFFF_F03F, NoReset);
    define_reg(21, "HEK_MSE", 8'h54, AccessRo, 32'h000F_FFFF, NoReset);
    define_reg(22, "HEK_PN_SEED", 8'h58, AccessRw, 32'h0000_7FFF, 32'h0000_0089);
    define_reg(23, "HEK_COEF_SEL", 8'h5C, AccessRw, 32'h0000_03FF, 32'h0000_0000);
    define_reg(24, "HEK_COEF_DATA", 8'h60, AccessRo, 32'h800F_FFFF, NoReset);
    define_reg(25, "HEK_DC_CFG", 8'h64, AccessRw, 32'h0000_000F, 32'h0000_000E);
    define_reg(26, "HEK_PEER", 8'h68, AccessRw, 32'h00FF_F3FF, 32'h0020_4224);
    define_reg(27, "HEK_DATA_GATE", 8'h6C, AccessRw, 32'h00FF_FFFF, 32'h0080_01B7);
    define_reg(28, "HEK_TAIL", 8'h70, AccessRw, 32'h0001_F10F, 32'h0001_2105);
    define_reg(29, "HEK_TAIL_GAIN", 8'h74, AccessRo, 32'hFFFF_FFFF, NoReset);
  endtask

  // START and STOP of HEK_TRAIN and all of HEK_STEP are write-only and read 0
  function automatic logic [31:0] readable(int index);
    if (map_access[index] == AccessWo) return '0;
    if (map_offset[index] == 8'h08) return 32'h0000_0030;
    return map_fields[index];
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [7:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  hek_train_status_t train_status = '0;
  hek_irq_t probe_events = '0;
  hek_ec_status_t ec_status = '0;
  logic [AgcCodeWidth-1:0] agc_code = '0;
  logic signed [DcWidth-1:0] dc = '0;
  logic [MseWidth-1:0] mse = '0;
  hek_coef_rsp_t ec_coef = '0;
  hek_coef_rsp_t ffe_coef = '0;
  hek_coef_rsp_t dfe_coef = '0;
  hek_tail_gain_t tail_gain = '0;
  hek_cfg_t cfg;
  hek_cmd_t cmd;
  hek_coef_req_t coef_req;
  logic irq;

  hek_regs u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .train_status_i(train_status),
      .probe_events_i(probe_events),
      .ec_status_i   (ec_status),
      .agc_code_i    (agc_code),
      .dc_i          (dc),
      .mse_i         (mse),
      .ec_coef_i     (ec_coef),
      .ffe_coef_i    (ffe_coef),
      .dfe_coef_i    (dfe_coef),
      .tail_gain_i   (tail_gain),
      .cfg_o         (cfg),
      .cmd_o         (cmd),
      .coef_req_o    (coef_req),
      .irq_o         (irq)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;

  task automatic expect_equal(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s: got 0x%08h, expected 0x%08h", what, actual, expected);
    end
  endtask

  // reference state of the testbench
  logic [31:0] shadow[NumRegs];
  logic [7:0] irq_expected;
  logic [CoefWidth-1:0] coef_expected;
  logic coef_valid_expected;
  logic coef_data_known;

  // command monitor
  int start_pulses;
  int stop_pulses;
  int seed_pulses;
  int step_pulses;
  int request_pulses;
  logic last_step_dir;
  logic [1:0] last_retries;
  logic [15:0] last_seed;
  hek_coef_req_t last_request;
  hek_cmd_t cmd_before;
  logic request_before;

  task automatic clear_pulse_counts();
    start_pulses = 0;
    stop_pulses = 0;
    seed_pulses = 0;
    step_pulses = 0;
    request_pulses = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd.start) begin
        start_pulses++;
        last_retries = cfg.retries;
      end
      if (cmd.stop) stop_pulses++;
      if (cmd.seed_load) begin
        seed_pulses++;
        last_seed = cfg.backoff_seed;
      end
      if (cmd.step) begin
        step_pulses++;
        last_step_dir = cmd.step_dir;
      end
      if (coef_req.start) begin
        request_pulses++;
        last_request = coef_req;
      end
      // every command is a single-cycle pulse, APB writes are never back to back
      if ((cmd & cmd_before) != '0 || (coef_req.start && request_before)) begin
        errors++;
        $error("command pulse longer than one cycle");
      end
    end
    cmd_before = cmd;
    request_before = coef_req.start;
  end

  // APB master
  // Drives a setup phase and then access cycles until pready, checking that the
  // transfer waits exactly one cycle. Inputs change 1 ns after the rising edge and
  // outputs are sampled on the falling edge.
  task automatic apb(input logic write, input logic [7:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error, input bit at_once = 0);
    int cycles;
    if (!at_once) begin
      @(posedge clk);
      #1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    expect_equal("pready in setup phase", 32'(pready), 0);
    @(posedge clk);
    #1;
    penable = 1'b1;
    cycles  = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (!pready && cycles < 4);
    expect_equal($sformatf("access cycles at 0x%02h", address), cycles, 2);
    read_data = prdata;
    error = pslverr;
    if (write || error) expect_equal("prdata outside a completing read", prdata, 0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_word(input logic [7:0] address, input logic [31:0] data,
                            input logic error_expected);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    expect_equal($sformatf("pslverr of write to 0x%02h", address), 32'(error), 32'(error_expected));
  endtask

  task automatic read_word(input logic [7:0] address, output logic [31:0] data,
                           input logic error_expected, input bit at_once = 0);
    logic error;
    apb(1'b0, address, '0, data, error, at_once);
    expect_equal($sformatf("pslverr of read from 0x%02h", address), 32'(error),
                 32'(error_expected));
  endtask

  function automatic int index_of(logic [7:0] offset);
    for (int i = 0; i < NumRegs; i++) begin
      if (map_offset[i] == offset) return i;
    end
    return -1;
  endfunction

  // value a read must return, from the reference state and the driven inputs
  function automatic logic [31:0] expected_read(int index);
    logic [31:0] value;
    value = '0;
    case (map_offset[index])
      8'h0C: begin
        value[3:0]  = train_status.phase;
        value[5:4]  = train_status.retries_left;
        value[10:8] = train_status.cause;
        value[16]   = train_status.phase == PhData;
        value[17]   = train_status.gate_expired;
      end
      8'h10:   value[7:0] = irq_expected;
      8'h18: begin
        value[7:0]   = ec_status.tdr_lag;
        value[31:12] = ec_status.tdr_amplitude;
      end
      8'h50: begin
        value[5:0]   = agc_code;
        value[31:12] = dc;
      end
      8'h54:   value[19:0] = mse;
      8'h74:   value = tail_gain;
      8'h60: begin
        value[19:0] = coef_expected;
        value[31]   = coef_valid_expected;
      end
      default: value = shadow[index] & readable(index);
    endcase
    return value;
  endfunction

  // The map gives no reset value for DATA of HEK_COEF_DATA, so only VALID is
  // compared until the first capture.
  function automatic logic [31:0] compare_mask(int index);
    if (map_offset[index] == 8'h60 && !coef_data_known) return 32'h8000_0000;
    return 32'hFFFF_FFFF;
  endfunction

  // register word as the specification places the fields seen on cfg_o
  function automatic logic [31:0] cfg_word(logic [7:0] offset);
    logic [31:0] word;
    word = '0;
    case (offset)
      8'h04: begin
        word[0] = cfg.role;
        word[1] = cfg.ec_freeze;
        word[2] = cfg.ffe_freeze;
        word[3] = cfg.dfe_freeze;
        word[4] = cfg.timing_freeze;
        word[10:8] = cfg.conv_latency;
        word[15:12] = cfg.ffe_main;
      end
      8'h08:   word[5:4] = cfg.retries;
      8'h1C:   word[7:0] = cfg.tdr_start;
      8'h20: begin
        word[15:0]  = cfg.quiet_thr;
        word[23:16] = cfg.quiet_blocks;
        word[31:24] = cfg.quiet_timeout;
      end
      8'h24: begin
        word[15:0]  = cfg.resid_thr;
        word[19:16] = cfg.settle_exp;
        word[23:20] = cfg.check_shift;
      end
      8'h28:   word[15:0] = cfg.clip_limit;
      8'h2C: begin
        word[7:0]   = cfg.conv_timeout;
        word[11:8]  = cfg.hold_exp;
        word[23:16] = cfg.act_min;
      end
      8'h30: begin
        word[15:0]  = cfg.data_thr;
        word[31:16] = cfg.loss_thr;
      end
      8'h34: begin
        word[15:0]  = cfg.backoff_seed;
        word[18:16] = cfg.backoff_width;
        word[31:24] = cfg.backoff_unit;
      end
      8'h38:   word[23:0] = {cfg.ec_gears.g2, cfg.ec_gears.g1, cfg.ec_gears.g0};
      8'h3C:   word[23:0] = {cfg.ffe_gears.g2, cfg.ffe_gears.g1, cfg.ffe_gears.g0};
      8'h40:   word[23:0] = {cfg.dfe_gears.g2, cfg.dfe_gears.g1, cfg.dfe_gears.g0};
      8'h44: begin
        word[3:0]  = cfg.kp_shift;
        word[11:8] = cfg.ki_shift;
      end
      8'h4C: begin
        word[5:0]   = cfg.agc_init;
        word[15:8]  = cfg.agc_blocks;
        word[25:16] = cfg.agc_target;
      end
      8'h58:   word[14:0] = cfg.pn_seed;
      8'h5C: begin
        word[7:0] = coef_req.index;
        word[9:8] = coef_req.bank;
      end
      8'h64:   word[3:0] = cfg.dc_shift;
      8'h68: begin
        word[9:0]   = cfg.peer_blocks;
        word[15:12] = cfg.peer_timeout;
        word[23:16] = cfg.slave_quiet;
      end
      8'h6C: begin
        word[15:0]  = cfg.gate_thr;
        word[23:16] = cfg.gate_windows;
      end
      8'h70: begin
        word[3:0]   = cfg.tail_pole;
        word[8]     = cfg.tail_en;
        word[16:12] = cfg.tail_step;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // Reads every register and compares cfg_o with the reference state.
  task automatic check_all(input string when);
    logic [31:0] data;
    for (int i = 0; i < NumRegs; i++) begin
      read_word(map_offset[i], data, 1'b0);
      expect_equal($sformatf("%s: read %s", when, map_name[i]), data & compare_mask(i),
                   expected_read(i) & compare_mask(i));
      if (map_access[i] == AccessRw && map_offset[i] != 8'h14) begin
        expect_equal($sformatf("%s: fields of %s on cfg_o", when, map_name[i]), cfg_word(
                     map_offset[i]), shadow[i] & readable(i));
      end
    end
    expect_equal({when, ": irq_o"}, 32'(irq), 32'(|(irq_expected & shadow[5][7:0])));
  endtask

  task automatic reference_reset();
    for (int i = 0; i < NumRegs; i++) begin
      shadow[i] = map_reset[i];
    end
    irq_expected = '0;
    coef_expected = '0;
    coef_valid_expected = 1'b0;
    coef_data_known = 1'b0;
  endtask

  // Reference update for a write that must be accepted
  task automatic reference_write(input logic [7:0] offset, input logic [31:0] data);
    int index;
    index = index_of(offset);
    case (map_access[index])
      AccessRw:  shadow[index] = data & map_fields[index];
      AccessW1c: irq_expected = irq_expected & ~data[7:0];
      default: begin
      end
    endcase
    if (offset == 8'h5C) coef_valid_expected = 1'b0;
  endtask

  task automatic reset_dut(input int cycles);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reference_reset();
  endtask

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  task automatic drive_random_status();
    train_status.phase = hek_phase_e'($urandom_range(0, 9));
    train_status.retries_left = 2'($urandom());
    train_status.cause = hek_cause_e'($urandom_range(0, 7));
    train_status.gate_expired = 1'($urandom());
    ec_status.tdr_lag = 8'($urandom());
    ec_status.tdr_amplitude = 20'($urandom());
    agc_code = 6'($urandom());
    dc = 20'($urandom());
    mse = 20'($urandom());
    tail_gain = $urandom();
  endtask

  // Tests

  task automatic test_header();
    for (int i = 0; i < NumRegs; i++) begin
      expect_equal({"header offset of ", map_name[i]}, hek_header_offset(i), 32'(map_offset[i]));
      expect_equal({"header fields of ", map_name[i]}, 32'(hek_header_fields(map_offset[i])),
                   map_fields[i]);
      if (map_reset[i] !== NoReset) begin
        expect_equal({"header reset of ", map_name[i]}, 32'(hek_header_reset(map_offset[i])),
                     map_reset[i]);
      end
    end
    expect_equal("header offset past the map", hek_header_offset(NumRegs), 32'hFFFF_FFFF);
  endtask

  task automatic test_reset_values();
    check_all("reset values");
    // COEF_DATA has no reset value in the map, but nothing can be valid yet
    expect_equal("no request after reset", 32'(request_pulses), 0);
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] values[4];
    for (int i = 0; i < NumRegs; i++) begin
      values[0] = 32'hFFFF_FFFF;
      values[1] = 32'h0000_0000;
      values[2] = random_word();
      values[3] = random_word();
      foreach (values[v]) begin
        // commands are checked elsewhere, keep START and STOP out of this sweep
        if (map_offset[i] == 8'h08) values[v][1:0] = 2'b00;
        if (map_access[i] == AccessW1c) continue;
        write_word(map_offset[i], values[v], map_access[i] == AccessRo);
        if (map_access[i] != AccessRo) reference_write(map_offset[i], values[v]);
        read_word(map_offset[i], data, 1'b0);
        expect_equal($sformatf("readback of %s after 0x%08h", map_name[i], values[v]), data,
                     expected_read(i));
      end
    end
    check_all("after access sweep");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    clear_pulse_counts();
    for (int address = 32'h78; address <= 32'hFF; address++) begin
      if (address % 4 == 0 || address % 7 == 0) begin
        read_word(8'(address), data, 1'b1);
        expect_equal($sformatf("read data of unmapped 0x%02h", address), data, 0);
        write_word(8'(address), random_word(), 1'b1);
      end
    end
    // low address bits are ignored, also on mapped registers
    write_word(8'h07, 32'h0000_5307, 1'b0);
    reference_write(8'h04, 32'h0000_5307);
    read_word(8'h05, data, 1'b0);
    expect_equal("HEK_CTRL through 0x05", data, 32'h0000_5307);
    expect_equal("pulses from unmapped writes",
                 start_pulses + stop_pulses + seed_pulses + step_pulses + request_pulses, 0);
    check_all("after unmapped accesses");
  endtask

  // Read-only registers follow their inputs, every phase code included.
  task automatic test_status_inputs();
    logic [31:0] data;
    for (int phase = 0; phase < 10; phase++) begin
      drive_random_status();
      train_status.phase = hek_phase_e'(phase);
      @(posedge clk);
      foreach (map_offset[i]) begin
        if (map_access[i] == AccessRo && map_offset[i] != 8'h00) begin
          read_word(map_offset[i], data, 1'b0);
          expect_equal($sformatf("%s in phase %0d", map_name[i], phase), data & compare_mask(i),
                       expected_read(i) & compare_mask(i));
        end
      end
    end
  endtask

  // HEK_PEER is live, each field on cfg_o right after the completing edge of its write
  task automatic test_peer_live();
    logic [31:0] values[3];
    values = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A0C_A155};
    foreach (values[v]) begin
      write_word(8'h68, values[v], 1'b0);
      reference_write(8'h68, values[v]);
      expect_equal($sformatf("PEER_BLOCKS live after 0x%08h", values[v]), 32'(cfg.peer_blocks),
                   32'(values[v][9:0]));
      expect_equal($sformatf("PEER_TIMEOUT live after 0x%08h", values[v]), 32'(cfg.peer_timeout),
                   32'(values[v][15:12]));
      expect_equal($sformatf("SLAVE_QUIET live after 0x%08h", values[v]), 32'(cfg.slave_quiet),
                   32'(values[v][23:16]));
    end
    check_all("after HEK_PEER writes");
  endtask

  // HEK_DATA_GATE is live in the same way
  task automatic test_data_gate_live();
    logic [31:0] values[3];
    values = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA53C_0457};
    foreach (values[v]) begin
      write_word(8'h6C, values[v], 1'b0);
      reference_write(8'h6C, values[v]);
      expect_equal($sformatf("GATE_THR live after 0x%08h", values[v]), 32'(cfg.gate_thr),
                   32'(values[v][15:0]));
      expect_equal($sformatf("GATE_WINDOWS live after 0x%08h", values[v]), 32'(cfg.gate_windows),
                   32'(values[v][23:16]));
    end
    check_all("after HEK_DATA_GATE writes");
  endtask

  // TAIL_STEP holds every value from 0 to 31, bit 16 included, and reads back as written
  // even where the tail takes it as 18
  task automatic test_tail_step();
    logic [31:0] data;
    logic [31:0] word;
    for (int step = 0; step < 32; step++) begin
      word = 32'h0000_0107 | (32'(step) << 12);
      write_word(8'h70, word, 1'b0);
      reference_write(8'h70, word);
      read_word(8'h70, data, 1'b0);
      expect_equal($sformatf("HEK_TAIL with TAIL_STEP %0d", step), data, word);
      expect_equal($sformatf("TAIL_STEP %0d on cfg_o", step), 32'(cfg.tail_step), step);
    end
    write_word(8'h70, 32'h0001_0000, 1'b0);
    reference_write(8'h70, 32'h0001_0000);
    read_word(8'h70, data, 1'b0);
    expect_equal("HEK_TAIL with bit 16 alone", data, 32'h0001_0000);
    expect_equal("bit 16 alone on cfg_o", 32'(cfg.tail_step), 16);
    write_word(8'h70, 32'hFFFE_FFFF, 1'b0);
    reference_write(8'h70, 32'hFFFE_FFFF);
    read_word(8'h70, data, 1'b0);
    expect_equal("HEK_TAIL with every bit but 16", data, 32'h0000_F10F);
    check_all("after TAIL_STEP writes");
  endtask

  task automatic test_commands();
    clear_pulse_counts();
    write_word(8'h08, 32'h0000_0021, 1'b0);
    reference_write(8'h08, 32'h0000_0021);
    repeat (2) @(posedge clk);
    expect_equal("START pulses", start_pulses, 1);
    expect_equal("STOP pulses", stop_pulses, 0);
    expect_equal("RETRIES seen with START", 32'(last_retries), 2);

    clear_pulse_counts();
    write_word(8'h08, 32'h0000_0012, 1'b0);
    reference_write(8'h08, 32'h0000_0012);
    repeat (2) @(posedge clk);
    expect_equal("STOP alone: START", start_pulses, 0);
    expect_equal("STOP alone: STOP", stop_pulses, 1);

    clear_pulse_counts();
    write_word(8'h08, 32'h0000_0033, 1'b0);
    reference_write(8'h08, 32'h0000_0033);
    repeat (2) @(posedge clk);
    expect_equal("START and STOP: START", start_pulses, 0);
    expect_equal("START and STOP: STOP", stop_pulses, 1);

    clear_pulse_counts();
    write_word(8'h34, 32'h1203_BEEF, 1'b0);
    reference_write(8'h34, 32'h1203_BEEF);
    write_word(8'h34, 32'h1203_BEEF, 1'b0);
    repeat (2) @(posedge clk);
    expect_equal("seed loads, one per HEK_BACKOFF write", seed_pulses, 2);
    expect_equal("seed seen with the load", 32'(last_seed), 32'h0000_BEEF);

    clear_pulse_counts();
    write_word(8'h48, 32'h0000_0003, 1'b0);
    repeat (2) @(posedge clk);
    expect_equal("step earlier: pulses", step_pulses, 1);
    expect_equal("step earlier: DIR", 32'(last_step_dir), 1);
    write_word(8'h48, 32'h0000_0001, 1'b0);
    repeat (2) @(posedge clk);
    expect_equal("step later: pulses", step_pulses, 2);
    expect_equal("step later: DIR", 32'(last_step_dir), 0);
    write_word(8'h48, 32'h0000_0002, 1'b0);
    write_word(8'h48, 32'hFFFF_FFFC, 1'b0);
    repeat (2) @(posedge clk);
    expect_equal("no step without REQUEST", step_pulses, 2);
    expect_equal("no other command from HEK_STEP", start_pulses + stop_pulses + seed_pulses, 0);
    check_all("after commands");
  endtask

  // Raises one interrupt source for one cycle, starting after the next rising edge.
  task automatic pulse_source(input int bit_index);
    hek_irq_t events;
    events = '0;
    events[bit_index] = 1'b1;
    @(posedge clk);
    #1;
    if (bit_index == 4) ec_status.tdr_done = 1'b1;
    else probe_events = events;
    @(posedge clk);
    #1;
    ec_status.tdr_done = 1'b0;
    probe_events = '0;
  endtask

  task automatic complete_readback(input logic [CoefWidth-1:0] data);
    write_word(8'h5C, 32'h0000_0107, 1'b0);
    reference_write(8'h5C, 32'h0000_0107);
    repeat (3) @(posedge clk);
    #1;
    ffe_coef = '{valid: 1'b1, data: data};
    @(posedge clk);
    #1;
    ffe_coef = '0;
    coef_expected = data;
    coef_valid_expected = 1'b1;
    coef_data_known = 1'b1;
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    for (int enable = 0; enable < 2; enable++) begin
      for (int b = 0; b < 8; b++) begin
        write_word(8'h14, enable != 0 ? 32'h0000_00FF : 32'h0000_0000, 1'b0);
        reference_write(8'h14, enable != 0 ? 32'h0000_00FF : 32'h0000_0000);
        if (b == 7) complete_readback(20'(random_word()));
        else pulse_source(b);
        irq_expected[b] = 1'b1;
        @(negedge clk);
        expect_equal($sformatf("irq_o for source %0d, enable %0d", b, enable), 32'(irq),
                     32'(enable));
        read_word(8'h10, data, 1'b0);
        expect_equal($sformatf("status after source %0d", b), data, 32'(1 << b));

        // clearing other bits leaves it, clearing its own removes it
        write_word(8'h10, ~(32'(1) << b), 1'b0);
        reference_write(8'h10, ~(32'(1) << b));
        read_word(8'h10, data, 1'b0);
        expect_equal($sformatf("status after clearing the others of %0d", b), data, 32'(1 << b));
        write_word(8'h10, 32'(1) << b, 1'b0);
        reference_write(8'h10, 32'(1) << b);
        read_word(8'h10, data, 1'b0);
        expect_equal($sformatf("status after clearing %0d", b), data, 0);
        expect_equal($sformatf("irq_o after clearing %0d", b), 32'(irq), 0);
      end
    end

    // enable alone raises nothing, a set bit raises irq_o once enabled
    write_word(8'h14, 32'h0000_0000, 1'b0);
    reference_write(8'h14, 32'h0000_0000);
    pulse_source(5);
    irq_expected[5] = 1'b1;
    @(negedge clk);
    expect_equal("irq_o with TX_CODE disabled", 32'(irq), 0);
    write_word(8'h14, 32'h0000_00DF, 1'b0);
    reference_write(8'h14, 32'h0000_00DF);
    expect_equal("irq_o with the other enables", 32'(irq), 0);
    write_word(8'h14, 32'h0000_0020, 1'b0);
    reference_write(8'h14, 32'h0000_0020);
    expect_equal("irq_o with TX_CODE enabled", 32'(irq), 1);
    check_all("after interrupt sources");
  endtask

  // An event in the cycle a W1C write completes must leave the bit set.
  task automatic test_clear_collision();
    logic [31:0] data;
    for (int b = 0; b < 7; b++) begin
      pulse_source(b);
      irq_expected[b] = 1'b1;
      fork
        begin
          write_word(8'h10, 32'h0000_00FF, 1'b0);
        end
        begin
          @(negedge clk iff (psel && penable && pready));
          if (b == 4) ec_status.tdr_done = 1'b1;
          else probe_events[b] = 1'b1;
          @(posedge clk);
          #1;
          ec_status.tdr_done = 1'b0;
          probe_events = '0;
        end
      join
      irq_expected = '0;
      irq_expected[b] = 1'b1;
      read_word(8'h10, data, 1'b0);
      expect_equal($sformatf("bit %0d after event and clear in one cycle", b), data, 32'(1 << b));
      write_word(8'h10, 32'h0000_00FF, 1'b0);
      reference_write(8'h10, 32'h0000_00FF);
    end
    check_all("after clear collisions");
  endtask

  task automatic test_readback();
    logic [31:0] data;
    clear_pulse_counts();

    // request, wrong bank ignored, selected bank captured
    write_word(8'h5C, 32'hFFFF_F22D, 1'b0);
    reference_write(8'h5C, 32'hFFFF_F22D);
    repeat (2) @(posedge clk);
    expect_equal("one request per HEK_COEF_SEL write", request_pulses, 1);
    expect_equal("request bank", 32'(last_request.bank), 2);
    expect_equal("request index", 32'(last_request.index), 32'h2D);
    read_word(8'h60, data, 1'b0);
    expect_equal("VALID clear after the write", 32'(data[31]), 0);
    @(posedge clk);
    #1;
    ec_coef  = '{valid: 1'b1, data: 20'h11111};
    ffe_coef = '{valid: 1'b1, data: 20'h22222};
    @(posedge clk);
    #1;
    ec_coef  = '0;
    ffe_coef = '0;
    read_word(8'h60, data, 1'b0);
    expect_equal("other banks ignored", 32'(data[31]), 0);
    read_word(8'h10, data, 1'b0);
    expect_equal("no COEF_READY yet", data, 0);
    @(posedge clk);
    #1;
    dfe_coef = '{valid: 1'b1, data: 20'hF8001};
    @(posedge clk);
    #1;
    dfe_coef = '0;
    coef_expected = 20'hF8001;
    coef_valid_expected = 1'b1;
    coef_data_known = 1'b1;
    irq_expected[7] = 1'b1;
    read_word(8'h60, data, 1'b0);
    expect_equal("captured DFE word", data, 32'h800F_8001);
    coef_data_known = 1'b1;
    read_word(8'h10, data, 1'b0);
    expect_equal("COEF_READY set", data, 32'h0000_0080);
    check_all("after a readback");

    // a later response without a request changes nothing
    @(posedge clk);
    #1;
    dfe_coef = '{valid: 1'b1, data: 20'h00123};
    @(posedge clk);
    #1;
    dfe_coef = '0;
    read_word(8'h60, data, 1'b0);
    expect_equal("response without request", data, 32'h800F_8001);

    // a new select while one is pending: VALID clears, the new one is captured
    write_word(8'h5C, 32'h0000_0103, 1'b0);
    reference_write(8'h5C, 32'h0000_0103);
    write_word(8'h5C, 32'h0000_0109, 1'b0);
    reference_write(8'h5C, 32'h0000_0109);
    read_word(8'h60, data, 1'b0);
    expect_equal("VALID clear with a request pending", data, 32'h000F_8001);
    @(posedge clk);
    #1;
    ffe_coef = '{valid: 1'b1, data: 20'h0ABCD};
    @(posedge clk);
    #1;
    ffe_coef = '0;
    coef_expected = 20'h0ABCD;
    coef_valid_expected = 1'b1;
    coef_data_known = 1'b1;
    read_word(8'h60, data, 1'b0);
    expect_equal("capture after the second select", data, 32'h8000_ABCD);
    expect_equal("requests for two selects", request_pulses, 3);
    expect_equal("last request index", 32'(last_request.index), 9);

    // a read in the cycle the capture lands sees the old value, VALID clear
    write_word(8'h5C, 32'h0000_0004, 1'b0);
    reference_write(8'h5C, 32'h0000_0004);
    fork
      begin
        read_word(8'h60, data, 1'b0);
      end
      begin
        @(negedge clk iff (psel && penable && pready));
        ec_coef = '{valid: 1'b1, data: 20'h54321};
        @(posedge clk);
        #1;
        ec_coef = '0;
      end
    join
    expect_equal("read as the capture lands", data, 32'h0000_ABCD);
    coef_expected = 20'h54321;
    coef_valid_expected = 1'b1;
    coef_data_known = 1'b1;
    read_word(8'h60, data, 1'b0);
    expect_equal("next read after the capture", data, 32'h8005_4321);
    irq_expected[7] = 1'b1;
    check_all("after readback collisions");
  endtask

  // Reset in mid-traffic, APB held in access through reset, and an access in the
  // first cycle after reset.
  task automatic test_resets();
    logic [31:0] data;
    logic error;

    // a write interrupted in its wait state never lands
    write_word(8'h14, 32'h0000_00FF, 1'b0);
    reference_write(8'h14, 32'h0000_00FF);
    write_word(8'h5C, 32'h0000_0101, 1'b0);
    reference_write(8'h5C, 32'h0000_0101);
    @(posedge clk);
    #1;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 8'h24;
    pwdata = 32'h0012_3456;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    expect_equal("pready in the wait state", 32'(pready), 0);
    rst_n = 1'b0;
    #1;
    expect_equal("pready in reset", 32'(pready), 0);
    expect_equal("pslverr in reset", 32'(pslverr), 0);
    expect_equal("prdata in reset", prdata, 0);
    expect_equal("irq_o in reset", 32'(irq), 0);
    expect_equal("commands in reset", 32'({cmd, coef_req.start}), 0);

    // the master keeps its access phase through reset and after it
    repeat (3) begin
      @(negedge clk);
      expect_equal("pready in reset, access held", 32'(pready), 0);
      expect_equal("pslverr in reset, access held", 32'(pslverr), 0);
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reference_reset();
    @(negedge clk);
    expect_equal("straddling access completes at once", 32'(pready), 1);
    expect_equal("straddling access errors", 32'(pslverr), 1);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;

    // the pending readback died with the reset
    @(posedge clk);
    #1;
    ffe_coef = '{valid: 1'b1, data: 20'h77777};
    @(posedge clk);
    #1;
    ffe_coef = '0;
    check_all("after a straddling write");

    // a read straddling a reset, then a setup phase in the first cycle after reset
    @(posedge clk);
    #1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 8'h00;
    rst_n  = 1'b0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    expect_equal("straddling read: pready", 32'(pready), 1);
    expect_equal("straddling read: pslverr", 32'(pslverr), 1);
    expect_equal("straddling read: prdata", prdata, 0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    reset_dut(2);
    apb(1'b1, 8'h2C, 32'h0033_0444, data, error, 1);
    expect_equal("write in the first cycle after reset", 32'(error), 0);
    reference_write(8'h2C, 32'h0033_0444);
    reset_dut(2);
    read_word(8'h2C, data, 1'b0, 1);
    expect_equal("read in the first cycle after reset", data, 32'h0040_0A30);

    // reset with interrupts and commands in flight
    write_word(8'h14, 32'h0000_00FF, 1'b0);
    reference_write(8'h14, 32'h0000_00FF);
    pulse_source(1);
    @(negedge clk);
    expect_equal("irq_o before reset", 32'(irq), 1);
    reset_dut(1);
    check_all("after reset with an interrupt");
  endtask

  initial begin
    define_map();
    reference_reset();
    clear_pulse_counts();
    cmd_before = '0;
    request_before = 1'b0;
    ec_status.tdr_lag = 8'hFF;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_header();
    test_reset_values();
    drive_random_status();
    test_access_types();
    test_status_inputs();
    test_unmapped();
    test_peer_live();
    test_data_gate_live();
    test_tail_step();
    test_commands();
    test_interrupts();
    test_clear_collision();
    test_readback();
    drive_random_status();
    test_resets();

    if (errors != 0) $fatal(1, "tb_hek_regs: %0d of %0d checks failed", errors, checks);
    $display("tb_hek_regs: PASS, %0d checks", checks);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "tb_hek_regs: time-out");
  end

endmodule
