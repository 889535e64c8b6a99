// Echo canceller lanes: 24 rotating coefficient banks, their ALUs and the reduction tree.
// Each lane keeps eight 28-bit words in flops that shift by one word when the bank is
// enabled, so word 0 is the only read and the ALU result enters at word 7. The tree adds
// the 24 signed head products of a cycle into one of two per-phase accumulators, which
// hold the echo estimate, the sum pass result or a single selected head for hek_ecctl.
module hek_lanes
  import hek_pkg::*;
  import hek_ec_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hek_lane_cmd_t lane_cmd_i,
    output hek_lane_rsp_t lane_rsp_o,
    output hek_echo_t     echo_o
);

  `include "hek_assert.svh"

  localparam int unsigned SumWidth = WordWidth + 1;
  localparam int unsigned WideWidth = WordWidth + 2;
  localparam logic signed [WideWidth-1:0] WordMax = WideWidth'((1 << (WordWidth - 1)) - 1);
  localparam logic signed [WideWidth-1:0] WordMin = -WideWidth'(1 << (WordWidth - 1));
  localparam logic signed [AccWidth:0] AccMax = (AccWidth + 1)'((1 << (AccWidth - 1)) - 1);
  localparam logic signed [AccWidth:0] AccMin = -(AccWidth + 1)'(1 << (AccWidth - 1));

  logic signed [WordWidth-1:0] bank_q[NumLanes][BankDepth];
  logic signed [TreeWidth-1:0] term[NumLanes];
  logic [NumLanes-1:0] borrow;
  logic signed [TreeWidth-1:0] tree_sum;
  logic signed [AccWidth-1:0] acc_q[2];
  logic signed [AccWidth:0] acc_next;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned LaneIndex = lane;

    logic signed [WordWidth-1:0] head;
    logic signed [WordWidth-1:0] base;
    logic signed [WordWidth-1:0] addend;
    logic signed [SumWidth-1:0] sum;
    logic signed [WideWidth-1:0] wide;
    logic signed [WordWidth-1:0] tail;
    hek_sym_t symbol;
    logic negate;
    logic active;
    logic pick;
    logic flip;

    assign head = bank_q[lane][0];
    assign symbol = lane_cmd_i.symbol[lane];

    // ALU, the symbol picks add, subtract or nothing
    assign active = lane_cmd_i.alu_op == AluLoad
        || (lane_cmd_i.alu_op != AluHold && symbol != 2'sd0);
    assign negate = active && symbol == -2'sd1 && lane_cmd_i.alu_op != AluLoad;
    assign base = lane_cmd_i.alu_op == AluFirst ? WordWidth'(0) : head;
    assign addend = active ? (lane_cmd_i.operand ^ $signed({WordWidth{negate}})) : WordWidth'(0);
    assign sum = SumWidth'(base) + SumWidth'(addend) + $signed(SumWidth'(negate));
    assign wide = lane_cmd_i.alu_op == AluLoad ? $signed({sum, 1'b0}) : WideWidth'(sum);
    assign tail = wide > WordMax ? WordWidth'(WordMax)
        : wide < WordMin ? WordWidth'(WordMin) : WordWidth'(wide);

    // bank
    always_ff @(posedge clk_i) begin
      if (lane_cmd_i.shift) begin
        for (int unsigned word = 0; word < BankDepth - 1; word++) begin
          bank_q[lane][word] <= bank_q[lane][word+1];
        end
        bank_q[lane][BankDepth-1] <= tail;
      end
    end

    // tree input, negated as ones' complement with the +1 counted in borrow
    assign pick = (lane_cmd_i.tree_op == TreeProduct && symbol != 2'sd0)
        || (lane_cmd_i.tree_op == TreeSelect && lane_cmd_i.lane == LaneIndexWidth'(LaneIndex));
    assign flip = lane_cmd_i.tree_op == TreeProduct && symbol == -2'sd1;
    assign term[lane] = pick ? TreeWidth'($signed(
        head[WordWidth-1:HeadLsb] ^ {CoefWidth{flip}}
    )) : TreeWidth'(0);
    assign borrow[lane] = pick && flip;

    `HEK_ASSERT(a_word_no_wrap,
                lane_cmd_i.shift && !$isunknown(wide) |-> tail[WordWidth-1] == wide[WideWidth-1])
  end

  // reduction tree
  always_comb begin
    tree_sum = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      tree_sum = tree_sum + term[lane] + $signed(TreeWidth'(borrow[lane]));
    end
  end

  // per-phase accumulators
  assign acc_next = lane_cmd_i.acc_first ? (AccWidth + 1)'(tree_sum)
      : (AccWidth + 1)'(acc_q[lane_cmd_i.acc_phase]) + (AccWidth + 1)'(tree_sum);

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

  // The accumulator holds at most 96 heads of 20 bits, which is exact in 27 bits.
  `HEK_ASSERT(a_acc_no_wrap, lane_cmd_i.tree_op != TreeOff && !$isunknown(acc_next)
                             |-> acc_next <= AccMax && acc_next >= AccMin)
  // A bank is written only at its tail and only while it shifts.
  `HEK_ASSERT(a_write_with_shift, lane_cmd_i.alu_op != AluHold |-> lane_cmd_i.shift)
  `HEK_ASSERT(a_select_loads, lane_cmd_i.tree_op == TreeSelect |-> lane_cmd_i.acc_first)
  `HEK_ASSERT_KNOWN(a_cmd_known, {lane_cmd_i.shift, lane_cmd_i.alu_op, lane_cmd_i.tree_op})
  `HEK_ASSERT_KNOWN(a_echo_known, {echo_o.valid, echo_o.phase})

endmodule
