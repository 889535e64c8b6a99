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
    input logic signed     [WordWidth-1:0] bank_q    [NumLanes][BankDepth],
    input logic signed     [TreeWidth-1:0] level1    [NumLanes/2],
    input logic signed     [TreeWidth-1:0] level2    [NumLanes/4],
    input logic signed     [TreeWidth-1:0] level3    [NumLanes/8],
    input logic signed     [TreeWidth-1:0] level4,
    input logic signed     [TreeWidth-1:0] tree_sum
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

  // magnitude bound in units of 2^19, the largest tree input and start value
  function automatic logic bounded(ref_t value, int unsigned units);
    ref_t limit;
    limit = ref_t'(units) <<< (CoefWidth - 1);
    return value <= limit && value >= -limit;
  endfunction

  // expected tail and tree input of each lane, from the head words alone
  ref_t expected_tail [NumLanes];
  ref_t lane_term     [NumLanes];

  always_comb begin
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
      lane_term[lane] = '0;
      if (lane_cmd_i.tree_op == TreeProduct && lane_cmd_i.plus[lane]) begin
        lane_term[lane] = coef;
      end else if (lane_cmd_i.tree_op == TreeProduct && lane_cmd_i.minus[lane]) begin
        lane_term[lane] = -coef;
      end else if (lane_cmd_i.tree_op == TreeSelect
                   && lane_cmd_i.lane == LaneIndexWidth'(lane)) begin
        lane_term[lane] = coef;
      end
    end
  end

  // The expected tree sum adds the lanes in pairs, the pairs in pairs and so on, in the
  // grouping of the lanes' own adders, so that the proof can follow the tree a level at
  // a time.
  ref_t pair_sum [NumLanes/2];
  ref_t quad_sum [NumLanes/4];
  ref_t octet_sum[NumLanes/8];
  ref_t expected_tree;

  always_comb begin
    for (int unsigned pair = 0; pair < NumLanes / 2; pair++) begin
      pair_sum[pair] = lane_term[2*pair] + lane_term[2*pair+1];
    end
    for (int unsigned quad = 0; quad < NumLanes / 4; quad++) begin
      quad_sum[quad] = pair_sum[2*quad] + pair_sum[2*quad+1];
    end
    for (int unsigned octet = 0; octet < NumLanes / 8; octet++) begin
      octet_sum[octet] = quad_sum[2*octet] + quad_sum[2*octet+1];
    end
    expected_tree = octet_sum[0] + octet_sum[1] + octet_sum[2];
  end

  // The lanes' adders take a negated lane as its ones' complement and its +1 as a
  // carry-in elsewhere. Counting the adders level by level, then the last adder and the
  // accumulator, lane b's +1 enters adder b. So every adder's result is the sum of its
  // lanes plus a small carry count, which the node lemmas below state level by level.
  // Each holds only with the pair, quad or octet sum within its bound, which the next
  // level needs to rule out a wrap in 25 bits.
  localparam int unsigned Level2Carry = NumLanes / 2;
  localparam int unsigned Level3Carry = Level2Carry + NumLanes / 4;
  localparam int unsigned Level4Carry = Level3Carry + NumLanes / 8;
  localparam int unsigned TreeCarry = Level4Carry + 1;
  localparam int unsigned AccCarry = TreeCarry + 1;

  typedef logic signed [TreeWidth-1:0] node_t;
  typedef logic signed [5:0] carry_t;

  logic  [NumLanes-1:0] negated;
  carry_t               carry1         [NumLanes/2];
  carry_t               carry2         [NumLanes/4];
  carry_t               carry3         [NumLanes/8];
  carry_t               carry4;
  logic  [NumLanes/2-1:0] level1_exact;
  logic  [NumLanes/4-1:0] level2_exact;
  logic  [NumLanes/8-1:0] level3_exact;
  logic                 level4_exact;
  logic                 tree_exact;

  assign negated = lane_cmd_i.tree_op == TreeProduct ? lane_cmd_i.minus : '0;

  always_comb begin
    for (int unsigned pair = 0; pair < NumLanes / 2; pair++) begin
      carry1[pair] = carry_t'(negated[pair]) - carry_t'(negated[2*pair])
          - carry_t'(negated[2*pair+1]);
      level1_exact[pair] = `HEK_UNKNOWN(pair_sum[pair])
          || level1[pair] == node_t'(pair_sum[pair]) + node_t'(carry1[pair])
          && bounded(pair_sum[pair], 2);
    end
    for (int unsigned quad = 0; quad < NumLanes / 4; quad++) begin
      carry2[quad] = carry1[2*quad] + carry1[2*quad+1] + carry_t'(negated[Level2Carry+quad]);
      level2_exact[quad] = `HEK_UNKNOWN(quad_sum[quad])
          || level2[quad] == node_t'(quad_sum[quad]) + node_t'(carry2[quad])
          && bounded(quad_sum[quad], 4);
    end
    for (int unsigned octet = 0; octet < NumLanes / 8; octet++) begin
      carry3[octet] = carry2[2*octet] + carry2[2*octet+1] + carry_t'(negated[Level3Carry+octet]);
      level3_exact[octet] = `HEK_UNKNOWN(octet_sum[octet])
          || level3[octet] == node_t'(octet_sum[octet]) + node_t'(carry3[octet])
          && bounded(octet_sum[octet], 8);
    end
    carry4 = carry3[0] + carry3[1] + carry_t'(negated[Level4Carry]);
    level4_exact = `HEK_UNKNOWN(octet_sum[0]) || `HEK_UNKNOWN(octet_sum[1])
        || level4 == node_t'(octet_sum[0] + octet_sum[1]) + node_t'(carry4);
    tree_exact = `HEK_UNKNOWN(expected_tree)
        || ref_t'(tree_sum) == expected_tree - ref_t'(negated[AccCarry])
        && bounded(expected_tree, NumLanes);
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

  // A phase's sum holds its start value and one tree result per add, so it stays within
  // (1 + 24 * adds) * 2^19, below the 2^26 of the accumulator for four adds.
  logic [1:0] acc_exact;
  logic [1:0] acc_bounded;

  always_comb begin
    for (int unsigned phase = 0; phase < 2; phase++) begin
      acc_bounded[phase] = `HEK_UNKNOWN(shadow_q[phase])
          || bounded(shadow_q[phase], 1 + NumLanes * int'(adds_q[phase]));
    end
    acc_exact[0] = `HEK_UNKNOWN(shadow_q[0]) || ref_t'($signed(lane_rsp_o.acc0)) == shadow_q[0];
    acc_exact[1] = `HEK_UNKNOWN(shadow_q[1]) || ref_t'($signed(lane_rsp_o.acc1)) == shadow_q[1];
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

  // a lane never gets plus and minus together, which hek_ecctl proves as f_sign_once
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
`elsif HEK_FORMAL_SUMS
  // a product pass holds every word, which hek_ecctl proves as f_product_holds
  f_product_holds :
  assume property (@(posedge clk_i) !rst_ni || lane_cmd_i.tree_op != TreeProduct
      || (lane_cmd_i.operand == '0 && !lane_cmd_i.first && lane_cmd_i.alu_op != AluLoad));

  // The whole tree in one proof had not ended after ten minutes. Each level task cuts
  // the adders and sums of the level before (cutpoint in its script) and assumes that
  // level's lemma, which the task before proves, and the accumulator task cuts the
  // tree and the expected tree sum and assumes the last lemma.
`ifdef HEK_FORMAL_LEVEL1
  f_tree_level1 :
  assert property (@(posedge clk_i) !rst_ni || &level1_exact);
`elsif HEK_FORMAL_LEVEL2
  f_tree_level1 :
  assume property (@(posedge clk_i) !rst_ni || &level1_exact);
  f_tree_level2 :
  assert property (@(posedge clk_i) !rst_ni || &level2_exact);
`elsif HEK_FORMAL_LEVEL3
  f_tree_level2 :
  assume property (@(posedge clk_i) !rst_ni || &level2_exact);
  f_tree_level3 :
  assert property (@(posedge clk_i) !rst_ni || &level3_exact);
`elsif HEK_FORMAL_LEVEL4
  f_tree_level3 :
  assume property (@(posedge clk_i) !rst_ni || &level3_exact);
  f_tree_level4 :
  assert property (@(posedge clk_i) !rst_ni || (level4_exact && tree_exact));
`else
  f_tree_level4 :
  assume property (@(posedge clk_i) !rst_ni || tree_exact);
  // tree results since the last start, which hek_ecctl proves as f_adds_bound
  f_acc_adds :
  assume property (@(posedge clk_i) !rst_ni || lane_cmd_i.tree_op == TreeOff
      || lane_cmd_i.acc_first || adds_q[acc_phase] < 3'(MaxAdds));

  f_acc_count :
  assert property (@(posedge clk_i) adds_q[0] <= 3'(MaxAdds) && adds_q[1] <= 3'(MaxAdds));
  f_acc_range :
  assert property (@(posedge clk_i) acc_bounded[0] && acc_bounded[1]);
  f_acc_exact :
  assert property (@(posedge clk_i) acc_exact[0] && acc_exact[1]);
`endif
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
  p_tree_levels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &level1_exact && &level2_exact && &level3_exact && level4_exact && tree_exact);
  p_acc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adds_q[0] <= 3'(MaxAdds) && adds_q[1] <= 3'(MaxAdds));
  p_acc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_bounded[0] && acc_bounded[1]);
  p_acc_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_exact[0] && acc_exact[1]);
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
    .bank_q    (bank_q),
    .level1    (level1),
    .level2    (level2),
    .level3    (level3),
    .level4    (level4),
    .tree_sum  (tree_sum)
);
