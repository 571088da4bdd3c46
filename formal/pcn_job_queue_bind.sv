// =============================================================================
// pcn_job_queue_bind.sv : job queue checker binding
// =============================================================================

// The checker's default job type is the design's
bind pcn_job_queue pcn_job_queue_check #(
  .Depth(Depth)
) u_job_queue_check (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .push_i      (push_i),
  .job_i       (job_i),
  .pop_i       (pop_i),
  .valid_o     (valid_o),
  .head_o      (head_o),
  .count_o     (count_o),
  .next_tag_o  (next_tag_o),
  .full_event_o(full_event_o),
  .bad_event_o (bad_event_o),
  .entries_q   (entries_q),
  .read_ptr_q  (read_ptr_q),
  .write_ptr_q (write_ptr_q),
  .count_q     (count_q)
);
