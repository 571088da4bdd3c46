// =============================================================================
// pcn_rx_top.sv : Pecan-RX four-antenna OFDM inner receiver
// =============================================================================

module pcn_rx_top
  import pcn_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          test_mode_i,

  // RFIC
  input  logic                          rf_valid_i,
  input  logic [NumAnt-1:0][RawWidth-1:0] rf_i_i,
  input  logic [NumAnt-1:0][RawWidth-1:0] rf_q_i,
  output logic [GainWidth-1:0]          rf_gain_o,

  // APB4
  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic [11:0]                   paddr_i,
  input  logic [31:0]                   pwdata_i,
  input  logic [3:0]                    pstrb_i,
  input  logic [2:0]                    pprot_i,
  output logic                          pready_o,
  output logic [31:0]                   prdata_o,
  output logic                          pslverr_o,

  // AXI4-Stream LLRs
  output logic                          m_axis_tvalid_o,
  input  logic                          m_axis_tready_i,
  output logic [63:0]                   m_axis_tdata_o,
  output logic [7:0]                    m_axis_tkeep_o,
  output logic                          m_axis_tlast_o,
  output logic [TuserWidth-1:0]         m_axis_tuser_o,

  output logic                          irq_o
);

  // ===========================================================================
  // Reset and clock gates
  // ===========================================================================
  // Every gate is open while the internal reset is asserted, so that gated
  // units see clock edges in reset and leave it in a known state.
  logic        rst_n;
  pcn_clk_en_t clk_en;
  pcn_ram_sleep_t ram_sleep;
  logic        clk_frontend;
  logic        clk_listen;
  logic        clk_fine;
  logic        clk_receive;
  logic        clk_backend;
  logic        fine_busy;

  pcn_reset_sync u_reset_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_n)
  );

  pcn_clock_gate u_gate_frontend (
    .clk_i        (clk_i),
    .enable_i     (|clk_en.fe_lane | !rst_n),
    .test_enable_i(test_mode_i),
    .clk_o        (clk_frontend)
  );

  pcn_clock_gate u_gate_listen (
    .clk_i        (clk_i),
    .enable_i     (clk_en.listen | !rst_n),
    .test_enable_i(test_mode_i),
    .clk_o        (clk_listen)
  );

  // The engine drains responses of an aborted search while busy
  pcn_clock_gate u_gate_fine (
    .clk_i        (clk_i),
    .enable_i     (clk_en.fine | fine_busy | !rst_n),
    .test_enable_i(test_mode_i),
    .clk_o        (clk_fine)
  );

  pcn_clock_gate u_gate_receive (
    .clk_i        (clk_i),
    .enable_i     (clk_en.receive | !rst_n),
    .test_enable_i(test_mode_i),
    .clk_o        (clk_receive)
  );

  pcn_clock_gate u_gate_backend (
    .clk_i        (clk_i),
    .enable_i     (clk_en.backend | !rst_n),
    .test_enable_i(test_mode_i),
    .clk_o        (clk_backend)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  pcn_raw_vec_t          rf_sample;

  // registers and sequencer
  pcn_cfg_t              cfg;
  pcn_cfg_t              job_cfg;
  logic                  arm;
  logic                  job_push;
  pcn_job_t              job;
  pcn_sync_status_t      sync_status;
  pcn_gain_status_t      gain_status;
  logic                  sync_status_valid;
  pcn_events_t           events;
  pcn_live_status_t      live;

  // front end
  logic                  preroll;
  logic [NumAnt-1:0]     lane_en;
  logic                  dc_track;
  logic                  dc_restart;
  logic                  agc_run;
  logic                  agc_freeze;
  logic                  listen_valid;
  pcn_iq_t               listen_sample;
  logic [TimeWidth-1:0]  listen_index;
  logic [1:0]            listen_ant;
  pcn_iq_t               listen_dc;
  pcn_iq_vec_t           dc;
  logic [NumAnt-1:0][PowerWidth-1:0] lane_power;
  logic                  step_valid;
  logic [TimeWidth-1:0]  step_index;
  logic signed [5:0]     step_db;
  logic                  fault;
  logic                  fault_event;

  // capture buffer
  logic [TimeWidth-1:0]  sample_count;
  logic [TimeWidth-1:0]  written_count;
  logic                  listen_old_valid;
  pcn_raw_t              listen_old;
  logic                  listen_old_missing;
  logic [TimeWidth-1:0]  listen_old_index;
  logic [3:0]            search_req_valid;
  pcn_cap_req_t [3:0]    search_req;
  logic [3:0]            search_req_ready;
  logic [3:0]            search_rsp_valid;
  pcn_cap_pair_rsp_t [3:0] search_rsp;
  logic [3:0]            search_cond_valid;
  pcn_cond_pair_rsp_t [3:0] search_cond_rsp;
  pcn_cond_t             search_cond;
  logic                  reader_req_valid;
  pcn_cap_req_t          reader_req;
  logic                  reader_req_ready;
  logic                  reader_rsp_valid;
  pcn_cap_rsp_t          reader_rsp;
  logic                  reader_cond_valid;
  pcn_cond_rsp_t         reader_cond_rsp;
  pcn_cond_t             reader_cond;

  // listen detector and fine engine
  logic                  detect_valid;
  pcn_detect_t           detect;
  logic                  detect_pending;
  logic                  fine_req_valid;
  pcn_search_req_t       fine_req;
  logic                  fine_req_ready;
  logic                  fine_abort;
  logic                  fine_rsp_valid;
  pcn_search_rsp_t       fine_rsp;

  // receive chain
  logic                  burst_valid;
  pcn_burst_t            burst;
  logic                  burst_ready;
  logic                  next_due_valid;
  logic [TimeWidth-1:0]  next_due;
  logic                  reader_busy;
  logic                  reader_flushing;
  logic                  lost_event;
  logic                  reader_out_valid;
  pcn_tsample_t          reader_out;
  logic                  reader_out_ready;
  logic                  nco_out_valid;
  pcn_tsample_t          nco_out;
  logic                  nco_out_ready;
  logic                  nco_upd_valid;
  pcn_nco_upd_t          nco_upd;
  logic                  fft_out_valid;
  pcn_fbin_t             fft_out;
  logic                  fft_out_ready;
  logic                  fft_sat_event;
  logic                  ifo_valid;
  pcn_ifo_rsp_t          ifo;

  // back end
  logic                  spec_sym_valid;
  pcn_spec_sym_t         spec_sym;
  logic                  spec_sym_ready;
  logic [1:0][10:0]      spec_progress;
  logic                  spec_req_valid;
  pcn_spec_req_t         spec_req;
  logic                  spec_req_ready;
  logic                  spec_rsp_valid;
  pcn_spec_rsp_t         spec_rsp;
  logic                  spec_release;
  logic                  spec_release_slot;
  logic                  pred_valid;
  pcn_pred_upd_t         pred;
  logic                  eq_req_valid;
  pcn_eq_req_t           eq_req;
  logic                  eq_req_ready;
  logic                  eq_data_valid;
  pcn_eq_rsp_t           eq_data;
  logic                  eq_data_ready;
  logic                  pilot_valid;
  pcn_pilot_t            pilot;
  logic                  beat_valid;
  pcn_llr_beat_t         beat;
  logic                  beat_ready;
  logic                  job_done_valid;
  pcn_job_done_t         job_done;
  logic                  output_empty;

  // RFIC inputs
  // The samples are registered once at the boundary, so every unit sees them
  // one cycle after the strobe and the input budget stays outside the block.
  logic         rf_valid;
  pcn_raw_vec_t rf_sample_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rf_valid <= 1'b0;
    end else begin
      rf_valid <= rf_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_valid_i) begin
      rf_sample_q <= rf_sample;
    end
  end

  for (genvar antenna = 0; antenna < NumAnt; antenna++) begin : g_rf
    assign rf_sample[antenna].re = rf_i_i[antenna];
    assign rf_sample[antenna].im = rf_q_i[antenna];
  end

  // ===========================================================================
  // Acquisition side
  // ===========================================================================
  pcn_frontend u_frontend (
    .clk_i          (clk_frontend),
    .rst_ni         (rst_n),
    .test_mode_i    (test_mode_i),
    .cfg_i          (job_cfg),
    .preroll_i      (preroll),
    .lane_en_i      (lane_en),
    .dc_track_i     (dc_track),
    .dc_restart_i   (dc_restart),
    .agc_run_i      (agc_run),
    .agc_freeze_i   (agc_freeze),
    .rf_valid_i     (rf_valid),
    .rf_sample_i    (rf_sample_q),
    .sample_index_i (sample_count),
    .rf_gain_o      (rf_gain_o),
    .listen_valid_o (listen_valid),
    .listen_sample_o(listen_sample),
    .listen_index_o (listen_index),
    .listen_ant_o   (listen_ant),
    .listen_dc_o    (listen_dc),
    .dc_o           (dc),
    .power_o        (lane_power),
    .step_valid_o   (step_valid),
    .step_index_o   (step_index),
    .step_db_o      (step_db),
    .fault_o        (fault),
    .fault_event_o  (fault_event)
  );

  // The sample counter lives here, so this unit is never gated
  pcn_capture u_capture (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .sleep_i             (ram_sleep.capture),
    .write_en_i          (clk_en.capture),
    .rf_valid_i          (rf_valid),
    .rf_sample_i         (rf_sample_q),
    .listen_ant_i        (listen_ant),
    .sample_count_o      (sample_count),
    .written_count_o     (written_count),
    .listen_old_valid_o  (listen_old_valid),
    .listen_old_o        (listen_old),
    .listen_old_missing_o(listen_old_missing),
    .listen_old_index_o  (listen_old_index),
    .search_req_valid_i  (search_req_valid),
    .search_req_i        (search_req),
    .search_req_ready_o  (search_req_ready),
    .search_rsp_valid_o  (search_rsp_valid),
    .search_rsp_o        (search_rsp),
    .reader_req_valid_i  (reader_req_valid),
    .reader_req_i        (reader_req),
    .reader_req_ready_o  (reader_req_ready),
    .reader_rsp_valid_o  (reader_rsp_valid),
    .reader_rsp_o        (reader_rsp)
  );

  for (genvar port = 0; port < 4; port++) begin : g_search_cond
    // A search port answers at most once in eight cycles, so one antenna
    // datapath is shared over eight passes
    pcn_condition #(
      .in_t  (pcn_cap_pair_rsp_t),
      .out_t (pcn_cond_pair_rsp_t),
      .Passes(8)
    ) u_cond_search (
      .clk_i      (clk_fine),
      .rst_ni     (rst_n),
      .cond_i     (search_cond),
      .in_valid_i (search_rsp_valid[port]),
      .in_i       (search_rsp[port]),
      .out_valid_o(search_cond_valid[port]),
      .out_o      (search_cond_rsp[port])
    );
  end

  pcn_condition #(
    .in_t (pcn_cap_rsp_t),
    .out_t(pcn_cond_rsp_t)
  ) u_cond_reader (
    .clk_i      (clk_receive),
    .rst_ni     (rst_n),
    .cond_i     (reader_cond),
    .in_valid_i (reader_rsp_valid),
    .in_i       (reader_rsp),
    .out_valid_o(reader_cond_valid),
    .out_o      (reader_cond_rsp)
  );

  pcn_listen u_listen (
    .clk_i         (clk_listen),
    .rst_ni        (rst_n),
    .sleep_i       (ram_sleep.listen),
    .clear_i       (preroll),
    .enable_i      (agc_run | agc_freeze),
    .cfg_i         (job_cfg),
    .listen_ant_i  (listen_ant),
    .cur_valid_i   (listen_valid),
    .cur_sample_i  (listen_sample),
    .cur_index_i   (listen_index),
    .old_valid_i   (listen_old_valid),
    .old_sample_i  (listen_old),
    .old_missing_i (listen_old_missing),
    .old_index_i   (listen_old_index),
    .old_dc_i      (listen_dc),
    .step_valid_i  (step_valid),
    .step_index_i  (step_index),
    .step_db_i     (step_db),
    .detect_valid_o(detect_valid),
    .detect_o      (detect),
    .pending_o     (detect_pending)
  );

  pcn_fine_sync #(
    .req_t(pcn_search_req_t),
    .rsp_t(pcn_search_rsp_t)
  ) u_fine (
    .clk_i          (clk_fine),
    .rst_ni         (rst_n),
    .req_valid_i    (fine_req_valid),
    .req_i          (fine_req),
    .req_ready_o    (fine_req_ready),
    .abort_i        (fine_abort),
    .rsp_valid_o    (fine_rsp_valid),
    .rsp_o          (fine_rsp),
    .written_count_i(written_count),
    .cap_req_valid_o(search_req_valid),
    .cap_req_o      (search_req),
    .cap_req_ready_i(search_req_ready),
    .cap_rsp_valid_i(search_cond_valid),
    .cap_rsp_i      (search_cond_rsp),
    .busy_o         (fine_busy)
  );

  // ===========================================================================
  // Receive side
  // ===========================================================================
  pcn_reader u_reader (
    .clk_i           (clk_receive),
    .rst_ni          (rst_n),
    .burst_valid_i   (burst_valid),
    .burst_i         (burst),
    .burst_ready_o   (burst_ready),
    .next_due_valid_i(next_due_valid),
    .next_due_i      (next_due),
    .written_count_i (written_count),
    .cap_req_valid_o (reader_req_valid),
    .cap_req_o       (reader_req),
    .cap_req_ready_i (reader_req_ready),
    .cap_rsp_valid_i (reader_cond_valid),
    .cap_rsp_i       (reader_cond_rsp),
    .cond_o          (reader_cond),
    .out_valid_o     (reader_out_valid),
    .out_o           (reader_out),
    .out_ready_i     (reader_out_ready),
    .busy_o          (reader_busy),
    .flushing_o      (reader_flushing),
    .lost_event_o    (lost_event)
  );

  pcn_nco u_nco (
    .clk_i      (clk_receive),
    .rst_ni     (rst_n),
    .in_valid_i (reader_out_valid),
    .in_i       (reader_out),
    .in_ready_o (reader_out_ready),
    .upd_valid_i(nco_upd_valid),
    .upd_i      (nco_upd),
    .out_valid_o(nco_out_valid),
    .out_o      (nco_out),
    .out_ready_i(nco_out_ready)
  );

  pcn_fft u_fft (
    .clk_i      (clk_receive),
    .rst_ni     (rst_n),
    .sleep_i    (ram_sleep.receive),
    .in_valid_i (nco_out_valid),
    .in_i       (nco_out),
    .in_ready_o (nco_out_ready),
    .out_valid_o(fft_out_valid),
    .out_o      (fft_out),
    .out_ready_i(fft_out_ready),
    .sat_event_o(fft_sat_event)
  );

  pcn_specbuf u_specbuf (
    .clk_i         (clk_receive),
    .rst_ni        (rst_n),
    .sleep_i       (ram_sleep.receive),
    .in_valid_i    (fft_out_valid),
    .in_i          (fft_out),
    .in_ready_o    (fft_out_ready),
    .sym_valid_o   (spec_sym_valid),
    .sym_o         (spec_sym),
    .sym_ready_i   (spec_sym_ready),
    .progress_o    (spec_progress),
    .rd_req_valid_i(spec_req_valid),
    .rd_req_i      (spec_req),
    .rd_req_ready_o(spec_req_ready),
    .rd_rsp_valid_o(spec_rsp_valid),
    .rd_rsp_o      (spec_rsp),
    .release_i     (spec_release),
    .release_slot_i(spec_release_slot)
  );

  pcn_ifo u_ifo (
    .clk_i      (clk_receive),
    .rst_ni     (rst_n),
    .sleep_i    (ram_sleep.receive),
    .in_valid_i (fft_out_valid & fft_out_ready),
    .in_i       (fft_out),
    .rsp_valid_o(ifo_valid),
    .rsp_o      (ifo)
  );

  // ===========================================================================
  // Back end
  // ===========================================================================
  pcn_chest u_chest (
    .clk_i         (clk_backend),
    .rst_ni        (rst_n),
    .sleep_i       (ram_sleep.backend),
    .sym_valid_i   (spec_sym_valid),
    .sym_i         (spec_sym),
    .sym_ready_o   (spec_sym_ready),
    .progress_i    (spec_progress),
    .rd_req_valid_o(spec_req_valid),
    .rd_req_o      (spec_req),
    .rd_req_ready_i(spec_req_ready),
    .rd_rsp_valid_i(spec_rsp_valid),
    .rd_rsp_i      (spec_rsp),
    .release_o     (spec_release),
    .release_slot_o(spec_release_slot),
    .ifo_valid_i   (ifo_valid),
    .ifo_i         (ifo),
    .pred_valid_i  (pred_valid),
    .pred_i        (pred),
    .eq_valid_o    (eq_req_valid),
    .eq_o          (eq_req),
    .eq_ready_i    (eq_req_ready)
  );

  pcn_track u_track (
    .clk_i        (clk_backend),
    .rst_ni       (rst_n),
    .pilot_valid_i(pilot_valid),
    .pilot_i      (pilot),
    .nco_valid_o  (nco_upd_valid),
    .nco_o        (nco_upd),
    .pred_valid_o (pred_valid),
    .pred_o       (pred)
  );

  pcn_mrc u_mrc (
    .clk_i        (clk_backend),
    .rst_ni       (rst_n),
    .eq_valid_i   (eq_req_valid),
    .eq_i         (eq_req),
    .eq_ready_o   (eq_req_ready),
    .data_valid_o (eq_data_valid),
    .data_o       (eq_data),
    .data_ready_i (eq_data_ready),
    .pilot_valid_o(pilot_valid),
    .pilot_o      (pilot)
  );

  pcn_demap u_demap (
    .clk_i      (clk_backend),
    .rst_ni     (rst_n),
    .in_valid_i (eq_data_valid),
    .in_i       (eq_data),
    .in_ready_o (eq_data_ready),
    .out_valid_o(beat_valid),
    .out_o      (beat),
    .out_ready_i(beat_ready)
  );

  pcn_llr_out u_llr_out (
    .clk_i           (clk_backend),
    .rst_ni          (rst_n),
    .sleep_i         (ram_sleep.backend),
    .in_valid_i      (beat_valid),
    .in_i            (beat),
    .in_ready_o      (beat_ready),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tkeep_o  (m_axis_tkeep_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .job_done_valid_o(job_done_valid),
    .job_done_o      (job_done),
    .empty_o         (output_empty)
  );

  // ===========================================================================
  // Control
  // ===========================================================================
  pcn_sequencer #(
    .req_t(pcn_search_req_t),
    .rsp_t(pcn_search_rsp_t)
  ) u_sequencer (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .arm_i             (arm),
    .job_push_i        (job_push),
    .job_i             (job),
    .sample_count_i    (sample_count),
    .detect_valid_i    (detect_valid),
    .detect_i          (detect),
    .detect_pending_i  (detect_pending),
    .search_req_valid_o(fine_req_valid),
    .search_req_o      (fine_req),
    .search_req_ready_i(fine_req_ready),
    .search_abort_o    (fine_abort),
    .search_rsp_valid_i(fine_rsp_valid),
    .search_rsp_i      (fine_rsp),
    .preroll_o         (preroll),
    .lane_en_o         (lane_en),
    .dc_track_o        (dc_track),
    .dc_restart_o      (dc_restart),
    .agc_run_o         (agc_run),
    .agc_freeze_o      (agc_freeze),
    .dc_i              (dc),
    .step_valid_i      (step_valid),
    .step_index_i      (step_index),
    .step_db_i         (step_db),
    .lane_power_i      (lane_power),
    .listen_ant_i      (listen_ant),
    .gain_i            (rf_gain_o),
    .fault_event_i     (fault_event),
    .job_cfg_o         (job_cfg),
    .search_cond_o     (search_cond),
    .burst_valid_o     (burst_valid),
    .burst_o           (burst),
    .burst_ready_i     (burst_ready),
    .next_due_valid_o  (next_due_valid),
    .next_due_o        (next_due),
    .reader_busy_i     (reader_busy),
    .reader_flushing_i (reader_flushing),
    .lost_event_i      (lost_event),
    .fft_sat_event_i   (fft_sat_event),
    .ifo_valid_i       (ifo_valid),
    .ifo_i             (ifo),
    .job_done_valid_i  (job_done_valid),
    .job_done_i        (job_done),
    .output_empty_i    (output_empty),
    .status_valid_o    (sync_status_valid),
    .status_o          (sync_status),
    .gain_status_o     (gain_status),
    .events_o          (events),
    .live_o            (live),
    .clk_en_o          (clk_en),
    .ram_sleep_o       (ram_sleep)
  );

  pcn_csr u_csr (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .pready_o      (pready_o),
    .prdata_o      (prdata_o),
    .pslverr_o     (pslverr_o),
    .cfg_o         (cfg),
    .arm_o         (arm),
    .job_push_o    (job_push),
    .job_o         (job),
    .status_valid_i(sync_status_valid),
    .status_i      (sync_status),
    .gain_status_i (gain_status),
    .events_i      (events),
    .live_i        (live),
    .irq_o         (irq_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_strobe_spacing : assert property (@(posedge clk_i) disable iff (!rst_n)
    rf_valid_i |=> !rf_valid_i);

  a_no_tvalid_in_reset : assert property (@(posedge clk_i)
    !rst_n |-> !m_axis_tvalid_o);


  a_fault_known : assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown(fault));

  a_power_known : assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown(lane_power));
`endif

endmodule
