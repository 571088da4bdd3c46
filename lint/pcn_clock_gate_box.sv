// =============================================================================
// pcn_clock_gate_box.sv : port view of the clock gate for elaboration
// =============================================================================

// The clock gate holds the one intended latch of the design, so the
// elaboration check sees only its ports.
module pcn_clock_gate (
  input  logic clk_i,
  input  logic enable_i,
  input  logic test_enable_i,
  output logic clk_o
);
endmodule
