// =============================================================================
// pcn_demap_formal.sv : demapper proof top
// =============================================================================

module pcn_demap_formal
  import pcn_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         in_valid_i,
  input pcn_eq_rsp_t  in_i,
  input logic         out_ready_i
);

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always @* begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  logic          in_ready;
  logic          out_valid;
  pcn_llr_beat_t beat;

  pcn_demap u_demap (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_i       (in_i),
    .in_ready_o (in_ready),
    .out_valid_o(out_valid),
    .out_o      (beat),
    .out_ready_i(out_ready_i)
  );

endmodule
