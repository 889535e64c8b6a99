// Echo canceller lanes: 24 rotating coefficient banks, their ALUs and the reduction tree.
// Each lane keeps eight 28-bit words in flops that shift by one word when the bank is
// enabled, so word 0 is the only read and the ALU result enters at word 7. The tree adds
// the 24 signed head products of a cycle into one of two per-phase accumulators, which
// hold the echo estimate, the sum pass result or a single selected head for hek_ecctl.
module hek_lanes
  import hek_pkg::*;
  import hek_ec_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  hek_lane_cmd_t   lane_cmd_i,
    input  hek_tail_start_t tail_i,
    output hek_lane_rsp_t   lane_rsp_o,
    output hek_echo_t       echo_o
);

  `include "hek_assert.svh"

  localparam int unsigned TreePairs = NumLanes / 2;
  localparam logic signed [AccWidth:0] AccMax = (AccWidth + 1)'((1 << (AccWidth - 1)) - 1);
  localparam logic signed [AccWidth:0] AccMin = -(AccWidth + 1)'(1 << (AccWidth - 1));

  logic signed [WordWidth-1:0] bank_q[NumLanes][BankDepth];
  logic signed [TreeWidth-1:0] term[NumLanes];
  logic [NumLanes-1:0] borrow;
  logic signed [TreeWidth-1:0] tree_sum;
  logic signed [AccWidth-1:0] acc_q[2];
  logic signed [AccWidth-1:0] acc_base;
  logic signed [TailStartWidth-1:0] acc_start;
  logic signed [AccWidth:0] acc_next;
  logic signed [WordWidth-1:0] operand_inverse;

  // every lane adds the operand or its complement, so the inversion is shared
  assign operand_inverse = ~lane_cmd_i.operand;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned LaneIndex = lane;

    logic signed [WordWidth-1:0] head;
    logic signed [WordWidth-1:0] base;
    logic signed [WordWidth-1:0] addend;
    logic [WordWidth-1:HeadLsb] propagate_bits;
    logic signed [WordWidth:0] sum;
    logic overflow;
    logic signed [WordWidth-1:0] tail;
    logic load;
    logic product;
    logic selected;

    assign head = bank_q[lane][0];

    // ALU, the lane's own command bits pick add, subtract or nothing. The load pass adds
    // twice the head to twice C_p, which the control sends, because doubling the head here
    // is cheaper than doubling the sum. The head then holds a correlation sum, which is
    // below 2^26 in magnitude, so the doubled head is exact.
    assign load = lane_cmd_i.alu_op == AluLoad;
    assign base = lane_cmd_i.first ? WordWidth'(0) : load ? head <<< 1 : head;
    assign addend = (lane_cmd_i.operand & $signed(
        {WordWidth{lane_cmd_i.plus[lane]}}
    )) | (operand_inverse & $signed(
        {WordWidth{lane_cmd_i.minus[lane]}}
    ));

    // A plain sum with one bit of headroom, saturated to 28 bits. Synthesis builds a
    // smaller adder from it than from carries written out per bit, and the lanes have the
    // time for it.
    assign sum = (WordWidth + 1)'(base) + (WordWidth + 1)'(addend) + $signed(
        (WordWidth + 1)'(lane_cmd_i.minus[lane])
    );
    assign overflow = sum[WordWidth] != sum[WordWidth-1];
    assign tail = $signed(
        overflow ? {sum[WordWidth], {(WordWidth - 1) {!sum[WordWidth]}}} : sum[WordWidth-1:0]
    );

    // bank
    always_ff @(posedge clk_i) begin
      if (lane_cmd_i.shift) begin
        for (int unsigned word = 0; word < BankDepth - 1; word++) begin
          bank_q[lane][word] <= bank_q[lane][word+1];
        end
        bank_q[lane][BankDepth-1] <= tail;
      end
    end

    // Tree input, negated as ones' complement with the +1 counted in borrow. A product pass
    // adds a zero operand, so base ^ addend is the head with the lane's sign applied.
    assign propagate_bits = $unsigned(base[WordWidth-1:HeadLsb] ^ addend[WordWidth-1:HeadLsb]);
    assign product = lane_cmd_i.tree_op == TreeProduct
        && (lane_cmd_i.plus[lane] || lane_cmd_i.minus[lane]);
    assign selected = lane_cmd_i.tree_op == TreeSelect
        && lane_cmd_i.lane == LaneIndexWidth'(LaneIndex);
    assign term[lane] = TreeWidth'($signed(
        (propagate_bits & {CoefWidth{product}})
        | (head[WordWidth-1:HeadLsb] & {CoefWidth{selected}})
    ));
    assign borrow[lane] = product && lane_cmd_i.minus[lane];

    // the saturated word keeps the sign of the exact sum
    `HEK_ASSERT(a_word_no_wrap,
                lane_cmd_i.shift && !$isunknown(sum) |-> tail[WordWidth-1] == sum[WordWidth])
    `HEK_ASSERT(a_load_head_range, load |-> head[WordWidth-1] == head[WordWidth-2])
  end

  // Reduction tree of 23 adders, balanced. Each adder and the accumulator take one borrow
  // as carry-in, which uses up the 24 borrows.
  logic signed [TreeWidth-1:0] level1 [  TreePairs];
  logic signed [TreeWidth-1:0] level2 [TreePairs/2];
  logic signed [TreeWidth-1:0] level3 [TreePairs/4];
  logic signed [TreeWidth-1:0] level4;

  for (genvar pair = 0; pair < TreePairs; pair++) begin : g_level1
    assign level1[pair] = term[2*pair] + term[2*pair+1] + $signed(TreeWidth'(borrow[pair]));
  end
  for (genvar pair = 0; pair < TreePairs / 2; pair++) begin : g_level2
    assign level2[pair] = level1[2*pair] + level1[2*pair+1] + $signed(
        TreeWidth'(borrow[TreePairs+pair])
    );
  end
  for (genvar pair = 0; pair < TreePairs / 4; pair++) begin : g_level3
    assign level3[pair] = level2[2*pair] + level2[2*pair+1] + $signed(
        TreeWidth'(borrow[TreePairs+TreePairs/2+pair])
    );
  end
  assign level4 = level3[0] + level3[1] + $signed(TreeWidth'(borrow[NumLanes-3]));
  assign tree_sum = level4 + level3[2] + $signed(TreeWidth'(borrow[NumLanes-2]));

  // per-phase accumulators, a filter pass starts from the phase's tail estimate
  assign acc_start = lane_cmd_i.acc_phase ? tail_i.t1 : tail_i.t0;
  assign acc_base = !lane_cmd_i.acc_first ? acc_q[lane_cmd_i.acc_phase]
      : lane_cmd_i.acc_tail ? AccWidth'(acc_start) : AccWidth'(0);
  assign acc_next = (AccWidth + 1)'(acc_base) + (AccWidth + 1)'(tree_sum) + $signed(
      (AccWidth + 1)'(borrow[NumLanes-1])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q[0] <= '0;
      acc_q[1] <= '0;
    end else if (lane_cmd_i.tree_op != TreeOff) begin
      acc_q[lane_cmd_i.acc_phase] <= AccWidth'(acc_next);
    end
  end

  assign lane_rsp_o.acc0 = acc_q[0];
  assign lane_rsp_o.acc1 = acc_q[1];

  assign echo_o.valid = lane_cmd_i.echo_valid;
  assign echo_o.phase = lane_cmd_i.echo_phase;
  assign echo_o.value = lane_cmd_i.echo_zero ? EstWidth'(0)
      : EstWidth'(acc_q[lane_cmd_i.echo_phase]);

  // The accumulator holds at most 96 heads of 20 bits and a 20-bit tail estimate, which is
  // exact in 27 bits.
  `HEK_ASSERT(a_acc_no_wrap, lane_cmd_i.tree_op != TreeOff && !$isunknown(acc_next)
                             |-> acc_next <= AccMax && acc_next >= AccMin)
  // A bank is written only at its tail and only while it shifts, and a product pass holds it.
  `HEK_ASSERT(a_write_with_shift, lane_cmd_i.alu_op != AluHold |-> lane_cmd_i.shift)
  `HEK_ASSERT(a_product_holds,
              lane_cmd_i.tree_op == TreeProduct |-> lane_cmd_i.operand == '0 && !lane_cmd_i.first)
  `HEK_ASSERT(a_sign_once, (lane_cmd_i.plus & lane_cmd_i.minus) == '0)
  `HEK_ASSERT(a_select_loads, lane_cmd_i.tree_op == TreeSelect |-> lane_cmd_i.acc_first)
  `HEK_ASSERT(a_tail_in_product, lane_cmd_i.acc_tail |-> lane_cmd_i.tree_op == TreeProduct)
  `HEK_ASSERT_KNOWN(a_cmd_known, {lane_cmd_i.shift, lane_cmd_i.alu_op, lane_cmd_i.tree_op})
  `HEK_ASSERT_KNOWN(a_echo_known, {echo_o.valid, echo_o.phase})

endmodule
