// =============================================================================
// pcn_sequencer_formal.sv : job retirement proof top
// =============================================================================

module pcn_sequencer_formal
  import pcn_pkg::*;
(
  input logic                              clk_i,
  input logic                              rst_ni,
  input pcn_cfg_t                          cfg_i,
  input logic                              arm_i,
  input logic                              job_push_i,
  input pcn_job_t                          job_i,
  input logic [TimeWidth-1:0]              sample_count_i,
  input logic                              detect_valid_i,
  input pcn_detect_t                       detect_i,
  input logic                              detect_pending_i,
  input logic                              search_req_ready_i,
  input logic                              search_rsp_valid_i,
  input pcn_search_rsp_t                   search_rsp_i,
  input pcn_iq_vec_t                       dc_i,
  input logic                              step_valid_i,
  input logic [TimeWidth-1:0]              step_index_i,
  input logic signed [5:0]                 step_db_i,
  input logic [NumAnt-1:0][PowerWidth-1:0] lane_power_i,
  input logic [1:0]                        listen_ant_i,
  input logic [GainWidth-1:0]              gain_i,
  input logic                              fault_event_i,
  input logic                              burst_ready_i,
  input logic                              reader_busy_i,
  input logic                              reader_flushing_i,
  input logic                              lost_event_i,
  input logic                              fft_sat_event_i,
  input logic                              ifo_valid_i,
  input pcn_ifo_rsp_t                      ifo_i,
  input logic                              job_done_valid_i,
  input pcn_job_done_t                     job_done_i,
  input logic                              output_empty_i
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

  logic                 search_req_valid;
  pcn_search_req_t      search_req;
  logic                 search_abort;
  logic                 preroll;
  logic [NumAnt-1:0]    lane_en;
  logic                 dc_track;
  logic                 dc_restart;
  logic                 agc_run;
  logic                 agc_freeze;
  pcn_cfg_t             job_cfg;
  pcn_cond_t            search_cond;
  logic                 burst_valid;
  pcn_burst_t           burst;
  logic                 next_due_valid;
  logic [TimeWidth-1:0] next_due;
  logic                 status_valid;
  pcn_sync_status_t     status;
  pcn_gain_status_t     gain_status;
  pcn_events_t          events;
  pcn_live_status_t     live;
  pcn_clk_en_t          clk_en;
  pcn_ram_sleep_t       ram_sleep;

  pcn_sequencer u_sequencer (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .arm_i             (arm_i),
    .job_push_i        (job_push_i),
    .job_i             (job_i),
    .sample_count_i    (sample_count_i),
    .detect_valid_i    (detect_valid_i),
    .detect_i          (detect_i),
    .detect_pending_i  (detect_pending_i),
    .search_req_valid_o(search_req_valid),
    .search_req_o      (search_req),
    .search_req_ready_i(search_req_ready_i),
    .search_abort_o    (search_abort),
    .search_rsp_valid_i(search_rsp_valid_i),
    .search_rsp_i      (search_rsp_i),
    .preroll_o         (preroll),
    .lane_en_o         (lane_en),
    .dc_track_o        (dc_track),
    .dc_restart_o      (dc_restart),
    .agc_run_o         (agc_run),
    .agc_freeze_o      (agc_freeze),
    .dc_i              (dc_i),
    .step_valid_i      (step_valid_i),
    .step_index_i      (step_index_i),
    .step_db_i         (step_db_i),
    .lane_power_i      (lane_power_i),
    .listen_ant_i      (listen_ant_i),
    .gain_i            (gain_i),
    .fault_event_i     (fault_event_i),
    .job_cfg_o         (job_cfg),
    .search_cond_o     (search_cond),
    .burst_valid_o     (burst_valid),
    .burst_o           (burst),
    .burst_ready_i     (burst_ready_i),
    .next_due_valid_o  (next_due_valid),
    .next_due_o        (next_due),
    .reader_busy_i     (reader_busy_i),
    .reader_flushing_i (reader_flushing_i),
    .lost_event_i      (lost_event_i),
    .fft_sat_event_i   (fft_sat_event_i),
    .ifo_valid_i       (ifo_valid_i),
    .ifo_i             (ifo_i),
    .job_done_valid_i  (job_done_valid_i),
    .job_done_i        (job_done_i),
    .output_empty_i    (output_empty_i),
    .status_valid_o    (status_valid),
    .status_o          (status),
    .gain_status_o     (gain_status),
    .events_o          (events),
    .live_o            (live),
    .clk_en_o          (clk_en),
    .ram_sleep_o       (ram_sleep)
  );

endmodule
