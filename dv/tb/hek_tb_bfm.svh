// Bus-functional tasks: reset, APB master, PCS source and strobe faults

// APB master state
bit apb_busy;
int apb_max_gap = 3;
localparam int ApbTimeout = 16;

// PCS source: probability of the code 2'b10 in units of 1/1000
int pcs_bad_permille;

// strobe faults applied between the channel and the block
typedef enum int {
  GlitchNone,
  GlitchMissing,
  GlitchExtra,
  GlitchEarly,
  GlitchExtraAt
} tb_glitch_e;

bit strobes_on = 1'b1;
tb_glitch_e glitch_request;
int glitches_done;
// An extra strobe at slot cycle extra_at_cycle of slot extra_at_slot, or at
// the first cycle after it that has no strobe of the channel
longint extra_at_slot;
int extra_at_cycle;

function automatic string glitch_name(tb_glitch_e kind);
  case (kind)
    GlitchMissing: return "missing";
    GlitchExtra: return "extra";
    GlitchEarly: return "early";
    GlitchExtraAt: return "extra at a slot cycle";
    default: return "none";
  endcase
endfunction

// reset
task automatic reset_release();
  @(posedge clk);
  rst_n <= 1'b1;
endtask

// Assert the reset a random time into a cycle, hold it for a few cycles and
// release it at a clock edge like the integrator's synchronizer does.
task automatic reset_pulse(int cycles = 4);
  #(rng_range(1, LowPs + HighPs - 1));
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

// Bus inputs change one step after the clock edge, so every reader at the edge
// sees the values of the cycle that ends there.
task automatic apb_drive(bit select, bit enable, bit write, int addr, logic [31:0] data);
  #1;
  psel = select;
  penable = enable;
  pwrite = write;
  paddr = addr[7:0];
  pwdata = data;
endtask

// One APB transfer with a random idle gap before its setup phase
task automatic apb_transfer(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
  int waits;
  logic [31:0] data;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  repeat (rng_range(0, apb_max_gap)) @(posedge clk);
  data = write ? wdata : 32'(rng_next());
  apb_drive(1'b1, 1'b0, write, addr, data);
  @(posedge clk);
  apb_drive(1'b1, 1'b1, write, addr, data);
  waits = 0;
  forever begin
    @(posedge clk);
    if (pready) break;
    waits++;
    if (waits > ApbTimeout) begin
      tb_error($sformatf("APB %s of 0x%02x got no pready", write ? "write" : "read", addr));
      break;
    end
  end
  rdata = prdata;
  error = pslverr;
  apb_drive(1'b0, 1'b0, 1'b0, addr, '0);
  apb_busy = 1'b0;
endtask

task automatic apb_write(input int addr, input logic [31:0] data, input bit expect_error = 1'b0);
  logic [31:0] unused;
  bit error;
  apb_transfer(1'b1, addr, data, unused, error);
  tb_check(error == expect_error, $sformatf(
           "APB write of 0x%02x: pslverr %0d, expected %0d", addr, error, expect_error));
endtask

task automatic apb_read(input int addr, output logic [31:0] data, input bit expect_error = 1'b0);
  bit error;
  apb_transfer(1'b0, addr, '0, data, error);
  tb_check(error == expect_error, $sformatf(
           "APB read of 0x%02x: pslverr %0d, expected %0d", addr, error, expect_error));
endtask

// ROLE as last written by ctrl_write, cleared by reset
bit tb_slave;

// firmware helpers
task automatic read_status(output int phase, output int retries_left, output int cause);
  logic [31:0] value;
  apb_read(addr_status, value);
  phase = int'(value[3:0]);
  retries_left = int'(value[5:4]);
  cause = int'(value[10:8]);
endtask

task automatic train_start(int retries = 3);
  apb_write(addr_train, TrainStart | (retries << TrainRetriesShift));
endtask

task automatic train_stop(int retries = 3);
  apb_write(addr_train, TrainStop | (retries << TrainRetriesShift));
endtask

// read-modify-write of the HEK_CTRL fields the tests set
task automatic ctrl_write(bit role, bit ec_freeze, int latency, bit timing_freeze = 1'b0);
  logic [31:0] value;
  apb_read(addr_ctrl, value);
  value[CtrlRole] = role;
  value[CtrlEcFreeze] = ec_freeze;
  value[CtrlTimingFreeze] = timing_freeze;
  value[CtrlLatencyShift+:3] = 3'(latency);
  apb_write(addr_ctrl, value);
  tb_slave = role;
endtask

// The same write timed to complete in slot cycle 3. An EC_FREEZE write that
// completes in slot cycle 7 or 8 first governs the next update cycle but one, so
// tests that change EC_FREEZE while the EC adapts use this to hit a known update.
task automatic ctrl_write_early(bit role, bit ec_freeze, int latency, bit timing_freeze = 1'b0);
  logic [31:0] value;
  int saved_gap;
  apb_read(addr_ctrl, value);
  value[CtrlRole] = role;
  value[CtrlEcFreeze] = ec_freeze;
  value[CtrlTimingFreeze] = timing_freeze;
  value[CtrlLatencyShift+:3] = 3'(latency);
  // a transfer started at this falling edge with no gap completes three cycles later
  do @(negedge clk); while (slot_cycle != 0 || apb_busy);
  saved_gap = apb_max_gap;
  apb_max_gap = 0;
  apb_write(addr_ctrl, value);
  apb_max_gap = saved_gap;
  tb_slave = role;
endtask

// Poll HEK_STATUS every poll cycles until the phase is reached; every phase
// seen on the way is returned in order
task automatic poll_phase(input hek_phase_e target, input longint max_cycles, input int poll,
                          output bit reached, ref int seen[$]);
  int phase;
  int retries_left;
  int cause;
  longint start;
  start   = cycle;
  reached = 1'b0;
  while (cycle - start < max_cycles) begin
    read_status(phase, retries_left, cause);
    if (seen.size() == 0 || seen[$] != phase) seen.push_back(phase);
    if (phase == int'(target)) begin
      reached = 1'b1;
      return;
    end
    repeat (poll) @(posedge clk);
  end
endtask

// wait on the phase probe point
task automatic wait_phase(input hek_phase_e target, input longint max_cycles, output bit reached);
  longint start;
  start   = cycle;
  reached = 1'b0;
  while (cycle - start < max_cycles) begin
    @(posedge clk);
    if (dut.phase == target) begin
      reached = 1'b1;
      return;
    end
  end
endtask

task automatic wait_slots(longint slots);
  longint target;
  target = tb_slot + slots;
  while (tb_slot < target) @(posedge clk);
endtask

task automatic read_coef(input int bank, input int index, output logic [31:0] value,
                         output bit valid);
  int polls;
  apb_write(addr_coef_sel, (bank << CoefBankShift) | index);
  valid = 1'b0;
  for (polls = 0; polls < 64; polls++) begin
    apb_read(addr_coef_data, value);
    if (value[CoefValid]) begin
      valid = 1'b1;
      return;
    end
  end
endtask
