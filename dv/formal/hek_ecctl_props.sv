// Lane command contract of hek_ecctl, the one that hek_lanes relies on
module hek_ecctl_props
  import hek_pkg::*;
  import hek_ec_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input hek_slot_t     slot_i,
    input hek_ctl_t      ctl_i,
    input hek_lane_cmd_t lane_cmd_o,
    input logic          slot_seen_q
);

  localparam int unsigned MaxAdds = 4;
  localparam logic [SlotIndexWidth-1:0] LastProbeSlot = SlotIndexWidth'(LeadInSlots - 1);
  localparam logic [SlotIndexWidth-1:0] LastCorrelateSlot =
      SlotIndexWidth'(LeadInSlots + PnPeriod - 1);

  // tree results added into each phase since it was last started
  logic [2:0] adds_q[2];
  logic phase;
  logic tree_on;
  logic adds_ok;

  assign phase   = lane_cmd_o.acc_phase;
  assign tree_on = lane_cmd_o.tree_op != TreeOff;
  assign adds_ok = !tree_on || lane_cmd_o.acc_first || adds_q[phase] < 3'(MaxAdds);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adds_q[0] <= '0;
      adds_q[1] <= '0;
    end else if (tree_on) begin
      adds_q[phase] <= lane_cmd_o.acc_first ? 3'd1
          : (adds_q[phase] == '1 ? adds_q[phase] : adds_q[phase] + 3'd1);
    end
  end

  // a phase change at a slot start follows the phase table
  function automatic logic arc_legal(hek_phase_e from, hek_phase_e to);
    case (to)
      PhCorrelate: return from == PhProbe;
      PhLoad: return from == PhCorrelate;
      PhHold: return from == PhLoad;
      PhConverge: return from inside {PhLoad, PhHold};
      PhData: return from == PhConverge;
      PhProbe: return from == PhQuiet;
      default: return 1'b1;
    endcase
  endfunction

`ifdef FORMAL
  logic initial_q = 1'b1;
  logic reset_q;
  logic slot_end_q;
  logic [3:0] slot_cycle_q;
  hek_ctl_t ctl_q;
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (slot_i.slot_start) begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
    reset_q <= !rst_ni;
    slot_end_q <= rst_ni && slot_i.strobe && slot_i.phase;
    slot_cycle_q <= rst_ni ? slot_i.slot_cycle : '1;
    ctl_q <= ctl_i;
  end

  // Slot timing and attempt control as hek_probe drives them, which its own property
  // file proves: the slot cycle counts up from a slot start and saturates, and the
  // attempt control changes only at a slot start, except for a phase change to IDLE,
  // QUIET or FAIL. An attempt starts with PROBE, and the first slot starts in a phase
  // without a pass.
  //
  // The registered lane command plans a filter, sum or TDR pass from the plan of the next
  // slot taken a cycle before its start, so the proof also needs what makes that plan
  // right or wrong only towards no pass. A slot ends no earlier than slot cycle 1, the
  // converter latency changes only in QUIET, and PROBE and CORRELATE end at their last
  // slot index. Without these the induction finds slots that gain a pass unplanned.
  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end else if (rst_ni) begin
      assume (slot_i.slot_start == slot_end_q);
      if (slot_i.slot_start) begin
        assume (ctl_i.attempt_start || ctl_i.slot_index == (&ctl_q.slot_index
                ? ctl_q.slot_index : ctl_q.slot_index + 1'b1));
        assume (ctl_i.phase == ctl_q.phase || arc_legal(ctl_q.phase, ctl_i.phase));
        assume (ctl_i.phase != PhProbe || ctl_q.phase == PhProbe || ctl_i.attempt_start);
      end
      assume (!ctl_i.attempt_start || ctl_i.phase == PhProbe);
      assume (seen_q || ctl_i.phase inside {PhIdle, PhQuiet, PhFail}
          || (slot_i.slot_start && ctl_i.phase inside {PhBackoff, PhProbe}));
      assume (!ctl_i.attempt_start || ctl_i.slot_index == '0);
      assume (slot_i.slot_cycle == (slot_end_q ? 4'd0
          : (slot_cycle_q == '1 ? slot_cycle_q : slot_cycle_q + 1'b1)));
      assume (slot_i.slot_cycle != '0 || !slot_i.phase);
      assume (ctl_i.phase != PhProbe || ctl_i.slot_index <= LastProbeSlot);
      assume (ctl_i.phase != PhCorrelate || ctl_i.slot_index <= LastCorrelateSlot);

      // hek_probe proves these from the second cycle out of reset on
      if (!reset_q) begin
        assume (ctl_i.conv_latency == ctl_q.conv_latency || ctl_i.phase == PhQuiet);
        if (!slot_i.slot_start) begin
          assume (ctl_i.slot_index == ctl_q.slot_index);
          assume (!ctl_i.attempt_start && !ctl_i.converge_start);
          assume (ctl_i.phase == ctl_q.phase || ctl_i.phase inside {PhIdle, PhQuiet, PhFail});
        end
      end
    end
  end

  f_write_with_shift :
  assert property (@(posedge clk_i) !rst_ni || lane_cmd_o.alu_op == AluHold || lane_cmd_o.shift);
  f_select_first :
  assert property (@(posedge clk_i)
      !rst_ni || lane_cmd_o.tree_op != TreeSelect || lane_cmd_o.acc_first);
  f_seen :
  assert property (@(posedge clk_i) !rst_ni || seen_q == slot_seen_q);
  f_adds_bound :
  assert property (@(posedge clk_i) !rst_ni || adds_ok);
  f_product_holds :
  assert property (@(posedge clk_i) !rst_ni || lane_cmd_o.tree_op != TreeProduct
      || (lane_cmd_o.operand == '0 && !lane_cmd_o.first && lane_cmd_o.alu_op != AluLoad));
  f_sign_once :
  assert property (@(posedge clk_i) !rst_ni || (lane_cmd_o.plus & lane_cmd_o.minus) == '0);
`else
  p_write_with_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_cmd_o.alu_op != AluHold |-> lane_cmd_o.shift);
  p_select_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_cmd_o.tree_op == TreeSelect |-> lane_cmd_o.acc_first);
  p_adds_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adds_ok);
  p_product_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_cmd_o.tree_op == TreeProduct
      |-> lane_cmd_o.operand == '0 && !lane_cmd_o.first && lane_cmd_o.alu_op != AluLoad);
  p_sign_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_cmd_o.plus & lane_cmd_o.minus) == '0);
`endif

endmodule

bind hek_ecctl hek_ecctl_props u_ecctl_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .slot_i     (slot_i),
    .ctl_i      (ctl_i),
    .lane_cmd_o (lane_cmd_o),
    .slot_seen_q(slot_seen_q)
);
