// APB3 register file, coefficient readback and interrupt of Helike-EC.
// Every transfer waits one cycle and completes in its second access cycle, where
// writes take effect and reads are driven straight from the registers and status
// inputs. Commands and the readback request leave as one-cycle pulses in the cycle
// after the write, so they line up with the written configuration on cfg_o.
module hek_regs
  import hek_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic              [             7:0] paddr_i,
    input  logic              [            31:0] pwdata_i,
    output logic              [            31:0] prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,
    input  hek_train_status_t                    train_status_i,
    input  hek_irq_t                             probe_events_i,
    input  hek_ec_status_t                       ec_status_i,
    input  logic              [AgcCodeWidth-1:0] agc_code_i,
    input  logic signed       [     DcWidth-1:0] dc_i,
    input  logic              [    MseWidth-1:0] mse_i,
    input  hek_coef_rsp_t                        ec_coef_i,
    input  hek_coef_rsp_t                        ffe_coef_i,
    input  hek_coef_rsp_t                        dfe_coef_i,
    input  hek_tail_gain_t                       tail_gain_i,
    output hek_cfg_t                             cfg_o,
    output hek_cmd_t                             cmd_o,
    output hek_coef_req_t                        coef_req_o,
    output logic                                 irq_o
);

  `include "hek_assert.svh"

  localparam int unsigned IrqWidth = $bits(hek_irq_t);

  logic setup_q;
  logic wait_q;
  logic access;
  logic straddle;
  logic complete;
  logic mapped;
  logic read_only;
  logic bad_access;
  logic write;
  logic [7:0] address;
  logic [31:0] read_data;

  hek_cfg_t cfg_d;
  hek_cfg_t cfg_q;
  hek_cmd_t cmd_d;
  hek_cmd_t cmd_q;
  hek_irq_t irq_status_d;
  hek_irq_t irq_status_q;
  hek_irq_t irq_enable_d;
  hek_irq_t irq_enable_q;
  hek_irq_t irq_events;
  hek_irq_t irq_clear;

  logic coef_select;
  logic coef_start_q;
  logic coef_pending_d;
  logic coef_pending_q;
  logic coef_capture;
  logic coef_valid_d;
  logic coef_valid_q;
  logic signed [CoefWidth-1:0] coef_data_d;
  logic signed [CoefWidth-1:0] coef_data_q;
  hek_bank_e coef_bank_d;
  hek_bank_e coef_bank_q;
  logic [7:0] coef_index_d;
  logic [7:0] coef_index_q;
  hek_coef_rsp_t coef_rsp;

  // APB phases
  assign access   = psel_i & penable_i;
  assign complete = access & wait_q;
  assign straddle = access & ~setup_q & ~wait_q;
  assign address  = {paddr_i[7:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      wait_q  <= 1'b0;
    end else begin
      setup_q <= psel_i & ~penable_i;
      wait_q  <= access & setup_q;
    end
  end

  // From a legal master, an access phase with no setup phase before it can only
  // follow a reset, and it must complete in its first cycle. Its ready comes straight from the inputs, so
  // we mask it with the reset to keep pready_o low while the block is in reset.
  assign bad_access = ~mapped | (pwrite_i & read_only);
  assign write = complete & pwrite_i & ~bad_access;
  assign pready_o = complete | (straddle & rst_ni);
  assign pslverr_o = (complete & bad_access) | (straddle & rst_ni);
  assign prdata_o = (complete & ~pwrite_i & ~bad_access) ? read_data : '0;

  // Read mux and address decode
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    case (address)
      RegId: begin
        read_data = IdValue;
        read_only = 1'b1;
      end
      RegCtrl: begin
        read_data[0] = cfg_q.role;
        read_data[1] = cfg_q.ec_freeze;
        read_data[2] = cfg_q.ffe_freeze;
        read_data[3] = cfg_q.dfe_freeze;
        read_data[4] = cfg_q.timing_freeze;
        read_data[10:8] = cfg_q.conv_latency;
        read_data[15:12] = cfg_q.ffe_main;
      end
      RegTrain: begin
        read_data[5:4] = cfg_q.retries;
      end
      RegStatus: begin
        read_data[3:0] = train_status_i.phase;
        read_data[5:4] = train_status_i.retries_left;
        read_data[10:8] = train_status_i.cause;
        read_data[16] = train_status_i.phase == PhData;
        read_only = 1'b1;
      end
      RegIrqStatus: begin
        read_data[IrqWidth-1:0] = irq_status_q;
      end
      RegIrqEnable: begin
        read_data[IrqWidth-1:0] = irq_enable_q;
      end
      RegTdr: begin
        read_data[7:0] = ec_status_i.tdr_lag;
        read_data[31:12] = $unsigned(ec_status_i.tdr_amplitude);
        read_only = 1'b1;
      end
      RegTdrStart: begin
        read_data[7:0] = cfg_q.tdr_start;
      end
      RegQuiet: begin
        read_data[15:0]  = cfg_q.quiet_thr;
        read_data[23:16] = cfg_q.quiet_blocks;
        read_data[31:24] = cfg_q.quiet_timeout;
      end
      RegResid: begin
        read_data[15:0]  = cfg_q.resid_thr;
        read_data[19:16] = cfg_q.settle_exp;
        read_data[23:20] = cfg_q.check_shift;
      end
      RegClip: begin
        read_data[15:0] = cfg_q.clip_limit;
      end
      RegConverge: begin
        read_data[7:0]   = cfg_q.conv_timeout;
        read_data[11:8]  = cfg_q.hold_exp;
        read_data[23:16] = cfg_q.act_min;
      end
      RegMseThr: begin
        read_data[15:0]  = cfg_q.data_thr;
        read_data[31:16] = cfg_q.loss_thr;
      end
      RegBackoff: begin
        read_data[15:0]  = cfg_q.backoff_seed;
        read_data[18:16] = cfg_q.backoff_width;
        read_data[31:24] = cfg_q.backoff_unit;
      end
      RegEcGear: begin
        read_data[$bits(hek_gears_t)-1:0] = cfg_q.ec_gears;
      end
      RegFfeGear: begin
        read_data[$bits(hek_gears_t)-1:0] = cfg_q.ffe_gears;
      end
      RegDfeGear: begin
        read_data[$bits(hek_gears_t)-1:0] = cfg_q.dfe_gears;
      end
      RegTiming: begin
        read_data[3:0]  = cfg_q.kp_shift;
        read_data[11:8] = cfg_q.ki_shift;
      end
      RegStep: begin
        read_data = '0;
      end
      RegAgc: begin
        read_data[5:0]   = cfg_q.agc_init;
        read_data[15:8]  = cfg_q.agc_blocks;
        read_data[25:16] = cfg_q.agc_target;
      end
      RegAgcDc: begin
        read_data[AgcCodeWidth-1:0] = agc_code_i;
        read_data[31:12] = $unsigned(dc_i);
        read_only = 1'b1;
      end
      RegMse: begin
        read_data[MseWidth-1:0] = mse_i;
        read_only = 1'b1;
      end
      RegPnSeed: begin
        read_data[14:0] = cfg_q.pn_seed;
      end
      RegCoefSel: begin
        read_data[7:0] = coef_index_q;
        read_data[9:8] = coef_bank_q;
      end
      RegCoefData: begin
        read_data[CoefWidth-1:0] = $unsigned(coef_data_q);
        read_data[31] = coef_valid_q;
        read_only = 1'b1;
      end
      RegTail: begin
        read_data[TailPoleWidth-1:0] = cfg_q.tail_pole;
        read_data[8] = cfg_q.tail_en;
        read_data[12+:TailStepWidth] = cfg_q.tail_step;
      end
      RegTailGain: begin
        read_data = tail_gain_i;
        read_only = 1'b1;
      end
      RegDcCfg: begin
        read_data[3:0] = cfg_q.dc_shift;
      end
      RegPeer: begin
        read_data[9:0]   = cfg_q.peer_blocks;
        read_data[15:12] = cfg_q.peer_timeout;
        read_data[23:16] = cfg_q.slave_quiet;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  // Configuration and commands
  always_comb begin
    cfg_d = cfg_q;
    cmd_d = '0;
    irq_enable_d = irq_enable_q;
    irq_clear = '0;
    coef_select = 1'b0;
    coef_bank_d = coef_bank_q;
    coef_index_d = coef_index_q;
    if (write) begin
      case (address)
        RegCtrl: begin
          cfg_d.role = pwdata_i[0];
          cfg_d.ec_freeze = pwdata_i[1];
          cfg_d.ffe_freeze = pwdata_i[2];
          cfg_d.dfe_freeze = pwdata_i[3];
          cfg_d.timing_freeze = pwdata_i[4];
          cfg_d.conv_latency = pwdata_i[10:8];
          cfg_d.ffe_main = pwdata_i[15:12];
        end
        RegTrain: begin
          cfg_d.retries = pwdata_i[5:4];
          cmd_d.stop = pwdata_i[1];
          cmd_d.start = pwdata_i[0] & ~pwdata_i[1];
        end
        RegIrqStatus: begin
          irq_clear = pwdata_i[IrqWidth-1:0];
        end
        RegIrqEnable: begin
          irq_enable_d = pwdata_i[IrqWidth-1:0];
        end
        RegTdrStart: begin
          cfg_d.tdr_start = pwdata_i[7:0];
        end
        RegQuiet: begin
          cfg_d.quiet_thr = pwdata_i[15:0];
          cfg_d.quiet_blocks = pwdata_i[23:16];
          cfg_d.quiet_timeout = pwdata_i[31:24];
        end
        RegResid: begin
          cfg_d.resid_thr   = pwdata_i[15:0];
          cfg_d.settle_exp  = pwdata_i[19:16];
          cfg_d.check_shift = pwdata_i[23:20];
        end
        RegClip: begin
          cfg_d.clip_limit = pwdata_i[15:0];
        end
        RegConverge: begin
          cfg_d.conv_timeout = pwdata_i[7:0];
          cfg_d.hold_exp = pwdata_i[11:8];
          cfg_d.act_min = pwdata_i[23:16];
        end
        RegMseThr: begin
          cfg_d.data_thr = pwdata_i[15:0];
          cfg_d.loss_thr = pwdata_i[31:16];
        end
        RegBackoff: begin
          cfg_d.backoff_seed = pwdata_i[15:0];
          cfg_d.backoff_width = pwdata_i[18:16];
          cfg_d.backoff_unit = pwdata_i[31:24];
          cmd_d.seed_load = 1'b1;
        end
        RegEcGear: begin
          cfg_d.ec_gears = pwdata_i[$bits(hek_gears_t)-1:0];
        end
        RegFfeGear: begin
          cfg_d.ffe_gears = pwdata_i[$bits(hek_gears_t)-1:0];
        end
        RegDfeGear: begin
          cfg_d.dfe_gears = pwdata_i[$bits(hek_gears_t)-1:0];
        end
        RegTiming: begin
          cfg_d.kp_shift = pwdata_i[3:0];
          cfg_d.ki_shift = pwdata_i[11:8];
        end
        RegStep: begin
          cmd_d.step = pwdata_i[0];
          cmd_d.step_dir = pwdata_i[0] & pwdata_i[1];
        end
        RegAgc: begin
          cfg_d.agc_init   = pwdata_i[5:0];
          cfg_d.agc_blocks = pwdata_i[15:8];
          cfg_d.agc_target = pwdata_i[25:16];
        end
        RegPnSeed: begin
          cfg_d.pn_seed = pwdata_i[14:0];
        end
        RegCoefSel: begin
          coef_select  = 1'b1;
          coef_index_d = pwdata_i[7:0];
          coef_bank_d  = hek_bank_e'(pwdata_i[9:8]);
        end
        RegTail: begin
          cfg_d.tail_pole = pwdata_i[TailPoleWidth-1:0];
          cfg_d.tail_en   = pwdata_i[8];
          cfg_d.tail_step = pwdata_i[12+:TailStepWidth];
        end
        RegDcCfg: begin
          cfg_d.dc_shift = pwdata_i[3:0];
        end
        RegPeer: begin
          cfg_d.peer_blocks  = pwdata_i[9:0];
          cfg_d.peer_timeout = pwdata_i[15:12];
          cfg_d.slave_quiet  = pwdata_i[23:16];
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      cmd_q <= '0;
      irq_enable_q <= '0;
      coef_bank_q <= BankEc;
      coef_index_q <= '0;
    end else begin
      cfg_q <= cfg_d;
      cmd_q <= cmd_d;
      irq_enable_q <= irq_enable_d;
      coef_bank_q <= coef_bank_d;
      coef_index_q <= coef_index_d;
    end
  end

  assign cfg_o = cfg_q;
  assign cmd_o = cmd_q;

  // Coefficient readback
  // We ignore a response in the cycle of the request pulse, because a unit that
  // was still answering the previous index can present it there.
  always_comb begin
    case (coef_bank_q)
      BankEc:   coef_rsp = ec_coef_i;
      BankFfe:  coef_rsp = ffe_coef_i;
      BankDfe:  coef_rsp = dfe_coef_i;
      BankNone: coef_rsp = '0;
      default:  coef_rsp = '0;
    endcase
  end

  assign coef_capture = coef_pending_q & coef_rsp.valid & ~coef_select;
  assign coef_pending_d = coef_start_q | (coef_pending_q & ~coef_capture & ~coef_select);
  assign coef_valid_d = ~coef_select & (coef_valid_q | coef_capture);
  assign coef_data_d = coef_capture ? coef_rsp.data : coef_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_start_q <= 1'b0;
      coef_pending_q <= 1'b0;
      coef_valid_q <= 1'b0;
      coef_data_q <= '0;
    end else begin
      coef_start_q <= coef_select;
      coef_pending_q <= coef_pending_d;
      coef_valid_q <= coef_valid_d;
      coef_data_q <= coef_data_d;
    end
  end

  assign coef_req_o.start = coef_start_q;
  assign coef_req_o.bank  = coef_bank_q;
  assign coef_req_o.index = coef_index_q;

  // Interrupt status, an event wins over a clear in the same cycle
  always_comb begin
    irq_events = probe_events_i;
    irq_events.tdr_done = ec_status_i.tdr_done;
    irq_events.coef_ready = coef_capture;
  end

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // APB handshake
  `HEK_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i)
  `HEK_ASSERT(a_error_with_ready, pslverr_o |-> pready_o)
  `HEK_ASSERT(a_data_only_on_read, !(pready_o && !pwrite_i && !pslverr_o) |-> prdata_o == '0)
  `HEK_ASSERT(a_wait_state, psel_i && !penable_i ##1 psel_i && penable_i |-> !pready_o)
  `HEK_ASSERT(a_second_cycle,
              psel_i && !penable_i ##1 psel_i && penable_i ##1 psel_i && penable_i |-> pready_o)
  `HEK_ASSERT_KNOWN(a_apb_known, {pready_o, pslverr_o})
  `HEK_ASSERT_KNOWN(a_read_known, pready_o ? prdata_o : '0)

  // commands and readback
  `HEK_ASSERT(a_start_stop_apart, !(cmd_o.start && cmd_o.stop))
  `HEK_ASSERT(a_step_dir_with_step, cmd_o.step_dir |-> cmd_o.step)
  `HEK_ASSERT(a_start_one_cycle, coef_req_o.start |=> !coef_req_o.start)
  `HEK_ASSERT(a_capture_pending, coef_capture |-> coef_pending_q && !coef_start_q)
  `HEK_ASSERT(a_valid_rises_on_capture, !coef_valid_q ##1 coef_valid_q |-> $past(coef_capture))
  `HEK_ASSERT_KNOWN(a_control_known, {cmd_o, coef_req_o.start, irq_o})

  `HEK_COVER(c_straddle, straddle && rst_ni)
  `HEK_COVER(c_event_meets_clear, |(irq_events & irq_clear))
  `HEK_COVER(c_select_while_pending, coef_select && coef_pending_q)
  `HEK_COVER(c_read_as_capture_lands,
             coef_capture && complete && !pwrite_i && address == RegCoefData)

endmodule
