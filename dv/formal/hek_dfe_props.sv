// DFE tap properties of hek_dfe: one write per bank and cycle, no wrap
`include "hek_props.svh"

module hek_dfe_props
  import hek_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           rotate,
    input logic                           updating,
    input logic                           clearing,
    input logic signed [DfeWordWidth-1:0] head_word[NumDfeTaps/BankDepth],
    input logic signed [DfeWordWidth-1:0] bank_q   [NumDfeTaps/BankDepth][BankDepth]
);

  localparam int unsigned NumBanks = NumDfeTaps / BankDepth;
  localparam int unsigned BankWords = BankDepth;
  localparam int unsigned RefWidth = 32;
  // a DFE step is 256 >>> shift at most
  localparam logic signed [RefWidth-1:0] StepMax = 256;

  typedef logic signed [RefWidth-1:0] ref_t;

  logic signed [DfeWordWidth-1:0] bank_past_q[NumBanks][BankWords];
  logic signed [DfeWordWidth-1:0] head_past_q[NumBanks];
  logic rotate_q;
  logic updating_q;
  logic clearing_q;
  logic started_q;

  always_ff @(posedge clk_i) begin
    bank_past_q <= bank_q;
    head_past_q <= head_word;
    rotate_q <= rotate;
    updating_q <= updating;
    clearing_q <= clearing;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // The words are not reset, so unknown words are compared with === in a four-state
  // simulator and a step from an unknown word is skipped.
  logic [NumBanks-1:0] held;
  logic [NumBanks-1:0] shifted;
  logic [NumBanks-1:0] step_ok;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      ref_t change;
      held[bank] = bank_q[bank] === bank_past_q[bank];
      shifted[bank] = 1'b1;
      for (int unsigned word = 0; word < BankWords - 1; word++) begin
        shifted[bank] &= bank_q[bank][word] === bank_past_q[bank][word+1];
      end
      change = ref_t'(bank_q[bank][BankWords-1]) - ref_t'(head_past_q[bank]);
      if (clearing_q) begin
        step_ok[bank] = bank_q[bank][BankWords-1] == '0;
      end else if (!updating_q) begin
        step_ok[bank] = bank_q[bank][BankWords-1] === head_past_q[bank];
      end else begin
        step_ok[bank] =
        `HEK_UNKNOWN(head_past_q[bank])
        || (change <= StepMax && change >= -StepMax);
      end
    end
  end

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_ni);
    end
  end

  f_held :
  assert property (@(posedge clk_i) !started_q || rotate_q || &held);
  f_one_write :
  assert property (@(posedge clk_i) !started_q || !rotate_q || &shifted);
  f_step_no_wrap :
  assert property (@(posedge clk_i) !started_q || !rotate_q || &step_ok);
`else
  p_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rotate |=> &held);
  p_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rotate |=> &shifted);
  p_step_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rotate |=> &step_ok);
`endif

endmodule

bind hek_dfe hek_dfe_props u_ffe_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rotate   (pass_active_q),
    .updating (pass_update_q),
    .clearing (pass_clear_q || pass_zero_q),
    .head_word(head),
    .bank_q   (bank_q)
);
