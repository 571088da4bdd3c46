// =============================================================================
// pcn_reset_sync.sv : asynchronous assert, synchronous release
// =============================================================================

module pcn_reset_sync #(
    parameter int Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // Scan bypass keeps the reset controllable from the pin
  assign rst_no = test_mode_i ? rst_ni : sync_q[Stages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled as data here, to check that it reaches the output.
  reset_passes_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
