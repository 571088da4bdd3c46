// =============================================================================
// pcn_specbuf_bind.sv : spectrum buffer checker binding
// =============================================================================

bind pcn_specbuf pcn_specbuf_check u_specbuf_check (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .sleep_i       (sleep_i),
  .in_valid_i    (in_valid_i),
  .in_i          (in_i),
  .in_ready_o    (in_ready_o),
  .progress_o    (progress_o),
  .release_i     (release_i),
  .release_slot_i(release_slot_i),
  .rd_req_valid_i(rd_req_valid_i),
  .rd_req_i      (rd_req_i),
  .rd_req_ready_o(rd_req_ready_o),
  .bank_enable   (bank_enable),
  .bank_write    (bank_write),
  .bank_addr     (bank_addr),
  .write_q       (write_q),
  .write_addr_q  (write_addr_q),
  .busy_q        (busy_q),
  .next_slot_q   (next_slot_q),
  .storing_q     (storing_q),
  .store_slot_q  (store_slot_q)
);
