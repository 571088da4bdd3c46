// =============================================================================
// pcn_llr_out_formal.sv : LLR output proof top
// =============================================================================

module pcn_llr_out_formal
  import pcn_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input logic          sleep_i,
  input logic          in_valid_i,
  input pcn_llr_beat_t in_i,
  input logic          m_axis_tready_i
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

  logic                  in_ready;
  logic                  tvalid;
  logic [63:0]           tdata;
  logic [7:0]            tkeep;
  logic                  tlast;
  logic [TuserWidth-1:0] tuser;
  logic                  job_done_valid;
  pcn_job_done_t         job_done;
  logic                  empty;

  pcn_llr_out u_llr_out (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sleep_i         (sleep_i),
    .in_valid_i      (in_valid_i),
    .in_i            (in_i),
    .in_ready_o      (in_ready),
    .m_axis_tvalid_o (tvalid),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (tdata),
    .m_axis_tkeep_o  (tkeep),
    .m_axis_tlast_o  (tlast),
    .m_axis_tuser_o  (tuser),
    .job_done_valid_o(job_done_valid),
    .job_done_o      (job_done),
    .empty_o         (empty)
  );

endmodule
