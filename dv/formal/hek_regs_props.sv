// APB slave properties of hek_regs: one wait state, no side effect on an error
module hek_regs_props
  import hek_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic          [ 7:0] paddr_i,
    input logic          [31:0] pwdata_i,
    input logic          [31:0] prdata_o,
    input logic                 pready_o,
    input logic                 pslverr_o,
    input hek_cfg_t             cfg_o,
    input hek_cmd_t             cmd_o,
    input hek_coef_req_t        coef_req_o,
    input hek_irq_t             irq_status_q,
    input hek_irq_t             irq_enable_q
);

  logic setup;
  logic access;
  logic first_access;
  logic second_access;

  // bus state, reset like the slave
  logic setup_q;
  logic first_q;
  logic error_q;
  logic ready_q;
  hek_cfg_t cfg_q;
  hek_coef_req_t coef_req_q;
  hek_irq_t irq_status_past_q;
  hek_irq_t irq_enable_past_q;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign first_access = access && setup_q;
  assign second_access = access && first_q && !ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      first_q <= 1'b0;
      error_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      setup_q <= setup;
      first_q <= first_access;
      error_q <= pready_o && pslverr_o;
      ready_q <= pready_o;
    end
  end

  // values of the cycle before, for the no-side-effect checks
  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_o;
    coef_req_q <= coef_req_o;
    irq_status_past_q <= irq_status_q;
    irq_enable_past_q <= irq_enable_q;
  end

`ifdef FORMAL
  // Reset in the first cycle, then a legal APB3 master: an access follows its setup
  // with the same request and holds it until ready. An access without a setup is
  // allowed only in the first cycle after reset, where a transfer straddled it.
  logic started_q = 1'b0;
  logic reset_q = 1'b1;
  logic held_q = 1'b0;
  logic pwrite_q;
  logic [7:0] paddr_q;
  logic [31:0] pwdata_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    reset_q <= !rst_ni;
    held_q <= rst_ni && psel_i && !(access && pready_o);
    pwrite_q <= pwrite_i;
    paddr_q <= paddr_i;
    pwdata_q <= pwdata_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && held_q) begin
      assume (psel_i && penable_i);
      assume (pwrite_i == pwrite_q && paddr_i == paddr_q && pwdata_i == pwdata_q);
    end
    if (rst_ni && !held_q && !reset_q) begin
      assume (!(psel_i && penable_i));
    end
  end

  f_reset_quiet :
  assert property (@(posedge clk_i) rst_ni || (!pready_o && !pslverr_o));
  f_ready_in_access :
  assert property (@(posedge clk_i) !pready_o || access);
  f_error_with_ready :
  assert property (@(posedge clk_i) !pslverr_o || pready_o);
  f_wait_state :
  assert property (@(posedge clk_i) !rst_ni || !first_access || !pready_o);
  f_second_cycle :
  assert property (@(posedge clk_i) !rst_ni || !second_access || pready_o);
  f_straddle_ends :
  assert property (@(posedge clk_i) !rst_ni || !(access && reset_q) || (pready_o && pslverr_o));
  f_error_reads_zero :
  assert property (@(posedge clk_i) !pslverr_o || prdata_o == '0);
  f_error_keeps_cfg :
  assert property (@(posedge clk_i) !rst_ni || !error_q || cfg_o == cfg_q);
  f_error_no_command :
  assert property (@(posedge clk_i) !rst_ni || !error_q || (cmd_o == '0 && !coef_req_o.start));
  f_error_keeps_select :
  assert property (@(posedge clk_i)
      !rst_ni || !error_q
      || (coef_req_o.bank == coef_req_q.bank && coef_req_o.index == coef_req_q.index));
  f_error_keeps_irq :
  assert property (@(posedge clk_i)
      !rst_ni || !error_q
      || (irq_enable_q == irq_enable_past_q && (irq_status_q & irq_status_past_q) == irq_status_past_q));

  f_cover_error_write :
  cover property (@(posedge clk_i) rst_ni && error_q && $past(pwrite_i));
  f_cover_straddle :
  cover property (@(posedge clk_i) rst_ni && access && reset_q);
`else
  // the same properties as concurrent assertions for the simulator
  p_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o);
  p_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> access);
  p_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  p_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup ##1 access |-> !pready_o);
  p_second_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup ##1 access ##1 access |-> pready_o);
  p_straddle_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      rst_ni
  ) && access |-> pready_o && pslverr_o);
  p_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> prdata_o == '0);
  p_error_keeps_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pslverr_o |=> cfg_o == $past(
      cfg_o
  ));
  p_error_no_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_o && pslverr_o |=> cmd_o == '0 && !coef_req_o.start);
  p_error_keeps_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_o && pslverr_o |=> coef_req_o.bank == $past(
      coef_req_o.bank
  ) && coef_req_o.index == $past(
      coef_req_o.index
  ));
  p_error_keeps_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_o && pslverr_o |=> irq_enable_q == $past(
      irq_enable_q
  ) && (irq_status_q & $past(
      irq_status_q
  )) == $past(
      irq_status_q
  ));
`endif

endmodule

bind hek_regs hek_regs_props u_regs_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .cfg_o       (cfg_o),
    .cmd_o       (cmd_o),
    .coef_req_o  (coef_req_o),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q)
);
