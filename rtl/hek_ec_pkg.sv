// Echo canceller command and response types between hek_ecctl and hek_lanes
package hek_ec_pkg;
  import hek_pkg::*;

  localparam int unsigned LaneIndexWidth = 5;
  localparam int unsigned WordIndexWidth = 3;
  localparam int unsigned HeadLsb = WordWidth - CoefWidth;
  localparam int unsigned AccWidth = 27;
  localparam int unsigned TreeWidth = 25;

  // echo tail formats: u Q8.16, k Q7.18, t Q11.16, v Q8.6, P 32 bits
  localparam int unsigned TailFracWidth = 16;
  localparam int unsigned TailUnitWidth = 24;
  localparam int unsigned TailGainQWidth = 26;

  // k_p keeps two fraction bits below those of t_p, which take the small LMS steps. The
  // load writes them 0, and TAIL_STEP values above the smallest step act as it.
  localparam int unsigned TailGainExtraWidth = 2;
  localparam int unsigned TailGainFracWidth = TailFracWidth + TailGainExtraWidth;
  localparam int unsigned TailLoadGainWidth = TailGainQWidth - TailGainExtraWidth;
  localparam int unsigned TailShiftMax = TailGainFracWidth;
  localparam int unsigned TailStateWidth = 28;
  localparam int unsigned TailSumWidth = 32;
  localparam int unsigned TailVWidth = 14;
  localparam int unsigned TailStartWidth = TailStateWidth - 8;
  localparam int unsigned LoadConstWidth = 19;
  localparam int unsigned PnWidth = 15;

  // lane ALU: tail = sat28(A + s*B)
  typedef enum logic [1:0] {
    AluHold  = 2'd0,
    AluAdd   = 2'd1,
    AluFirst = 2'd2,
    AluLoad  = 2'd3
  } hek_alu_op_e;

  typedef enum logic [1:0] {
    TreeOff     = 2'd0,
    TreeProduct = 2'd1,
    TreeSelect  = 2'd2
  } hek_tree_op_e;

  // pass kind of a slot
  typedef enum logic [2:0] {
    PassNone      = 3'd0,
    PassCorrelate = 3'd1,
    PassSum       = 3'd2,
    PassLoad      = 3'd3,
    PassTdr       = 3'd4,
    PassFilter    = 3'd5
  } hek_pass_e;

  // Each lane adds the operand on plus and subtracts it on minus, from zero on first. In a
  // product pass plus and minus give the sign of the lane's tree input instead, with the
  // operand at zero so that the words pass unchanged.
  typedef struct packed {
    logic shift;
    hek_alu_op_e alu_op;
    logic signed [WordWidth-1:0] operand;
    logic [NumLanes-1:0] plus;
    logic [NumLanes-1:0] minus;
    logic first;
    hek_tree_op_e tree_op;
    logic [LaneIndexWidth-1:0] lane;
    logic acc_phase;
    logic acc_first;
    logic acc_tail;
    logic echo_valid;
    logic echo_phase;
    logic echo_zero;
  } hek_lane_cmd_t;

  // lane command as hek_ecctl registers it, one cycle before the lanes execute it
  typedef struct packed {
    hek_lane_cmd_t cmd;
    logic tdr;
    logic capture;
  } hek_lane_step_t;

  typedef struct packed {
    logic signed [AccWidth-1:0] acc1;
    logic signed [AccWidth-1:0] acc0;
  } hek_lane_rsp_t;

  // What the echo tail takes from the EC control in slot s. The symbols are x[s - 97 - L]
  // and x[s - 96 - L], from slot cycle 0 to 7. The flags say from cycle 1 on whether pair
  // s - 1 is in the correlation window and whether it is its first pair, and sample is that
  // pair's raw phase-0 sample in cycle 1 and phase-1 sample in cycle 2. The load constants
  // C_p hold from the sum pass to the next one.
  typedef struct packed {
    hek_sym_t symbol;
    hek_sym_t symbol_next;
    logic correlate;
    logic window_first;
    logic signed [AdcWidth-1:0] sample;
    logic signed [LoadConstWidth-1:0] load1;
    logic signed [LoadConstWidth-1:0] load0;
  } hek_tail_ctl_t;

  // steps of the tail from the load pass on, one per slot
  typedef enum logic [2:0] {
    TailWait          = 3'd0,
    TailLoaded        = 3'd1,
    TailGain          = 3'd2,
    TailHold          = 3'd3,
    TailProductFirst  = 3'd4,
    TailProductSecond = 3'd5,
    TailLive          = 3'd6
  } hek_tail_state_e;

  // operations of the tail's adder
  typedef enum logic [3:0] {
    OpNone        = 4'd0,
    OpUnit        = 4'd1,
    OpSum         = 4'd2,
    OpLoad        = 4'd3,
    OpGain        = 4'd4,
    OpProductLow  = 4'd5,
    OpProductMid  = 4'd6,
    OpProductHigh = 4'd7,
    OpLms         = 4'd8,
    OpStateFirst  = 4'd9,
    OpState       = 4'd10
  } hek_tail_op_e;

  // pole r = 1 - 2^-A - 2^-B (B = 0 for none) and NORM = 16384 * (1 - r^2)
  typedef struct packed {
    logic [3:0]  shift_a;
    logic [3:0]  shift_b;
    logic [10:0] norm;
  } hek_tail_pole_t;

  function automatic hek_tail_pole_t tail_pole(logic [TailPoleWidth-1:0] code);
    case (code)
      4'd0: return '{shift_a: 4'd4, shift_b: 4'd0, norm: 11'd1984};
      4'd1: return '{shift_a: 4'd5, shift_b: 4'd6, norm: 11'd1500};
      4'd2: return '{shift_a: 4'd5, shift_b: 4'd7, norm: 11'd1255};
      4'd3: return '{shift_a: 4'd5, shift_b: 4'd8, norm: 11'd1132};
      4'd4: return '{shift_a: 4'd5, shift_b: 4'd0, norm: 11'd1008};
      4'd5: return '{shift_a: 4'd6, shift_b: 4'd7, norm: 11'd759};
      4'd6: return '{shift_a: 4'd6, shift_b: 4'd8, norm: 11'd634};
      4'd7: return '{shift_a: 4'd6, shift_b: 4'd9, norm: 11'd571};
      4'd8: return '{shift_a: 4'd6, shift_b: 4'd0, norm: 11'd508};
      4'd9: return '{shift_a: 4'd7, shift_b: 4'd8, norm: 11'd382};
      4'd10: return '{shift_a: 4'd7, shift_b: 4'd9, norm: 11'd318};
      4'd11: return '{shift_a: 4'd7, shift_b: 4'd0, norm: 11'd255};
      4'd12: return '{shift_a: 4'd8, shift_b: 4'd9, norm: 11'd191};
      4'd13: return '{shift_a: 4'd8, shift_b: 4'd0, norm: 11'd128};
      4'd14: return '{shift_a: 4'd9, shift_b: 4'd10, norm: 11'd96};
      default: return '{shift_a: 4'd9, shift_b: 4'd0, norm: 11'd64};
    endcase
  endfunction

  // tail estimates that start the per-phase accumulators of a filter pass
  typedef struct packed {
    logic signed [TailStartWidth-1:0] t1;
    logic signed [TailStartWidth-1:0] t0;
  } hek_tail_start_t;

endpackage
