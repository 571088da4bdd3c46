// =============================================================================
// pcn_llr_out_bind.sv : LLR output checker binding
// =============================================================================

// The checker's default types are the design's beat and completion types
bind pcn_llr_out pcn_llr_out_check u_llr_out_check (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .in_valid_i      (in_valid_i),
  .in_i            (in_i),
  .in_ready_o      (in_ready_o),
  .m_axis_tvalid_o (m_axis_tvalid_o),
  .m_axis_tready_i (m_axis_tready_i),
  .m_axis_tdata_o  (m_axis_tdata_o),
  .m_axis_tkeep_o  (m_axis_tkeep_o),
  .m_axis_tlast_o  (m_axis_tlast_o),
  .m_axis_tuser_o  (m_axis_tuser_o),
  .job_done_valid_o(job_done_valid_o),
  .job_done_o      (job_done_o),
  .empty_o         (empty_o),
  .in_count_q      (in_count_q),
  .ram_count_q     (ram_count_q),
  .read_pending_q  (read_pending_q),
  .out_count_q     (out_count_q),
  .out_wr_q        (out_wr_q),
  .out_rd_q        (out_rd_q)
);
