// =============================================================================
// pcn_specbuf_formal.sv : spectrum buffer proof top
// =============================================================================

module pcn_specbuf_formal
  import pcn_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input logic          sleep_i,
  input logic          in_valid_i,
  input pcn_fbin_t     in_i,
  input logic          sym_ready_i,
  input logic          rd_req_valid_i,
  input pcn_spec_req_t rd_req_i,
  input logic          release_i,
  input logic          release_slot_i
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

  logic                         in_ready;
  logic                         sym_valid;
  pcn_spec_sym_t                sym;
  logic [1:0][BinWidth:0]       progress;
  logic                         rd_req_ready;
  logic                         rd_rsp_valid;
  pcn_spec_rsp_t                rd_rsp;

  pcn_specbuf u_specbuf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sleep_i       (sleep_i),
    .in_valid_i    (in_valid_i),
    .in_i          (in_i),
    .in_ready_o    (in_ready),
    .sym_valid_o   (sym_valid),
    .sym_o         (sym),
    .sym_ready_i   (sym_ready_i),
    .progress_o    (progress),
    .rd_req_valid_i(rd_req_valid_i),
    .rd_req_i      (rd_req_i),
    .rd_req_ready_o(rd_req_ready),
    .rd_rsp_valid_o(rd_rsp_valid),
    .rd_rsp_o      (rd_rsp),
    .release_i     (release_i),
    .release_slot_i(release_slot_i)
  );

endmodule
