// Echo canceller command and response types between hek_ecctl and hek_lanes
package hek_ec_pkg;
  import hek_pkg::*;

  localparam int unsigned LaneIndexWidth = 5;
  localparam int unsigned WordIndexWidth = 3;
  localparam int unsigned HeadLsb = WordWidth - CoefWidth;
  localparam int unsigned AccWidth = 27;
  localparam int unsigned TreeWidth = 25;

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

endpackage
