// =============================================================================
// pcn_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module pcn_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef PCN_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );
`elsif FORMAL
  // The proofs run on one clock. Units behind this gate only act on their
  // own enables, so a free clock keeps their behaviour.
  logic unused;
  assign unused = enable_i ^ test_enable_i;
  assign clk_o  = clk_i;
`else
  // Transparent-low latch so the enable cannot glitch the high phase. It
  // takes its value by a nonblocking assignment, so in simulation it cannot
  // race the registers that act on the edge at which it opens.
  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched <= enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latched;
`endif

endmodule
