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
  pcn_iq_vec_t          dc_latched_q;
  logic                 step_valid_latched_q;
  logic [TimeWidth-1:0] step_index_latched_q;
  logic signed [5:0]    step_db_latched_q;
  logic                 step_check_q;
  logic [TimeWidth-1:0] step_reach_q;
  logic [TimeWidth-1:0] step_age;
  logic                 step_valid_search;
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
  // DC history
  // ---------------------------------------------------------------------------
  // The listen lane's estimator keeps running into a burst, so at detection it
  // already holds part of the training symbol. Estimates are kept with the
  // sample count at which they were taken, one every 704 samples. A regime
  // starts when the estimators first run after reset, at every gain step and
  // when an accepted burst has left the air, and the estimate at the end of
  // its settling window is kept too. Entries from before the latest regime
  // are stale. A burst takes the newest valid periodic estimate taken before
  // its cyclic prefix began, else the regime estimate if that was taken
  // before the training symbol proper, else the estimate of the burst before
  // if no gain step came since, else the live one. A regime estimate that
  // reaches into the cyclic prefix is not taken when the regime began at a
  // burst end. Every estimate after a step inside a burst holds samples of
  // the burst, so an estimate from before the step, scaled by the step when
  // the RFIC's DC scales with its gain, ranks ahead of such a regime
  // estimate.
  localparam int SnapPeriod   = 704;
  localparam int SnapWidth    = $clog2(SnapPeriod);
  localparam int SnapDepth    = 3;
  localparam int RegimeSettle = 256 + 16;
  localparam logic [TimeWidth-1:0] BurstLead = TimeWidth'(SymSamples + 64 - 1);
  localparam logic [TimeWidth-1:0] PreStepLead = TimeWidth'(64 - 1);

  // scaling of the pre-step estimate
  localparam int StepDbWidth   = 6;
  localparam int ScaleWidth    = 20;
  localparam int ScaleHalf     = ScaleWidth / 2;
  localparam int ScaleFrac     = 14;
  localparam int ScaleSumWidth = SampleWidth + ScaleWidth + 2;
  localparam int Components    = 2 * NumAnt;
  localparam int PreDepth      = SnapDepth + 1;
  localparam int PreComponents = PreDepth * Components;
  localparam int AntWidth      = $clog2(NumAnt);
  localparam int EntryWidth    = $clog2(PreDepth);
  localparam int ComponentWidth = $clog2(PreComponents);
  localparam int ScaleSettle   = Components + 3;
  localparam int PreSettle     = PreComponents + 3;
  localparam int SettleWidth   = $clog2(PreSettle + 1);
  localparam logic signed [StepDbWidth-1:0] StepDbMax = StepDbWidth'(31);
  localparam logic signed [StepDbWidth-1:0] StepDbMin = StepDbWidth'(-32);
  localparam logic signed [SampleWidth-1:0] SampleMax = SampleWidth'(32767);
  localparam logic signed [SampleWidth-1:0] SampleMin = SampleWidth'(-32768);

  typedef struct packed {
    logic                 valid;
    logic [TimeWidth-1:0] time_index;
    pcn_iq_vec_t          dc;
  } dc_entry_t;

  logic [SnapWidth-1:0]   snap_count_q;
  logic                   sample_seen_q;
  logic [TimeWidth-1:0]   last_count_q;
  dc_entry_t              snap_q [SnapDepth];
  dc_entry_t              regime_entry_q;
  logic                   regime_armed_q;
  logic                   regime_after_air_q;
  logic                   dc_started_q;
  logic [TimeWidth-1:0]   regime_time_q;
  logic [TimeWidth-1:0]   step_seen_q;
  logic [TimeWidth-1:0]   regime_settled;
  pcn_iq_vec_t            dc_for_burst;
  logic [TimeWidth-1:0]   dc_limit;

  // estimates from before a gain step and the steps since
  dc_entry_t                     pre_entry_q  [PreDepth];
  pcn_iq_vec_t                   pre_scaled_q [PreDepth];
  logic signed [StepDbWidth-1:0] pre_db_q;
  logic [SettleWidth-1:0]        pre_settle_q;
  dc_entry_t                     pre_candidate[PreDepth];
  logic                          pre_found;
  logic                          pre_chosen;
  pcn_iq_vec_t                   pre_for_burst;
  logic                          step_new;
  logic [TimeWidth-1:0]          pre_limit;
  logic [TimeWidth-1:0]          pre_earliest;
  logic [TimeWidth-1:0]          pre_step_q;
  logic                          pre_kept;
  logic                          pre_hold;
  logic signed [StepDbWidth:0]   pre_db_sum;
  logic signed [StepDbWidth-1:0] pre_db_next;

  // air time of the latest accepted burst
  logic                   air_pending_q;
  logic [TimeWidth-1:0]   air_end_q;
  logic                   air_over;
  logic                   after_burst_q;
  logic                   carry_valid_q;
  pcn_iq_vec_t            carry_dc_q;

  assign regime_settled = regime_time_q + TimeWidth'(RegimeSettle);
  assign dc_limit       = (detect_in_window ? detect_i.peak_index : saved_q.peak_index) - BurstLead;
  assign step_new       = step_valid_i && (step_index_i != step_seen_q);

  // Entries of the settled regime that a step ends, the regime estimate last
  // because it is the oldest. An entry later than 63 samples before the step
  // is later than the limit of every burst whose cyclic prefix or training
  // symbol holds the step, so it is left out.
  assign pre_limit    = step_index_i - PreStepLead;
  assign pre_earliest = step_index_i - BurstLead + 1'b1;

  // A burst whose cyclic prefix or training symbol holds both this step and
  // the one before needs the entries kept from before that one. They stay
  // while the regime between the steps settled later than the earliest limit
  // of a burst holding this step, and only while the step at which they were
  // kept is no earlier than that limit. Entries kept before a ramp of several
  // steps serve no burst holding this step and would otherwise displace the
  // settled estimates of the ramp's last gain.
  always_comb begin
    pre_kept = 1'b0;
    for (int entry = 0; entry < PreDepth; entry++) begin
      pre_kept = pre_kept || pre_entry_q[entry].valid;
    end
  end

  assign pre_hold = pre_kept && reached(pre_step_q, pre_earliest) &&
                    (!regime_entry_q.valid || !reached(pre_earliest, regime_entry_q.time_index));

  always_comb begin
    for (int entry = 0; entry < SnapDepth; entry++) begin
      pre_candidate[entry]       = snap_q[entry];
      pre_candidate[entry].valid = snap_q[entry].valid && dc_started_q && !regime_armed_q &&
                                   reached(snap_q[entry].time_index, regime_settled) &&
                                   reached(pre_limit, snap_q[entry].time_index);
    end
    pre_candidate[SnapDepth]       = regime_entry_q;
    pre_candidate[SnapDepth].valid = regime_entry_q.valid && dc_started_q && !regime_armed_q &&
                                     reached(pre_limit, regime_entry_q.time_index);
  end

  always_comb begin
    pre_found = 1'b0;
    for (int entry = 0; entry < PreDepth; entry++) begin
      pre_found = pre_found || pre_candidate[entry].valid;
    end
  end

  // Newest kept entry taken no later than the burst's limit, as it is when
  // the RFIC's DC does not scale with its gain
  always_comb begin
    pre_chosen    = 1'b0;
    pre_for_burst = pre_scaled_q[0];
    for (int entry = PreDepth - 1; entry >= 0; entry--) begin
      if (pre_entry_q[entry].valid && reached(dc_limit, pre_entry_q[entry].time_index)) begin
        pre_chosen    = 1'b1;
        pre_for_burst = shadow_q.dc_scaled ? pre_scaled_q[entry] : pre_entry_q[entry].dc;
      end
    end
  end

  assign pre_db_sum  = (StepDbWidth + 1)'(pre_db_q) + (StepDbWidth + 1)'(step_db_i);
  assign pre_db_next = (pre_db_sum > (StepDbWidth + 1)'(StepDbMax)) ? StepDbMax :
                       (pre_db_sum < (StepDbWidth + 1)'(StepDbMin)) ? StepDbMin :
                       StepDbWidth'(pre_db_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_count_q       <= '0;
      sample_seen_q      <= 1'b0;
      last_count_q       <= '0;
      regime_entry_q     <= '0;
      regime_armed_q     <= 1'b0;
      regime_after_air_q <= 1'b0;
      dc_started_q       <= 1'b0;
      regime_time_q      <= '0;
      step_seen_q        <= '0;
      carry_valid_q      <= 1'b0;
      carry_dc_q         <= '0;
      pre_db_q           <= '0;
      pre_step_q         <= '0;
      for (int entry = 0; entry < SnapDepth; entry++) begin
        snap_q[entry] <= '0;
      end
      for (int entry = 0; entry < PreDepth; entry++) begin
        pre_entry_q[entry] <= '0;
      end
    end else begin
      last_count_q  <= sample_count_i;
      sample_seen_q <= sample_count_i != last_count_q;

      if (sample_seen_q) begin
        if (snap_count_q == SnapWidth'(SnapPeriod - 1)) begin
          snap_count_q <= '0;
          snap_q[0]    <= '{valid: 1'b1, time_index: sample_count_i, dc: dc_i};
          for (int entry = 1; entry < SnapDepth; entry++) begin
            snap_q[entry] <= snap_q[entry-1];
          end
        end else begin
          snap_count_q <= snap_count_q + 1'b1;
        end
      end

      if (preroll_o && !dc_started_q) begin
        dc_started_q       <= 1'b1;
        regime_time_q      <= sample_count_i;
        regime_armed_q     <= 1'b1;
        regime_after_air_q <= 1'b0;
        regime_entry_q     <= '0;
        for (int entry = 0; entry < PreDepth; entry++) begin
          pre_entry_q[entry].valid <= 1'b0;
        end
      end else if (step_new) begin
        step_seen_q        <= step_index_i;
        regime_time_q      <= step_index_i;
        regime_armed_q     <= 1'b1;
        regime_after_air_q <= 1'b0;
        regime_entry_q     <= '0;
        carry_valid_q      <= 1'b0;
        if (pre_found && !pre_hold) begin
          pre_entry_q <= pre_candidate;
          pre_db_q    <= step_db_i;
          pre_step_q  <= step_index_i;
        end else begin
          pre_db_q <= pre_db_next;
        end
      end else if (air_over) begin
        regime_time_q      <= air_end_q;
        regime_armed_q     <= 1'b1;
        regime_after_air_q <= 1'b1;
        regime_entry_q     <= '0;
        for (int entry = 0; entry < PreDepth; entry++) begin
          pre_entry_q[entry].valid <= 1'b0;
        end
      end else if (regime_armed_q && reached(sample_count_i, regime_settled)) begin
        regime_armed_q <= 1'b0;
        regime_entry_q <= '{valid: 1'b1, time_index: sample_count_i, dc: dc_i};
      end

      if (handover_ready) begin
        carry_valid_q <= 1'b1;
        carry_dc_q    <= dc_latched_q;
      end
    end
  end

  // Entries shift from 0 towards older, so the last match from the oldest on
  // is the newest valid one
  always_comb begin
    logic found;
    dc_for_burst = dc_i;
    found        = 1'b0;
    for (int entry = SnapDepth - 1; entry >= 0; entry--) begin
      if (snap_q[entry].valid && dc_started_q && !regime_armed_q &&
          reached(snap_q[entry].time_index, regime_settled) &&
          reached(dc_limit, snap_q[entry].time_index)) begin
        dc_for_burst = snap_q[entry].dc;
        found        = 1'b1;
      end
    end
    if (!found && regime_entry_q.valid && reached(dc_limit, regime_entry_q.time_index)) begin
      dc_for_burst = regime_entry_q.dc;
      found        = 1'b1;
    end
    if (!found && pre_chosen && (pre_settle_q == '0)) begin
      dc_for_burst = pre_for_burst;
      found        = 1'b1;
    end
    // After a gain step or the first PREROLL the regime estimate may reach
    // into the cyclic prefix, because any older estimate belongs to another
    // gain or was never taken. After a burst end it may not, because the
    // estimate of the burst before is clean and at the same gain.
    if (!found && regime_entry_q.valid && !regime_after_air_q &&
        reached(dc_limit + TimeWidth'(CpLen), regime_entry_q.time_index)) begin
      dc_for_burst = regime_entry_q.dc;
      found        = 1'b1;
    end
    // Right behind a burst every estimate since then holds samples of the
    // next burst, so the estimate of the burst before is the better one
    if (!found && carry_valid_q) begin
      dc_for_burst = carry_dc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Scaled pre-step estimate
  // ---------------------------------------------------------------------------
  // One multiplier visits the components in turn, with G split in two 10-bit
  // halves as in the conditioning. After every step it scales the kept
  // pre-step entries. In SEARCH it forms the estimates for the samples of the
  // burst before its recorded step, the latched ones times G(-step_db), or
  // times one when the RFIC's DC does not scale with its gain. It is idle
  // otherwise, to save power while listening.
  logic                                  scale_pre;
  logic                                  scale_burst;
  logic                                  scale_issue;
  logic signed         [StepDbWidth-1:0] scale_db;
  logic                 [ScaleWidth-1:0] scale_gain;
  logic             [ComponentWidth-1:0] scale_select_q;
  logic             [ComponentWidth-1:0] scale_operand_select_q;
  logic                                  scale_operand_valid_q;
  logic                                  scale_operand_pre_q;
  logic signed         [SampleWidth-1:0] scale_operand_q;
  logic                 [ScaleWidth-1:0] scale_gain_q;
  logic             [ComponentWidth-1:0] scale_product_select_q;
  logic                   [AntWidth-1:0] scale_antenna;
  logic                   [AntWidth-1:0] scale_product_antenna;
  logic             [EntryWidth-1:0] scale_entry;
  logic             [EntryWidth-1:0] scale_product_entry;
  logic                                  scale_product_valid_q;
  logic                                  scale_product_pre_q;
  logic signed         [SampleWidth-1:0] scale_operand;
  logic signed [SampleWidth+ScaleHalf:0] scale_low_q;
  logic signed [SampleWidth+ScaleHalf:0] scale_high_q;
  logic signed       [ScaleSumWidth-1:0] scale_sum;
  logic signed       [ScaleSumWidth-1:0] scale_rounded;
  logic signed         [SampleWidth-1:0] scale_result;
  logic                [SettleWidth-1:0] burst_settle_q;
  pcn_iq_vec_t                           dc_pre_q;

  assign scale_pre   = pre_settle_q > SettleWidth'(PreSettle - PreComponents);
  assign scale_burst = (state_q == S_SEARCH) && (pre_settle_q == '0) &&
                       (burst_settle_q > SettleWidth'(ScaleSettle - Components));
  assign scale_issue = scale_pre || scale_burst;

  // A step of -32 dB is undone by G(31)
  assign scale_db = scale_pre ? pre_db_q :
                    !shadow_q.dc_scaled ? '0 :
                    (step_db_latched_q == StepDbMin) ? StepDbMax : -step_db_latched_q;

  pcn_gain_table u_scale_gain (
      .step_db_i(scale_db),
      .gain_o   (scale_gain)
  );

  // Settle counts, issue and write of one component per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_settle_q           <= '0;
      burst_settle_q         <= '0;
      scale_select_q         <= '0;
      scale_operand_select_q <= '0;
      scale_operand_valid_q  <= 1'b0;
      scale_operand_pre_q    <= 1'b0;
      scale_product_select_q <= '0;
      scale_product_valid_q  <= 1'b0;
      scale_product_pre_q    <= 1'b0;
    end else begin
      if (step_new) begin
        pre_settle_q <= SettleWidth'(PreSettle);
      end else if (pre_settle_q != '0) begin
        pre_settle_q <= pre_settle_q - 1'b1;
      end

      if (state_q != S_SEARCH) begin
        burst_settle_q <= SettleWidth'(ScaleSettle);
      end else if ((pre_settle_q == '0) && (burst_settle_q != '0)) begin
        burst_settle_q <= burst_settle_q - 1'b1;
      end

      if (step_new || ((state_q != S_SEARCH) && (pre_settle_q == '0))) begin
        scale_select_q <= '0;
      end else if (scale_issue) begin
        scale_select_q <= scale_select_q + 1'b1;
      end
      scale_operand_select_q <= scale_select_q;
      scale_operand_valid_q  <= scale_issue && !step_new;
      scale_operand_pre_q    <= scale_pre;
      scale_product_select_q <= scale_operand_select_q;
      scale_product_valid_q  <= scale_operand_valid_q && !step_new;
      scale_product_pre_q    <= scale_operand_pre_q;
    end
  end

  // component select: entry, antenna, then re or im
  assign scale_antenna         = scale_select_q[1+:AntWidth];
  assign scale_entry           = scale_select_q[1+AntWidth+:EntryWidth];
  assign scale_product_antenna = scale_product_select_q[1+:AntWidth];
  assign scale_product_entry   = scale_product_select_q[1+AntWidth+:EntryWidth];

  always_comb begin
    pcn_iq_t source;
    source        = scale_pre ? pre_entry_q[scale_entry].dc[scale_antenna] :
                                dc_latched_q[scale_antenna];
    scale_operand = scale_select_q[0] ? source.im : source.re;
  end

  // Operand and G are registered, so the multiply has its own stage
  always_ff @(posedge clk_i) begin
    if (scale_issue) begin
      scale_operand_q <= scale_operand;
      scale_gain_q    <= scale_gain;
    end
    if (scale_operand_valid_q) begin
      scale_low_q  <= scale_operand_q * $signed({1'b0, scale_gain_q[ScaleHalf-1:0]});
      scale_high_q <= scale_operand_q * $signed({1'b0, scale_gain_q[ScaleWidth-1:ScaleHalf]});
    end
  end

  assign scale_sum     = ScaleSumWidth'(scale_low_q) + (ScaleSumWidth'(scale_high_q) <<< ScaleHalf);
  assign scale_rounded = (scale_sum + ScaleSumWidth'(1 << (ScaleFrac - 1))) >>> ScaleFrac;
  assign scale_result  = (scale_rounded > ScaleSumWidth'(SampleMax)) ? SampleMax :
                         (scale_rounded < ScaleSumWidth'(SampleMin)) ? SampleMin :
                         SampleWidth'(scale_rounded);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < PreDepth; entry++) begin
        pre_scaled_q[entry] <= '0;
      end
      dc_pre_q <= '0;
    end else if (scale_product_valid_q) begin
      if (scale_product_pre_q && scale_product_select_q[0]) begin
        pre_scaled_q[scale_product_entry][scale_product_antenna].im <= scale_result;
      end else if (scale_product_pre_q) begin
        pre_scaled_q[scale_product_entry][scale_product_antenna].re <= scale_result;
      end else if (scale_product_select_q[0]) begin
        dc_pre_q[scale_product_antenna].im <= scale_result;
      end else begin
        dc_pre_q[scale_product_antenna].re <= scale_result;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Air time of accepted bursts
  // ---------------------------------------------------------------------------
  // A following job's PREROLL may run the estimators over the samples of a
  // burst still on the air. The estimators therefore restart when the burst
  // has left the air and run for 256 samples, as after a gain step. The
  // window ends where the AGC freeze ends, 256 samples after the burst, so
  // it reuses that comparison.
  assign air_over     = air_pending_q && reached(sample_count_i, air_end_q);
  assign dc_restart_o = air_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_pending_q <= 1'b0;
      air_end_q     <= '0;
      after_burst_q <= 1'b0;
    end else begin
      if (handover_ready) begin
        air_pending_q <= 1'b1;
        air_end_q     <= search_rsp_i.timing_index + TimeWidth'(FftSize) +
                         TimeWidth'(SymSamples) * TimeWidth'(job_q.nsym);
      end else if (air_over) begin
        air_pending_q <= 1'b0;
        after_burst_q <= 1'b1;
      end else if (after_burst_q && reached(sample_count_i, freeze_until_q)) begin
        after_burst_q <= 1'b0;
      end
    end
  end

  assign window_end   = job_q.window_start + TimeWidth'(job_q.window_len);
  assign timeout_mark = window_end + TimeWidth'(shadow_q.holdoff);
  assign preroll_mark = job_q.window_start - PrerollLead;
  assign window_over  = reached(sample_count_i, window_end);

  assign shadow_ok = (cfg_i.ant_mask != '0) &&
                     cfg_i.ant_mask[cfg_i.listen_ant] &&
                     !cfg_i.search_win[0] &&
                     (cfg_i.search_win >= 7'd2) &&
                     (cfg_i.search_win <= MaxSearchWin) &&
                     (cfg_i.ifo_range <= MaxIfoRange);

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
  assign burst_mask  = search_mask_q & ~search_rsp_i.dead_mask & ~search_rsp_i.sat_mask;
  assign search_pass = search_rsp_i.pass && (burst_mask != '0);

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
      dc_latched_q      <= '0;
      step_valid_latched_q <= 1'b0;
      step_index_latched_q <= '0;
      step_db_latched_q <= '0;
      step_check_q      <= 1'b0;
      step_reach_q      <= '0;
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
            dc_latched_q         <= dc_for_burst;
            step_valid_latched_q <= step_valid_i;
            step_index_latched_q <= step_index_i;
            step_db_latched_q    <= step_db_i;
            step_check_q         <= 1'b1;
            step_reach_q         <= step_index_i + BurstLead;
            state_q              <= S_SEARCH;
          end else if (saved_valid_q && (search_mask != '0)) begin
            searching_q          <= saved_q;
            search_mask_q        <= search_mask;
            saved_valid_q        <= 1'b0;
            request_pending_q    <= 1'b1;
            dc_latched_q         <= dc_for_burst;
            step_valid_latched_q <= step_valid_i;
            step_index_latched_q <= step_index_i;
            step_db_latched_q    <= step_db_i;
            step_check_q         <= 1'b1;
            step_reach_q         <= step_index_i + BurstLead;
            state_q              <= S_SEARCH;
          end else if (reached(sample_count_i, timeout_mark) && !detect_pending_i) begin
            state_q <= S_IDLE;
          end
        end

        // ---------------------------------------------------------------------
        S_SEARCH: begin
          // A step older than the burst's first readable sample would read as
          // a later one once 2^31 samples have passed, so it is dropped here.
          // The request of this cycle already carries the cleared bit.
          if (step_check_q) begin
            step_check_q <= 1'b0;
            if (step_age[TimeWidth-1]) begin
              step_valid_latched_q <= 1'b0;
            end
          end

          if (request_pending_q && search_req_ready_i) begin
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
              burst_q.cond.dc           <= dc_latched_q;
              burst_q.cond.dc_pre       <= dc_pre_q;
              burst_q.cond.iq_corr      <= shadow_q.iq_corr;
              burst_q.cond.step_valid   <= step_valid_latched_q;
              burst_q.cond.step_index   <= step_index_latched_q;
              burst_q.cond.step_db      <= step_db_latched_q;
              fine_status_q.tag          <= job_q.tag;
              fine_status_q.serial       <= serial_q;
              fine_status_q.timing_index <= search_rsp_i.timing_index;
              fine_status_q.eps_frac     <= search_rsp_i.eps_frac;
              fine_status_q.eps_applied  <= search_rsp_i.eps_applied;
              fine_status_q.cp_used      <= search_rsp_i.cp_used;
              fine_status_q.metric_peak  <= search_rsp_i.metric_peak;
              fine_status_q.burst_mask   <= burst_mask;
              fine_status_q.power        <= search_rsp_i.power;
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
              step_check_q      <= 1'b1;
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

  assign step_age          = step_reach_q - searching_q.peak_index;
  assign step_valid_search = step_valid_latched_q && !(step_check_q && step_age[TimeWidth-1]);

  assign search_req_valid_o          = (state_q == S_SEARCH) && request_pending_q;
  assign search_req_o.centre         = searching_q.peak_index - TrainingSpan;
  assign search_req_o.search_win     = shadow_q.search_win;
  assign search_req_o.ant_mask       = search_mask_q;
  assign search_req_o.fine_thresh    = shadow_q.fine_thresh;
  assign search_req_o.dead_shift     = shadow_q.dead_shift;
  assign search_req_o.sat_clip_limit = shadow_q.sat_clip_limit;
  assign search_req_o.contrast       = shadow_q.fine_contrast;
  assign search_req_o.step_valid     = step_valid_search;
  assign search_req_o.step_index     = step_index_latched_q;
  assign search_req_o.gamma_re       = searching_q.gamma_re;
  assign search_req_o.gamma_im       = searching_q.gamma_im;
  assign search_req_o.cp_clip        = searching_q.cp_clip;
  assign search_req_o.listen_ant     = listen_ant_i;
  assign search_req_o.cp_weight      = shadow_q.cp_weight;
  assign search_req_o.cp_limit       = shadow_q.cp_limit;

  assign burst_valid_o = (state_q == S_HANDOVER);
  assign burst_o       = burst_q;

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
  assign dc_track_o   = (state_q == S_PREROLL) || after_burst_q;
  assign lane_en_o    = dc_track_o ? {NumAnt{1'b1}} : '0;
  assign agc_run_o    = (state_q == S_PREROLL) || (state_q == S_LISTEN);
  assign agc_freeze_o = ((state_q == S_LISTEN) && detect_pending_i) || (state_q == S_SEARCH) ||
                        (state_q == S_HANDOVER) || freeze_active_q;
  assign job_cfg_o    = acq_active ? shadow_q : cfg_i;

  assign search_cond_o.dc         = dc_latched_q;
  assign search_cond_o.dc_pre     = dc_latched_q;
  assign search_cond_o.iq_corr    = shadow_q.iq_corr;
  assign search_cond_o.step_valid = step_valid_search;
  assign search_cond_o.step_index = step_index_latched_q;
  assign search_cond_o.step_db    = step_db_latched_q;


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

  assign rx_active = (in_flight_q != '0) || burst_valid_o || !output_empty_i;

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
    end else begin
      status_valid_o <= status_pop;
      if (status_pop) begin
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

  // The PREROLL pulse is issued from the waiting state, so it opens the gates
  assign clk_en_o.fe_lane = (acq_active || freeze_active_q || preroll_o || after_burst_q) ?
                            {NumAnt{1'b1}} : '0;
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

  // No gain step may restart the estimators inside the window after a burst
  a_dc_window_frozen : assert property (@(posedge clk_i) disable iff (!rst_ni)
    after_burst_q |-> agc_freeze_o);

  // The gain log of a search and of its burst holds no step before T0 - 1343
  logic [TimeWidth-1:0] search_step_age;
  logic [TimeWidth-1:0] burst_step_age;

  assign search_step_age = search_cond_o.step_index + BurstLead - searching_q.peak_index;
  assign burst_step_age  = burst_o.cond.step_index + BurstLead - searching_q.peak_index;

  a_gain_log_search : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == S_SEARCH) && search_cond_o.step_valid |-> !search_step_age[TimeWidth-1]);

  a_gain_log_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o && burst_o.cond.step_valid |-> !burst_step_age[TimeWidth-1]);

  // The estimates before the burst's step are formed before the search ends
  a_dc_pre_settled : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == S_SEARCH) && search_rsp_valid_i |-> burst_settle_q == '0);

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
`endif

endmodule
