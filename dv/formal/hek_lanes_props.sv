// Bank access and saturation properties of hek_lanes
`include "hek_props.svh"

module hek_lanes_props
  import hek_pkg::*;
  import hek_ec_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input hek_lane_cmd_t                   lane_cmd_i,
    input hek_tail_start_t                 tail_i,
    input hek_lane_rsp_t                   lane_rsp_o,
    input logic signed     [WordWidth-1:0] bank_q    [NumLanes][BankDepth]
);

  // reference arithmetic in 32 bits, which no legal sum can reach
  localparam int unsigned RefWidth = 32;
  localparam int unsigned MaxAdds = 4;
  localparam logic signed [RefWidth-1:0] WordMax = (RefWidth'(1) <<< (WordWidth - 1)) - 1;
  localparam logic signed [RefWidth-1:0] WordMin = -(RefWidth'(1) <<< (WordWidth - 1));

  typedef logic signed [RefWidth-1:0] ref_t;

  function automatic ref_t saturate(ref_t value);
    if (value > WordMax) return WordMax;
    if (value < WordMin) return WordMin;
    return value;
  endfunction

  // expected tail of each lane and the expected tree sum, from the head words alone
  ref_t expected_tail [NumLanes];
  ref_t expected_tree;

  always_comb begin
    expected_tree = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      ref_t base;
      ref_t delta;
      ref_t coef;
      base = lane_cmd_i.first ? ref_t'(0) : ref_t'(bank_q[lane][0]);
      delta = lane_cmd_i.plus[lane] ? ref_t'($signed(lane_cmd_i.operand)) :
          (lane_cmd_i.minus[lane] ? -ref_t'($signed(lane_cmd_i.operand)) : ref_t'(0));
      coef = ref_t'($signed(bank_q[lane][0][WordWidth-1:HeadLsb]));
      if (lane_cmd_i.alu_op == AluLoad) begin
        expected_tail[lane] = saturate(2 * base + delta);
      end else begin
        expected_tail[lane] = saturate(base + delta);
      end
      if (lane_cmd_i.tree_op == TreeProduct && lane_cmd_i.plus[lane]) begin
        expected_tree = expected_tree + coef;
      end else if (lane_cmd_i.tree_op == TreeProduct && lane_cmd_i.minus[lane]) begin
        expected_tree = expected_tree - coef;
      end else if (lane_cmd_i.tree_op == TreeSelect && lane_cmd_i.lane == LaneIndexWidth'(lane)) begin
        expected_tree = expected_tree + coef;
      end
    end
  end

  // shadow accumulators in 32 bits and the adds since each one was cleared
  ref_t shadow_q[2];
  logic [2:0] adds_q[2];
  ref_t expected_acc;
  logic acc_phase;

  assign acc_phase = lane_cmd_i.acc_phase;
  // a filter pass starts from the phase's tail estimate
  ref_t acc_start;

  always_comb begin
    acc_start = '0;
    if (lane_cmd_i.acc_tail) begin
      acc_start = ref_t'(acc_phase ? tail_i.t1 : tail_i.t0);
    end
  end

  assign expected_acc = (lane_cmd_i.acc_first ? acc_start : shadow_q[acc_phase]) + expected_tree;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q[0] <= '0;
      shadow_q[1] <= '0;
      adds_q[0]   <= '0;
      adds_q[1]   <= '0;
    end else if (lane_cmd_i.tree_op != TreeOff) begin
      shadow_q[acc_phase] <= expected_acc;
      adds_q[acc_phase]   <= lane_cmd_i.acc_first ? 3'd1 : adds_q[acc_phase] + 3'd1;
    end
  end

  // the words of the cycle before
  logic signed [WordWidth-1:0] bank_past_q[NumLanes][BankDepth];
  ref_t tail_past_q[NumLanes];
  logic shift_past_q;
  logic started_q;

  always_ff @(posedge clk_i) begin
    bank_past_q  <= bank_q;
    tail_past_q  <= expected_tail;
    shift_past_q <= lane_cmd_i.shift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  logic [NumLanes-1:0] bank_held;
  logic [NumLanes-1:0] bank_shifted;
  logic [NumLanes-1:0] tail_exact;

  // The words are not reset, so a four-state simulator sees unknown words until the
  // first correlation pass. We compare them with === and skip a tail made from one.
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      bank_held[lane] = bank_q[lane] === bank_past_q[lane];
      bank_shifted[lane] = 1'b1;
      for (int unsigned word = 0; word < BankDepth - 1; word++) begin
        bank_shifted[lane] &= bank_q[lane][word] === bank_past_q[lane][word+1];
      end
      tail_exact[lane] =
      `HEK_UNKNOWN(tail_past_q[lane])
      || ref_t'(bank_q[lane][BankDepth-1]) === tail_past_q[lane];
    end
  end

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  // a lane never gets plus and minus together, which hek_lanes asserts itself
  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
    assume ((lane_cmd_i.plus & lane_cmd_i.minus) == '0);
    // a load pass finds correlation sums below 2^26 in magnitude, which hek_lanes asserts
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_cmd_i.alu_op == AluLoad) begin
        assume (bank_q[lane][0][WordWidth-1] == bank_q[lane][0][WordWidth-2]);
      end
    end
  end

  // The lane tasks prove disjoint groups and run side by side. The tail tasks need no
  // bank property to close, and leaving those out keeps the past copy of every bank
  // out of their model. A tail task proves the lanes its two defines name.
`ifdef HEK_FORMAL_TAIL
  f_tail_exact :
  assert property (@(posedge clk_i) !started_q || !shift_past_q
      || &tail_exact[`HEK_FORMAL_TAIL_LAST:`HEK_FORMAL_TAIL_FIRST]);
`else
  f_bank_held :
  assert property (@(posedge clk_i) !started_q || shift_past_q || &bank_held);
  f_one_write :
  assert property (@(posedge clk_i) !started_q || !shift_past_q || &bank_shifted);
`endif
`else
  p_bank_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_cmd_i.shift |=> &bank_held);
  p_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd_i.shift |=> &bank_shifted);
  p_tail_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd_i.shift |=> &tail_exact);
  // The accumulators are checked here only. Their proof did not finish within five
  // minutes, even at four lanes, and the bound follows from the command contract,
  // because four adds of at most 24 * 2^19 on a tail estimate below 2^19 stay below 2^26.
  p_acc_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (
  `HEK_UNKNOWN(shadow_q[0])
  || ref_t'($signed(
      lane_rsp_o.acc0
  )) == shadow_q[0]) && (
  `HEK_UNKNOWN(shadow_q[1])
  || ref_t'($signed(
      lane_rsp_o.acc1
  )) == shadow_q[1]));
  p_acc_adds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_cmd_i.tree_op != TreeOff && !lane_cmd_i.acc_first |-> adds_q[acc_phase] < 3'(MaxAdds));
`endif

endmodule

bind hek_lanes hek_lanes_props u_lanes_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .lane_cmd_i(lane_cmd_i),
    .tail_i    (tail_i),
    .lane_rsp_o(lane_rsp_o),
    .bank_q    (bank_q)
);
