// =============================================================================
// pcn_capture_bind.sv : capture buffer checker binding
// =============================================================================

bind pcn_capture pcn_capture_check u_capture_check (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .sleep_i           (sleep_i),
  .write_en_i        (write_en_i),
  .rf_valid_i        (rf_valid_i),
  .written_count_o   (written_count_o),
  .search_req_valid_i(search_req_valid_i),
  .search_req_i      (search_req_i),
  .search_req_ready_o(search_req_ready_o),
  .search_rsp_valid_o(search_rsp_valid_o),
  .search_rsp_o      (search_rsp_o),
  .reader_rsp_valid_o(reader_rsp_valid_o),
  .reader_rsp_o      (reader_rsp_o),
  .write_now         (write_now),
  .write_index_q     (write_index_q),
  .ram_addr          (ram_addr),
  .read_index        (read_index),
  .owner             (owner),
  .run_samples_q     (run_samples_q),
  .run_break_q       (run_break_q),
  .sample_count_q    (sample_count_q),
  .phase_q           (phase_q),
  .even_held_q       (even_held_q),
  .write_pending_q   (write_pending_q)
);
