// =============================================================================
// pcn_sequencer_bind.sv : job retirement checker binding
// =============================================================================

bind pcn_sequencer pcn_sequencer_check u_sequencer_check (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .arm_i             (arm_i),
  .job_push_i        (job_push_i),
  .job_i             (job_i),
  .sample_count_i    (sample_count_i),
  .detect_valid_i    (detect_valid_i),
  .detect_i          (detect_i),
  .detect_pending_i  (detect_pending_i),
  .search_req_valid_o(search_req_valid_o),
  .search_req_ready_i(search_req_ready_i),
  .search_abort_o    (search_abort_o),
  .search_rsp_valid_i(search_rsp_valid_i),
  .burst_valid_o     (burst_valid_o),
  .burst_ready_i     (burst_ready_i),
  .job_done_valid_i  (job_done_valid_i),
  .events_o          (events_o),
  .state_q           (state_q),
  .job_q             (job_q),
  .shadow_q          (shadow_q),
  .queue_pop         (queue_pop),
  .queue_count       (queue_count),
  .timeout_event     (timeout_event),
  .preroll_bad_event (preroll_bad_event),
  .handover_done     (handover_done),
  .queue_full_event  (queue_full_event),
  .queue_bad_event   (queue_bad_event),
  .in_flight_q       (in_flight_q),
  .request_pending_q (request_pending_q),
  .saved_valid_q     (saved_valid_q),
  .queue_head        (queue_head)
);
