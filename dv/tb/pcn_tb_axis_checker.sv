// =============================================================================
// pcn_tb_axis_checker.sv : AXI4-Stream protocol assertions
// =============================================================================

module pcn_tb_axis_checker
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic                  clk_i,
  input logic                  int_rst_ni,
  input logic                  tvalid_i,
  input logic                  tready_i,
  input logic [63:0]           tdata_i,
  input logic [7:0]            tkeep_i,
  input logic                  tlast_i,
  input logic [TuserWidth-1:0] tuser_i
);

  logic [64+8+1+TuserWidth-1:0] payload;

  assign payload = {tdata_i, tkeep_i, tlast_i, tuser_i};

  property p_valid_holds;
    @(posedge clk_i) disable iff (!int_rst_ni) tvalid_i && !tready_i |=> tvalid_i;
  endproperty

  property p_payload_stable;
    @(posedge clk_i) disable iff (!int_rst_ni) tvalid_i && !tready_i |=> $stable(payload);
  endproperty

  property p_valid_known;
    @(posedge clk_i) int_rst_ni |-> !$isunknown(tvalid_i);
  endproperty

  property p_payload_known;
    @(posedge clk_i) disable iff (!int_rst_ni) tvalid_i |-> !$isunknown(payload);
  endproperty

  property p_quiet_in_reset;
    @(posedge clk_i) !int_rst_ni |-> tvalid_i === 1'b0;
  endproperty

  a_valid_holds: assert property (p_valid_holds)
  else tb_fail("AXIS: TVALID dropped before TREADY");
  a_payload_stable: assert property (p_payload_stable)
  else tb_fail("AXIS: payload changed while stalled");
  a_valid_known: assert property (p_valid_known)
  else tb_fail("AXIS: TVALID unknown outside reset");
  a_payload_known: assert property (p_payload_known)
  else tb_fail("AXIS: payload unknown with TVALID");
  a_quiet_in_reset: assert property (p_quiet_in_reset)
  else tb_fail("AXIS: TVALID high during reset");

endmodule
