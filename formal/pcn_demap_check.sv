// =============================================================================
// pcn_demap_check.sv : demapper beat packing bounds
// =============================================================================

module pcn_demap_check #(
  localparam int Lanes = 8,
  localparam int CountWidth = 4
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  group_valid_q,
  input logic [CountWidth-1:0] group_size_q,
  input logic [CountWidth-1:0] pending_count_q
);

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  // The beat reads pending_q[lane] for every lane below the pending count,
  // so a count above eight would read past the last lane. The equivalence
  // proof of the demapper takes that read as don't care and rests on this
  // bound.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      demap_pending_range : assert (pending_count_q < CountWidth'(Lanes));
      demap_group_range : assert (!group_valid_q || group_size_q <= CountWidth'(Lanes));
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (pending_count_q == CountWidth'(Lanes - 2));
      cover (group_valid_q && group_size_q == CountWidth'(Lanes));
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_demap_pending_range : assert property (pending_count_q < CountWidth'(Lanes))
  else $error("demapper holds %0d pending LLRs", pending_count_q);

  a_demap_group_range : assert property (group_valid_q |-> group_size_q <= CountWidth'(Lanes))
  else $error("demapper group of %0d LLRs", group_size_q);
`endif

endmodule
