// =============================================================================
// pcn_reader_bind.sv : symbol reader checker binding
// =============================================================================

// The checker's default transfer types are the design's
bind pcn_reader pcn_reader_check #(
  .FifoDepth       (FifoDepth)
) u_reader_check (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .burst_valid_i   (burst_valid_i),
  .burst_i         (burst_i),
  .burst_ready_o   (burst_ready_o),
  .written_count_i (written_count_i),
  .next_due_valid_i(next_due_valid_i),
  .next_due_i      (next_due_i),
  .cap_req_valid_o (cap_req_valid_o),
  .cap_req_o       (cap_req_o),
  .cap_req_ready_i (cap_req_ready_i),
  .cap_rsp_valid_i (cap_rsp_valid_i),
  .cap_rsp_i       (cap_rsp_i),
  .out_valid_o     (out_valid_o),
  .out_o           (out_o),
  .out_ready_i     (out_ready_i),
  .lost_event_o    (lost_event_o),
  .req_state_q     (req_state_q),
  .req_window_q    (req_window_q),
  .window_start_q  (window_start_q),
  .window_end_q    (window_end_q),
  .req_position_q  (req_position_q),
  .req_valid_q     (req_valid_q),
  .req_index_q     (req_index_q),
  .reserved_q      (reserved_q),
  .fifo_q          (fifo_q),
  .fifo_read_q     (fifo_read_q),
  .fifo_write_q    (fifo_write_q),
  .fifo_count_q    (fifo_count_q),
  .ctx_nsym        (ctx_q.nsym),
  .out_state_q     (out_state_q),
  .out_window_q    (out_window_q),
  .out_position_q  (out_position_q),
  .out_antenna_q   (out_antenna_q),
  .own_reach_q     (own_reach_q),
  .hold_by_q       (hold_by_q)
);
