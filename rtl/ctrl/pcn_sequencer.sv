// =============================================================================
// pcn_sequencer.sv : jobs, acquisition and receive contexts, enables
// =============================================================================

module pcn_sequencer
  import pcn_pkg::*;
#(
  parameter type req_t = pcn_search_req_t,
  parameter type rsp_t = pcn_search_rsp_t
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // registers
  input  pcn_cfg_t              cfg_i,
  input  logic                  arm_i,
  input  logic                  job_push_i,
  input  pcn_job_t              job_i,
  input  logic [TimeWidth-1:0]  sample_count_i,

  // listen detector
  input  logic                  detect_valid_i,
  input  pcn_detect_t           detect_i,
  input  logic                  detect_pending_i,

  // fine engine
  output logic                  search_req_valid_o,
  output req_t                  search_req_o,
  input  logic                  search_req_ready_i,
  output logic                  search_abort_o,
  input  logic                  search_rsp_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Clip counts are for the register file's diagnostics only
  input  rsp_t                  search_rsp_i,
  // verilator lint_on UNUSEDSIGNAL

  // front end
  output logic                  preroll_o,
  output logic [NumAnt-1:0]     lane_en_o,
  output logic                  dc_track_o,
  output logic                  dc_restart_o,
  output logic                  agc_run_o,
  output logic                  agc_freeze_o,
  input  pcn_iq_vec_t           dc_i,
  input  logic                  step_valid_i,
  input  logic [TimeWidth-1:0]  step_index_i,
  input  logic signed [5:0]     step_db_i,
  input  logic [NumAnt-1:0][PowerWidth-1:0] lane_power_i,
  input  logic [1:0]            listen_ant_i,
  input  logic [GainWidth-1:0]  gain_i,
  input  logic                  fault_event_i,
  output pcn_cfg_t              job_cfg_o,
  output pcn_cond_t             search_cond_o,

  // receive side
  output logic                  burst_valid_o,
  output pcn_burst_t            burst_o,
  input  logic                  burst_ready_i,
  output logic                  next_due_valid_o,
  output logic [TimeWidth-1:0]  next_due_o,
  input  logic                  reader_busy_i,
  input  logic                  reader_flushing_i,
  input  logic                  lost_event_i,
  input  logic                  fft_sat_event_i,
  input  logic                  ifo_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // The metric value is not published
  input  pcn_ifo_rsp_t          ifo_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                  job_done_valid_i,
  input  pcn_job_done_t         job_done_i,
  input  logic                  output_empty_i,

  // status
  output logic                  status_valid_o,
  output pcn_sync_status_t      status_o,
  output pcn_gain_status_t      gain_status_o,
  output pcn_events_t           events_o,
  output pcn_live_status_t      live_o,
  output pcn_clk_en_t           clk_en_o,
  output pcn_ram_sleep_t        ram_sleep_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam logic [TimeWidth-1:0] PrerollLead   = TimeWidth'(PrerollSamples);
  localparam logic [TimeWidth-1:0] TrainingSpan  = TimeWidth'(FftSize - 1);
  localparam logic [TimeWidth-1:0] BurstLead     = TimeWidth'(SymSamples + 64 - 1);
  localparam int                   StatusDepth   = 4;
  localparam int                   StatusPtrW    = $clog2(StatusDepth);
  localparam int                   InFlightWidth = SerialWidth + 1;
  localparam logic [6:0]           MaxSearchWin  = 7'(SearchCandidates);
  localparam logic [9:0]           MaxIfoRange   = 10'(FftSize / 2);
  // log2 block power of 22 (2^-3 units) is within 1 dB of a full-scale square
  localparam logic [PowerWidth-1:0] SatPowerLevel = PowerWidth'(176);
  // A detection 1,024 or more samples after the searched peak never aborts
  // the search. It can be the burst's own data symbol 1, whose cyclic prefix
  // peaks 1,280 samples after the training symbol.
  localparam logic [TimeWidth-1:0] AbortReach    = TimeWidth'(1024);
  // A search answers within 3,650 cycles of its request
  localparam logic [TimeWidth-1:0] SearchSpan    = TimeWidth'((3650 + CyclesPerSample - 1) /
                                                              CyclesPerSample);
  // HOLDOFF and BACKOFF both move the training read towards the overwrite of
  // its first samples. A job whose sum is larger is refused, because a flush
  // block ahead of its burst would then cost the training symbol.
  localparam logic [8:0]           MaxReadLead   = 9'd128;

  typedef enum logic [2:0] {
    S_IDLE,
    S_WAIT,
    S_PREROLL,
    S_LISTEN,
    S_SEARCH,
    S_HANDOVER
  } state_e;

  typedef struct packed {
    logic [TagWidth-1:0]               tag;
    logic [SerialWidth-1:0]            serial;
    logic [TimeWidth-1:0]              timing_index;
    logic signed [AngleWidth-1:0]      eps_frac;
    logic signed [FracWidth-1:0]       eps_applied;
    logic                              cp_used;
    logic [15:0]                       metric_peak;
    logic [NumAnt-1:0]                 burst_mask;
    logic [NumAnt-1:0][PowerWidth-1:0] power;
    pcn_gain_status_t                  gain;
  } fine_status_t;

  // ===========================================================================
  // Sample-count comparisons, modulo 2^32
  // ===========================================================================
  function automatic logic reached(logic [TimeWidth-1:0] now, logic [TimeWidth-1:0] mark);
    logic [TimeWidth-1:0] difference;
    difference = now - mark;
    return !difference[TimeWidth-1];
  endfunction

  // ===========================================================================
  // Job queue
  // ===========================================================================
  logic      queue_valid;
  pcn_job_t  queue_head;
  logic [3:0] queue_count;
  logic [TagWidth-1:0] next_tag;
  logic      queue_pop;
  logic      queue_full_event;
  logic      queue_bad_event;

  pcn_job_queue #(
    .job_t(pcn_job_t),
    .Depth(8)
  ) u_job_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (job_push_i),
    .job_i       (job_i),
    .pop_i       (queue_pop),
    .valid_o     (queue_valid),
    .head_o      (queue_head),
    .count_o     (queue_count),
    .next_tag_o  (next_tag),
    .full_event_o(queue_full_event),
    .bad_event_o (queue_bad_event)
  );

  // ===========================================================================
  // Acquisition context
  // ===========================================================================
  state_e               state_q;
  pcn_job_t             job_q;
  pcn_cfg_t             shadow_q;
  logic [TimeWidth-1:0] window_end;
  logic [TimeWidth-1:0] timeout_mark;
  logic [TimeWidth-1:0] preroll_mark;
  logic                 window_over;
  logic                 shadow_ok;

  // search bookkeeping
  logic                 request_pending_q;
  logic [TimeWidth-1:0] search_due_q;
  pcn_detect_t          searching_q;
  logic                 saved_valid_q;
  pcn_detect_t          saved_q;
  logic [NumAnt-1:0]    saturated_lanes;
  logic [NumAnt-1:0]    search_mask;
  logic [NumAnt-1:0]    search_mask_q;
  logic                 detect_in_window;
  logic                 detect_stronger;
  logic [TimeWidth-1:0] detect_distance;
  logic                 detect_late;
  logic                 detect_aborts;
  logic                 detect_beats_saved;

  // burst assembly
  pcn_burst_t           burst_q;
  fine_status_t         fine_status_q;
  logic [NumAnt-1:0]    burst_mask;
  logic                 search_pass;
  logic [TimeWidth-1:0] freeze_until_q;
  logic                 freeze_active_q;
  logic [SerialWidth-1:0] serial_q;

  // events of this block
  logic                 timeout_event;
  logic                 preroll_bad_event;
  logic                 false_alarm_event;
  logic                 all_excluded_event;
  logic                 excluded_event;
  logic                 handover_done;
  logic                 handover_ready;

  // ---------------------------------------------------------------------------
  // DC history and gain log
  // ---------------------------------------------------------------------------
  logic                 search_start;
  logic [TimeWidth-1:0] limit_peak;
  logic [TimeWidth-1:0] air_end;
  logic                 after_burst;
  logic                 after_reject;
  logic [TimeWidth-1:0] reject_end;
  logic                 kept_dropped;
  logic                 rejected;
  logic                 pick_valid;
  logic                 log_ready;
  pcn_cond_t            log_cond;
  pcn_gain_status_t     log_status;
  logic                 overdrive_valid;
  logic [TimeWidth-1:0] overdrive_index;

  assign search_start = (state_q == S_LISTEN) && (search_mask != '0) &&
                        (detect_in_window || saved_valid_q);
  assign limit_peak   = detect_in_window ? detect_i.peak_index : saved_q.peak_index;
  assign air_end      = search_rsp_i.timing_index + TimeWidth'(FftSize) +
                        TimeWidth'(SymSamples) * TimeWidth'(job_q.nsym);

  // A detection that ends without acceptance stops the takes until the air
  // time its T0 implies has passed. A kept detection dropped at the timeout
  // counts as well, because its burst can still be on the air.
  assign kept_dropped = timeout_event && (state_q == S_LISTEN) && saved_valid_q;
  assign rejected     = false_alarm_event || kept_dropped;
  assign reject_end   = ((state_q == S_LISTEN) ? limit_peak : searching_q.peak_index) +
                        TimeWidth'(1) + TimeWidth'(SymSamples) * TimeWidth'(job_q.nsym);

  pcn_dc_history #(
    .cond_t  (pcn_cond_t),
    .status_t(pcn_gain_status_t)
  ) u_dc_history (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .sample_count_i   (sample_count_i),
    .dc_i             (dc_i),
    .step_valid_i     (step_valid_i),
    .step_index_i     (step_index_i),
    .step_db_i        (step_db_i),
    .dc_restart_o     (dc_restart_o),
    .after_burst_o    (after_burst),
    .after_reject_o   (after_reject),
    .preroll_i        (preroll_o),
    .dc_scaled_i      (shadow_q.dc_scaled),
    .iq_corr_i        (shadow_q.iq_corr),
    .limit_peak_i     (limit_peak),
    .latch_i          (search_start),
    .searching_i      (state_q == S_SEARCH),
    .restart_i        (search_abort_o),
    .search_peak_i    (searching_q.peak_index),
    .accept_i         (handover_ready),
    .air_end_i        (air_end),
    .freeze_until_i   (freeze_until_q),
    .reject_i         (rejected),
    .reject_end_i     (reject_end),
    .agc_target_i     (shadow_q.agc_target),
    .cond_o           (log_cond),
    .log_ready_o      (log_ready),
    .pick_valid_o     (pick_valid),
    .status_o         (log_status),
    .overdrive_valid_o(overdrive_valid),
    .overdrive_index_o(overdrive_index)
  );

  assign window_end   = job_q.window_start + TimeWidth'(job_q.window_len);
  assign timeout_mark = window_end + TimeWidth'(shadow_q.holdoff);
  assign preroll_mark = job_q.window_start - PrerollLead;
  assign window_over  = reached(sample_count_i, window_end);

  assign shadow_ok = (cfg_i.ant_mask != '0) &&
                     cfg_i.ant_mask[cfg_i.listen_ant] &&
                     !cfg_i.search_win[0] &&
                     (cfg_i.search_win >= 7'd2) &&
                     (cfg_i.search_win <= MaxSearchWin) &&
                     (cfg_i.ifo_range <= MaxIfoRange) &&
                     ({5'b00000, cfg_i.fine_contrast} < {cfg_i.search_win, 2'b00}) &&
                     (({1'b0, cfg_i.holdoff} + {1'b0, cfg_i.backoff}) <= MaxReadLead);

  assign detect_in_window = detect_valid_i &&
                            reached(detect_i.peak_index, job_q.window_start) &&
                            !reached(detect_i.peak_index, window_end);
  assign detect_stronger    = detect_i.peak_metric > searching_q.peak_metric;
  assign detect_distance    = detect_i.peak_index - searching_q.peak_index;
  assign detect_late        = reached(detect_distance, AbortReach);
  assign detect_aborts      = detect_stronger && !detect_late;
  assign detect_beats_saved = !saved_valid_q || (detect_i.peak_metric > saved_q.peak_metric);

  // A stuck or saturated lane would dominate the metric's denominator and the
  // dead test, so it is left out of the search itself.
  for (genvar lane = 0; lane < NumAnt; lane++) begin : g_saturated
    assign saturated_lanes[lane] = lane_power_i[lane] >= SatPowerLevel;
  end

  assign search_mask = shadow_q.ant_mask & ~saturated_lanes;
  assign burst_mask  = search_mask_q & ~search_rsp_i.dead_mask & ~search_rsp_i.sat_mask &
                       ~{NumAnt{search_rsp_i.mask_cleared}};
  // A burst with no estimate from before its cyclic prefix fails as a false
  // alarm. The flag is registered at the latch, so the response sees it early.
  assign search_pass = search_rsp_i.pass && (burst_mask != '0) && pick_valid;

  assign queue_pop = (state_q == S_IDLE) && arm_i && queue_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= S_IDLE;
      job_q             <= '0;
      shadow_q          <= '0;
      request_pending_q <= 1'b0;
      search_due_q      <= '0;
      searching_q       <= '0;
      search_mask_q     <= '0;
      saved_valid_q     <= 1'b0;
      saved_q           <= '0;
      burst_q           <= '0;
      fine_status_q     <= '0;
      freeze_until_q    <= '0;
      freeze_active_q   <= 1'b0;
    end else begin
      if (freeze_active_q && reached(sample_count_i, freeze_until_q)) begin
        freeze_active_q <= 1'b0;
      end

      unique case (state_q)
        // ---------------------------------------------------------------------
        S_IDLE: begin
          if (queue_pop) begin
            job_q   <= queue_head;
            state_q <= S_WAIT;
          end
        end

        // ---------------------------------------------------------------------
        S_WAIT: begin
          if (window_over) begin
            state_q <= S_IDLE;
          end else if (reached(sample_count_i, preroll_mark)) begin
            shadow_q <= cfg_i;
            state_q  <= shadow_ok ? S_PREROLL : S_IDLE;
          end
        end

        // ---------------------------------------------------------------------
        S_PREROLL: begin
          saved_valid_q <= 1'b0;
          if (reached(sample_count_i, job_q.window_start)) begin
            state_q <= S_LISTEN;
          end
        end

        // ---------------------------------------------------------------------
        S_LISTEN: begin
          if (detect_in_window && (search_mask == '0)) begin
            state_q <= S_LISTEN;
          end else if (detect_in_window) begin
            searching_q          <= detect_i;
            search_mask_q        <= search_mask;
            request_pending_q    <= 1'b1;
            state_q              <= S_SEARCH;
          end else if (saved_valid_q && (search_mask != '0)) begin
            searching_q          <= saved_q;
            search_mask_q        <= search_mask;
            saved_valid_q        <= 1'b0;
            request_pending_q    <= 1'b1;
            state_q              <= S_SEARCH;
          end else if (reached(sample_count_i, timeout_mark) && !detect_pending_i) begin
            state_q <= S_IDLE;
          end
        end

        // ---------------------------------------------------------------------
        S_SEARCH: begin
          if (search_req_valid_o && search_req_ready_i) begin
            request_pending_q <= 1'b0;
            search_due_q      <= sample_count_i + SearchSpan;
          end

          if (search_rsp_valid_i && !request_pending_q) begin
            if (detect_in_window && detect_beats_saved) begin
              saved_q       <= detect_i;
              saved_valid_q <= 1'b1;
            end
            if (search_pass) begin
              burst_q.ctx.tag           <= job_q.tag;
              burst_q.ctx.serial        <= serial_q;
              burst_q.ctx.mcs           <= job_q.mcs;
              burst_q.ctx.nsym          <= job_q.nsym;
              burst_q.ctx.ant_mask      <= burst_mask;
              burst_q.ctx.eps_applied   <= search_rsp_i.eps_applied;
              burst_q.ctx.fft_exp       <= search_rsp_i.fft_exp;
              burst_q.ctx.backoff       <= shadow_q.backoff;
              burst_q.ctx.ifo_range     <= shadow_q.ifo_range;
              burst_q.ctx.ifo_charge    <= shadow_q.ifo_charge;
              burst_q.ctx.loop_kp_shift <= shadow_q.loop_kp_shift;
              burst_q.ctx.loop_ki_shift <= shadow_q.loop_ki_shift;
              burst_q.ctx.llr_scale     <= shadow_q.llr_scale;
              burst_q.ctx.run_leak      <= shadow_q.run_leak;
              burst_q.ctx.pred_weight   <= shadow_q.pred_weight;
              burst_q.timing_index      <= search_rsp_i.timing_index;
              fine_status_q.tag          <= job_q.tag;
              fine_status_q.serial       <= serial_q;
              fine_status_q.timing_index <= search_rsp_i.timing_index;
              fine_status_q.eps_frac     <= search_rsp_i.eps_frac;
              fine_status_q.eps_applied  <= search_rsp_i.eps_applied;
              fine_status_q.cp_used      <= search_rsp_i.cp_used;
              fine_status_q.metric_peak  <= search_rsp_i.metric_peak;
              fine_status_q.burst_mask   <= burst_mask;
              fine_status_q.power        <= search_rsp_i.power;
              fine_status_q.gain         <= log_status;
              // Hold the AGC until the last sample of the burst has arrived
              freeze_until_q  <= search_rsp_i.timing_index +
                                 TimeWidth'(SymSamples) * (TimeWidth'(job_q.nsym) + 1'b1);
              freeze_active_q <= 1'b1;
              state_q         <= S_HANDOVER;
            end else begin
              state_q <= S_LISTEN;
            end
          end else if (detect_in_window && !request_pending_q) begin
            if (detect_aborts) begin
              searching_q       <= detect_i;
              request_pending_q <= 1'b1;
            end else if (detect_beats_saved) begin
              saved_q       <= detect_i;
              saved_valid_q <= 1'b1;
            end
          end
        end

        // ---------------------------------------------------------------------
        S_HANDOVER: begin
          if (burst_ready_i) begin
            saved_valid_q <= 1'b0;
            state_q       <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign timeout_event     = ((state_q == S_WAIT) && window_over) ||
                             ((state_q == S_LISTEN) && !detect_in_window &&
                              !(saved_valid_q && (search_mask != '0)) &&
                              reached(sample_count_i, timeout_mark) && !detect_pending_i);
  assign preroll_bad_event = (state_q == S_WAIT) && !window_over &&
                             reached(sample_count_i, preroll_mark) && !shadow_ok;
  assign false_alarm_event = ((state_q == S_SEARCH) && search_rsp_valid_i && !request_pending_q &&
                              !search_pass) ||
                             ((state_q == S_LISTEN) && detect_in_window && (search_mask == '0));
  assign all_excluded_event = ((state_q == S_SEARCH) && search_rsp_valid_i && !request_pending_q &&
                               pick_valid &&
                               search_rsp_i.pass && (burst_mask == '0)) ||
                              ((state_q == S_LISTEN) && detect_in_window && (search_mask == '0));
  assign excluded_event    = (state_q == S_SEARCH) && search_rsp_valid_i && !request_pending_q &&
                             search_pass && (burst_mask != shadow_q.ant_mask);
  assign handover_done     = (state_q == S_HANDOVER) && burst_ready_i;
  assign handover_ready    = (state_q == S_SEARCH) && search_rsp_valid_i && !request_pending_q &&
                             search_pass;

  // Abort the running search when a stronger peak arrives
  assign search_abort_o = (state_q == S_SEARCH) && !request_pending_q && !search_rsp_valid_i &&
                          detect_in_window && detect_aborts;

  // The request waits for the DC of every gain period of the burst
  assign search_req_valid_o          = (state_q == S_SEARCH) && request_pending_q && log_ready;
  assign search_req_o.centre         = searching_q.peak_index - TrainingSpan;
  assign search_req_o.search_win     = shadow_q.search_win;
  assign search_req_o.ant_mask       = search_mask_q;
  assign search_req_o.fine_thresh    = shadow_q.fine_thresh;
  assign search_req_o.dead_shift     = shadow_q.dead_shift;
  assign search_req_o.sat_clip_limit = shadow_q.sat_clip_limit;
  assign search_req_o.contrast       = shadow_q.fine_contrast;
  assign search_req_o.step_valid     = log_cond.step_valid;
  assign search_req_o.step_index     = log_cond.step_index;
  assign search_req_o.overdrive_valid = overdrive_valid;
  assign search_req_o.overdrive_index = overdrive_index;
  assign search_req_o.gamma_re       = searching_q.gamma_re;
  assign search_req_o.gamma_im       = searching_q.gamma_im;
  assign search_req_o.cp_clip        = searching_q.cp_clip;
  assign search_req_o.listen_ant     = listen_ant_i;
  assign search_req_o.cp_weight      = shadow_q.cp_weight;
  assign search_req_o.cp_limit       = shadow_q.cp_limit;
  assign search_req_o.backoff        = shadow_q.backoff;
  assign search_req_o.job_ant_mask   = shadow_q.ant_mask;

  assign burst_valid_o = (state_q == S_HANDOVER);

  always_comb begin
    burst_o      = burst_q;
    burst_o.cond = log_cond;
  end

  // Sample by which the next burst can be handed over, for the reader's
  // choice between a flush block and waiting for that burst. It is
  // registered, because the reader subtracts it in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_due_valid_o <= 1'b0;
      next_due_o       <= '0;
    end else begin
      next_due_valid_o <= (state_q == S_SEARCH) || (state_q == S_HANDOVER);
      if (state_q == S_HANDOVER) begin
        next_due_o <= sample_count_i;
      end else if (request_pending_q) begin
        next_due_o <= sample_count_i + SearchSpan;
      end else begin
        next_due_o <= search_due_q;
      end
    end
  end

  // ===========================================================================
  // Front-end control
  // ===========================================================================
  logic acq_active;

  assign acq_active   = (state_q == S_PREROLL) || (state_q == S_LISTEN) ||
                        (state_q == S_SEARCH) || (state_q == S_HANDOVER);
  assign preroll_o    = (state_q == S_WAIT) && !window_over &&
                        reached(sample_count_i, preroll_mark) && shadow_ok;
  // The window after a rejection runs the DC estimators alone. A block
  // measured in it could outlast it and clock the idle lanes in LISTEN.
  assign dc_track_o   = (state_q == S_PREROLL) || after_burst || after_reject;
  assign lane_en_o    = ((state_q == S_PREROLL) || after_burst) ? {NumAnt{1'b1}} : '0;
  assign agc_run_o    = (state_q == S_PREROLL) || (state_q == S_LISTEN);
  assign agc_freeze_o = ((state_q == S_LISTEN) && detect_pending_i) || (state_q == S_SEARCH) ||
                        (state_q == S_HANDOVER) || freeze_active_q;
  assign job_cfg_o    = acq_active ? shadow_q : cfg_i;

  assign search_cond_o = log_cond;


  // ===========================================================================
  // Bursts in flight and receive context
  // ===========================================================================
  logic [InFlightWidth-1:0] in_flight_q;
  logic [TagWidth-1:0]      rx_tag_q;
  logic [TagWidth-1:0]      done_tag_q;
  logic                     done_lost_q;
  logic                     rx_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      serial_q    <= '0;
      rx_tag_q    <= '0;
      done_tag_q  <= '0;
      done_lost_q <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + InFlightWidth'(handover_done) -
                     InFlightWidth'(job_done_valid_i);
      if (handover_done) begin
        serial_q <= serial_q + 1'b1;
        rx_tag_q <= burst_q.ctx.tag;
      end
      if (job_done_valid_i) begin
        done_tag_q  <= job_done_i.tag;
        done_lost_q <= job_done_i.lost;
      end
    end
  end

  // The reader can still wait or owe a flush block after the last LLR has left
  assign rx_active = (in_flight_q != '0) || burst_valid_o || !output_empty_i ||
                     reader_flushing_i;

  // ===========================================================================
  // Status publication
  // ===========================================================================
  // Fine results wait here for the integer offset of the same burst.
  fine_status_t          status_fifo_q [StatusDepth];
  logic [StatusPtrW-1:0] status_read_q;
  logic [StatusPtrW-1:0] status_write_q;
  logic [StatusPtrW:0]   status_count_q;
  fine_status_t          status_head;
  logic                  status_pop;

  assign status_head = status_fifo_q[status_read_q];
  assign status_pop  = ifo_valid_i && (status_count_q != '0);

  always_ff @(posedge clk_i) begin
    if (handover_done) begin
      status_fifo_q[status_write_q] <= fine_status_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_read_q  <= '0;
      status_write_q <= '0;
      status_count_q <= '0;
    end else begin
      if (handover_done) begin
        status_write_q <= status_write_q + 1'b1;
      end
      if (status_pop) begin
        status_read_q <= status_read_q + 1'b1;
      end
      status_count_q <= status_count_q + (StatusPtrW + 1)'(handover_done) -
                        (StatusPtrW + 1)'(status_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_o <= 1'b0;
      status_o       <= '0;
      gain_status_o  <= '0;
    end else begin
      status_valid_o <= status_pop;
      if (status_pop) begin
        gain_status_o          <= status_head.gain;
        status_o.tag           <= status_head.tag;
        status_o.timing_index  <= status_head.timing_index;
        status_o.eps_frac      <= status_head.eps_frac;
        status_o.eps_applied   <= status_head.eps_applied;
        status_o.cp_used       <= status_head.cp_used;
        status_o.eps_int       <= ifo_i.eps_int;
        status_o.eps_int_valid <= ifo_i.valid;
        status_o.start_sc      <= start_subcarrier(ifo_i.eps_int);
        status_o.metric_peak   <= status_head.metric_peak;
        status_o.burst_mask    <= status_head.burst_mask;
        status_o.power         <= status_head.power;
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o.sync_done        <= status_pop;
      events_o.job_done         <= job_done_valid_i;
      events_o.job_timeout      <= timeout_event;
      events_o.listen_ant_fault <= fault_event_i;
      events_o.queue_full       <= queue_full_event;
      events_o.bad_job          <= queue_bad_event || preroll_bad_event;
      events_o.overrun          <= lost_event_i;
      events_o.all_excluded     <= all_excluded_event;
      events_o.fft_sat          <= fft_sat_event_i;
      events_o.false_alarm      <= false_alarm_event;
      events_o.lost_symbol      <= lost_event_i;
      events_o.burst_excluded   <= excluded_event;
    end
  end

  // ===========================================================================
  // Live status
  // ===========================================================================
  pcn_acq_state_e acq_state;
  pcn_rx_state_e  rx_state;

  always_comb begin
    unique case (state_q)
      S_PREROLL:  acq_state = ACQ_PREROLL;
      S_LISTEN:   acq_state = ACQ_LISTEN;
      S_SEARCH:   acq_state = ACQ_SEARCH;
      S_HANDOVER: acq_state = ACQ_HANDOVER;
      default:    acq_state = ACQ_IDLE;
    endcase
  end

  assign rx_state = reader_flushing_i ? RX_FLUSH : (reader_busy_i ? RX_RECEIVE : RX_IDLE);

  assign live_o.queue_count  = queue_count;
  assign live_o.acq_state    = acq_state;
  assign live_o.rx_state     = rx_state;
  assign live_o.acq_tag      = (state_q == S_IDLE) ? next_tag : job_q.tag;
  assign live_o.rx_tag       = rx_tag_q;
  assign live_o.listen_ant   = listen_ant_i;
  assign live_o.gain         = gain_i;
  assign live_o.sample_count = sample_count_i;
  assign live_o.step_index   = step_index_i;
  assign live_o.step_db      = step_db_i;
  assign live_o.dc           = dc_i;
  assign live_o.done_tag     = done_tag_q;
  assign live_o.done_lost    = done_lost_q;
  assign live_o.next_tag     = next_tag;

  // ===========================================================================
  // Clock enables and SRAM sleep
  // ===========================================================================
  // The fine engine's clock runs one cycle past SEARCH so that an abort lands.
  logic fine_clock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_clock_q <= 1'b0;
    end else begin
      fine_clock_q <= (state_q == S_SEARCH);
    end
  end

  // The PREROLL pulse is issued from the waiting state, so it opens the gates.
  // The restart at the end of a rejection can fall outside every job.
  assign clk_en_o.fe_lane = (acq_active || freeze_active_q || preroll_o || after_burst ||
                             after_reject || dc_restart_o) ? {NumAnt{1'b1}} : '0;
  assign clk_en_o.capture = acq_active || rx_active;
  assign clk_en_o.listen  = acq_active || preroll_o;
  assign clk_en_o.fine    = (state_q == S_SEARCH) || fine_clock_q;
  assign clk_en_o.receive = rx_active;
  assign clk_en_o.backend = rx_active;

  // The capture buffer writes the last pair of samples up to eight cycles
  // after its writes are disabled, so its sleep waits one frame longer.
  localparam int SleepDelay = 16;
  logic [$clog2(SleepDelay+1)-1:0] capture_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_idle_q <= '0;
    end else if (acq_active || rx_active) begin
      capture_idle_q <= '0;
    end else if (capture_idle_q != ($clog2(SleepDelay+1))'(SleepDelay)) begin
      capture_idle_q <= capture_idle_q + 1'b1;
    end
  end

  assign ram_sleep_o.capture = (capture_idle_q == ($clog2(SleepDelay+1))'(SleepDelay));
  assign ram_sleep_o.listen  = !acq_active;
  assign ram_sleep_o.receive = !rx_active;
  assign ram_sleep_o.backend = !rx_active;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_burst_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o && !burst_ready_i |=> burst_valid_o && $stable(burst_o));

  a_search_req_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_req_valid_o && !search_req_ready_i |=> search_req_valid_o && $stable(search_req_o));

  a_status_fifo_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    handover_done |-> status_count_q < (StatusPtrW + 1)'(StatusDepth));

  a_ifo_matches_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_pop |-> (ifo_i.tag == status_head.tag) && (ifo_i.serial == status_head.serial));

  a_ifo_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifo_valid_i |-> status_count_q != '0);

  a_in_flight_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(job_done_valid_i && in_flight_q == '0));

  // Serials of the bursts in flight are all different
  a_serial_no_alias : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight_q < InFlightWidth'(2 ** SerialWidth));

  a_burst_serial : assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> burst_o.ctx.serial == serial_q);

  a_read_lead_limit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    acq_active |-> ({1'b0, shadow_q.holdoff} + {1'b0, shadow_q.backoff}) <= MaxReadLead);

  // No gain step may restart the estimators inside the window after a burst
  a_dc_window_frozen : assert property (@(posedge clk_i) disable iff (!rst_ni)
    after_burst |-> agc_freeze_o);

  // The gain log of a burst holds no step before T0 - 1343
  logic [TimeWidth-1:0] burst_step_age;

  assign burst_step_age = burst_o.cond.step_index + BurstLead - searching_q.peak_index;

  a_gain_log_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o && burst_o.cond.step_valid |-> !burst_step_age[TimeWidth-1]);

  // The DC of every gain period is formed before the search answers
  a_log_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == S_SEARCH) && search_rsp_valid_i |-> log_ready);

  // A detection 1,024 or more samples after the searched peak is kept
  logic [TimeWidth-1:0] abort_mark;

  assign abort_mark = searching_q.peak_index + AbortReach;

  a_late_detection_no_abort : assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_abort_o |-> !reached(detect_i.peak_index, abort_mark));

  a_late_detection_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == S_SEARCH) && !request_pending_q && !search_rsp_valid_i && detect_in_window &&
    reached(detect_i.peak_index, abort_mark) && detect_beats_saved |=>
    saved_valid_q && saved_q == $past(detect_i) && !request_pending_q);

  a_aborted_replaced : assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_abort_o |=> searching_q == $past(detect_i) && request_pending_q &&
                       $stable(saved_q) && $stable(saved_valid_q));

  a_fine_clock_on : assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_req_valid_o || search_abort_o |-> clk_en_o.fine);

  // The reader's wait and flush block run to their end
  a_receive_clock_flush : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reader_flushing_i |-> clk_en_o.receive && clk_en_o.capture && !ram_sleep_o.receive);
`endif

endmodule
