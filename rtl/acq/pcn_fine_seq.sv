// =============================================================================
// pcn_fine_seq.sv : pair addresses of one sample sequence
// =============================================================================

module pcn_fine_seq #(
    parameter  bit Descending = 1'b0,
    localparam int TimeWidth  = pcn_pkg::TimeWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 load_i,
    input  logic [TimeWidth-1:0] first_i,
    input  logic [TimeWidth-1:0] last_i,
    output logic                 has_o,
    output logic [TimeWidth-1:0] pair_o,
    output logic [          1:0] mask_o,
    input  logic                 take_i
);

  logic                 active_q;
  logic [TimeWidth-1:0] pair_q;
  logic [TimeWidth-1:0] end_pair_q;
  logic                 first_odd_q;
  logic                 last_odd_q;
  logic                 at_first_q;
  logic                 at_last;

  assign has_o   = active_q;
  assign pair_o  = pair_q;
  assign at_last = pair_q == end_pair_q;

  // bit 0 marks the even sample of the pair as part of the sequence
  if (Descending) begin : g_descending
    assign mask_o = {!(at_first_q && !first_odd_q), !(at_last && last_odd_q)};
  end else begin : g_ascending
    assign mask_o = {!(at_last && !last_odd_q), !(at_first_q && first_odd_q)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      pair_q      <= '0;
      end_pair_q  <= '0;
      first_odd_q <= 1'b0;
      last_odd_q  <= 1'b0;
      at_first_q  <= 1'b0;
    end else if (clear_i) begin
      active_q <= 1'b0;
    end else if (load_i) begin
      active_q    <= 1'b1;
      pair_q      <= {first_i[TimeWidth-1:1], 1'b0};
      end_pair_q  <= {last_i[TimeWidth-1:1], 1'b0};
      first_odd_q <= first_i[0];
      last_odd_q  <= last_i[0];
      at_first_q  <= 1'b1;
    end else if (take_i) begin
      at_first_q <= 1'b0;
      if (at_last) begin
        active_q <= 1'b0;
      end
      pair_q <= Descending ? pair_q - TimeWidth'(2) : pair_q + TimeWidth'(2);
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  take_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) take_i |-> active_q);

  load_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) load_i |-> !active_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
