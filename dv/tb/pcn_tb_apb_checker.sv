// =============================================================================
// pcn_tb_apb_checker.sv : APB4 protocol and reset assertions
// =============================================================================

module pcn_tb_apb_checker
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic                 clk_i,
  input logic                 int_rst_ni,
  input logic                 psel_i,
  input logic                 penable_i,
  input logic                 pwrite_i,
  input logic [11:0]          paddr_i,
  input logic [31:0]          pwdata_i,
  input logic [3:0]           pstrb_i,
  input logic [2:0]           pprot_i,
  input logic                 pready_i,
  input logic [31:0]          prdata_i,
  input logic                 pslverr_i,
  input logic                 irq_i,
  input logic [GainWidth-1:0] rf_gain_i
);

  localparam logic [GainWidth-1:0] ResetGain = 7'd64;

  logic [51:0] request;
  logic        completes;

  assign request   = {pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i};
  assign completes = psel_i && penable_i && pready_i;

  // ---------------------------------------------------------------------------
  // Host side
  // ---------------------------------------------------------------------------
  property p_setup_then_access;
    @(posedge clk_i) disable iff (!int_rst_ni) psel_i && !penable_i |=> psel_i && penable_i;
  endproperty

  property p_request_stable;
    @(posedge clk_i) disable iff (!int_rst_ni)
    psel_i && (!penable_i || !pready_i) |=> $stable(request);
  endproperty

  property p_wait_holds;
    @(posedge clk_i) disable iff (!int_rst_ni)
    psel_i && penable_i && !pready_i |=> psel_i && penable_i;
  endproperty

  property p_enable_with_select;
    @(posedge clk_i) disable iff (!int_rst_ni) penable_i |-> psel_i;
  endproperty

  property p_read_strobes_low;
    @(posedge clk_i) disable iff (!int_rst_ni) psel_i && !pwrite_i |-> pstrb_i == 4'h0;
  endproperty

  // ---------------------------------------------------------------------------
  // Block side
  // ---------------------------------------------------------------------------
  property p_error_only_on_completion;
    @(posedge clk_i) pslverr_i |-> completes;
  endproperty

  property p_rdata_zero_when_idle;
    @(posedge clk_i) !(completes && !pwrite_i) |-> prdata_i == 32'h0;
  endproperty

  property p_ready_outside_reset;
    @(posedge clk_i) int_rst_ni |-> pready_i === 1'b1;
  endproperty

  property p_outputs_known;
    @(posedge clk_i) int_rst_ni |-> !$isunknown({pslverr_i, irq_i, rf_gain_i, prdata_i});
  endproperty

  property p_reset_ready;
    @(posedge clk_i) !int_rst_ni |-> pready_i === 1'b0 && pslverr_i === 1'b0;
  endproperty

  property p_reset_rdata;
    @(posedge clk_i) !int_rst_ni |-> prdata_i === 32'h0;
  endproperty

  property p_reset_irq;
    @(posedge clk_i) !int_rst_ni |-> irq_i === 1'b0;
  endproperty

  property p_reset_gain;
    @(posedge clk_i) !int_rst_ni |-> rf_gain_i === ResetGain;
  endproperty

  a_setup_then_access: assert property (p_setup_then_access)
  else tb_fail("APB: setup phase not followed by access phase");
  a_request_stable: assert property (p_request_stable)
  else tb_fail("APB: request changed inside a transfer");
  a_wait_holds: assert property (p_wait_holds)
  else tb_fail("APB: transfer abandoned during a wait state");
  a_enable_with_select: assert property (p_enable_with_select)
  else tb_fail("APB: PENABLE without PSEL");
  a_read_strobes_low: assert property (p_read_strobes_low)
  else tb_fail("APB: PSTRB set on a read");
  a_error_only_on_completion: assert property (p_error_only_on_completion)
  else tb_fail("APB: PSLVERR outside a completing access");
  a_rdata_zero_when_idle: assert property (p_rdata_zero_when_idle)
  else tb_fail("APB: PRDATA non-zero with no read completing");
  a_ready_outside_reset: assert property (p_ready_outside_reset)
  else tb_fail("APB: PREADY low outside reset");
  a_outputs_known: assert property (p_outputs_known)
  else tb_fail("unknown value on pslverr_o, irq_o, rf_gain_o or prdata_o");
  a_reset_ready: assert property (p_reset_ready)
  else tb_fail("PREADY or PSLVERR high during reset");
  a_reset_rdata: assert property (p_reset_rdata)
  else tb_fail($sformatf("PRDATA %h during reset", prdata_i));
  a_reset_irq: assert property (p_reset_irq)
  else tb_fail("irq_o high during reset");
  a_reset_gain: assert property (p_reset_gain)
  else tb_fail($sformatf("rf_gain_o %0d during reset", rf_gain_i));

endmodule
