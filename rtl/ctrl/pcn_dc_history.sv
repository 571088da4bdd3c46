// =============================================================================
// pcn_dc_history.sv : DC estimates and gain log of a burst
// =============================================================================

module pcn_dc_history
  import pcn_pkg::*;
#(
    parameter type cond_t   = pcn_cond_t,
    parameter type status_t = pcn_gain_status_t
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TimeWidth-1:0] sample_count_i,

    // front end
    input  pcn_iq_vec_t                   dc_i,
    input  logic                          step_valid_i,
    input  logic        [  TimeWidth-1:0] step_index_i,
    input  logic signed [GainDbWidth-1:0] step_db_i,
    output logic                          dc_restart_o,
    output logic                          after_burst_o,

    // sequencer
    input logic                         preroll_i,
    input logic                         dc_scaled_i,
    input pcn_iq_corr_t [   NumAnt-1:0] iq_corr_i,
    input logic         [TimeWidth-1:0] limit_peak_i,
    input logic                         latch_i,
    input logic                         searching_i,
    input logic                         restart_i,
    input logic         [TimeWidth-1:0] search_peak_i,
    input logic                         accept_i,
    input logic         [TimeWidth-1:0] air_end_i,
    input logic         [TimeWidth-1:0] freeze_until_i,

    // burst
    output cond_t   cond_o,
    output logic    log_ready_o,
    output status_t status_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int SnapPeriod = 704;
  localparam int SnapWidth = $clog2(SnapPeriod);
  // Four estimates 704 samples apart keep the newest one before T0 - 1343
  // for a search that starts up to 769 samples after its T0
  localparam int SnapDepth = 4;
  localparam int RegimeSettle = 256 + 16;
  localparam logic [TimeWidth-1:0] BurstLead = TimeWidth'(SymSamples + 64 - 1);
  localparam logic [TimeWidth-1:0] PreStepLead = TimeWidth'(64 - 1);

  // scaling of the pre-step estimate
  localparam int ScaleWidth = 20;
  localparam int ScaleHalf = ScaleWidth / 2;
  localparam int ScaleFrac = 14;
  localparam int ScaleSumWidth = SampleWidth + ScaleWidth + 2;
  localparam int Components = 2 * NumAnt;
  localparam int PreDepth = SnapDepth + 1;
  localparam int PreComponents = PreDepth * Components;
  localparam int AntWidth = $clog2(NumAnt);
  localparam int EntryWidth = $clog2(PreDepth);
  localparam int ComponentWidth = $clog2(PreComponents);
  localparam int PreSettle = PreComponents + 3;
  localparam int SettleWidth = $clog2(PreSettle + 1);
  localparam logic signed [GainDbWidth-1:0] StepDbMax = GainDbWidth'(31);
  localparam logic signed [GainDbWidth-1:0] StepDbMin = GainDbWidth'(-32);
  localparam logic signed [SampleWidth-1:0] SampleMax = SampleWidth'(32767);
  localparam logic signed [SampleWidth-1:0] SampleMin = SampleWidth'(-32768);

  // gain log
  localparam int Earlier = GainLogDepth - 1;
  localparam int LogWidth = $clog2(GainLogDepth);
  localparam int SumWidth = GainDbWidth + $clog2(GainLogDepth) + 1;
  localparam int AgeWidth = $clog2(GainLogDepth + 1);
  // A logged step older than 2^AgeLimit samples is dropped, so that no step
  // can come round modulo 2^32 and read as a later one. The reduced counters
  // of the proofs take a lower limit.
  localparam int AgeLimit = (TimeWidth > 24) ? 20 : TimeWidth - 4;

  typedef struct packed {
    logic                 valid;
    logic [TimeWidth-1:0] time_index;
    pcn_iq_vec_t          dc;
  } dc_entry_t;

  // A logged step: reach is its index plus 1,343, the latest T0 of a burst
  // whose span holds it. The sum runs over it and every newer step.
  typedef struct packed {
    logic                          valid;
    logic [TimeWidth-1:0]          index;
    logic [TimeWidth-1:0]          reach;
    logic signed [GainDbWidth-1:0] db;
    logic signed [SumWidth-1:0]    total;
  } step_entry_t;

  function automatic logic reached(logic [TimeWidth-1:0] now, logic [TimeWidth-1:0] mark);
    logic [TimeWidth-1:0] difference;
    difference = now - mark;
    return !difference[TimeWidth-1];
  endfunction

  function automatic logic signed [GainDbWidth-1:0] saturate_db(logic signed [SumWidth-1:0] value);
    if (value > SumWidth'(StepDbMax)) return StepDbMax;
    if (value < SumWidth'(StepDbMin)) return StepDbMin;
    return GainDbWidth'(value);
  endfunction

  // ===========================================================================
  // DC history
  // ===========================================================================
  // The listen lane's estimator keeps running into a burst, so at detection it
  // already holds part of the training symbol. Estimates are kept with the
  // sample count at which they were taken, one every 704 samples. A regime
  // starts when the estimators first run after reset, at every gain step and
  // when an accepted burst has left the air, and the estimate at the end of
  // its settling window is kept too. Entries from before the latest regime
  // are stale. Every estimate after a step inside a burst holds samples of
  // the burst, so an estimate from before the step, scaled by the step when
  // the RFIC's DC scales with its gain, ranks ahead of such a regime
  // estimate.
  logic        [  SnapWidth-1:0] snap_count_q;
  logic                          sample_seen_q;
  logic        [  TimeWidth-1:0] last_count_q;
  dc_entry_t                     snap_q             [SnapDepth];
  dc_entry_t                     regime_entry_q;
  logic                          regime_armed_q;
  logic                          regime_after_air_q;
  logic                          dc_started_q;
  logic        [  TimeWidth-1:0] regime_time_q;
  logic        [  TimeWidth-1:0] step_seen_q;
  logic        [  TimeWidth-1:0] regime_settled;
  pcn_iq_vec_t                   dc_for_burst;
  logic        [  TimeWidth-1:0] dc_limit;

  // estimates from before a gain step and the steps since
  dc_entry_t                     pre_entry_q        [ PreDepth];
  pcn_iq_vec_t                   pre_scaled_q       [ PreDepth];
  logic signed [GainDbWidth-1:0] pre_db_q;
  logic        [SettleWidth-1:0] pre_settle_q;
  dc_entry_t                     pre_candidate      [ PreDepth];
  logic                          pre_found;
  logic                          pre_chosen;
  pcn_iq_vec_t                   pre_for_burst;
  logic                          step_new;
  logic        [  TimeWidth-1:0] pre_limit;
  logic        [  TimeWidth-1:0] pre_earliest;
  logic        [  TimeWidth-1:0] pre_step_q;
  logic                          pre_kept;
  logic                          pre_hold;
  logic signed [  GainDbWidth:0] pre_db_sum;
  logic signed [GainDbWidth-1:0] pre_db_next;

  // air time of the latest accepted burst
  logic                          air_pending_q;
  logic        [  TimeWidth-1:0] air_end_q;
  logic                          air_over;
  logic                          after_burst_q;
  logic                          carry_valid_q;
  pcn_iq_vec_t                   carry_dc_q;
  pcn_iq_vec_t                   dc_latched_q;

  // latch of a search, held back after a step
  logic                          latch_pending_q;
  logic                          latch_ready;
  logic                          latch_take;
  logic        [  TimeWidth-1:0] latch_limit;

  assign regime_settled = regime_time_q + TimeWidth'(RegimeSettle);
  assign dc_limit       = latch_limit - BurstLead;
  assign step_new       = step_valid_i && (step_index_i != step_seen_q);

  // A search that starts in the cycle of a step, or while the pre-step
  // entries are still being scaled, would see the new regime without them
  // and take an estimate at the old gain. Its latch waits, at most 44
  // cycles, and the search request waits with it. The waiting search's T0
  // is then on search_peak_i.
  assign latch_ready = !step_new && (pre_settle_q == '0);
  assign latch_take  = (latch_i || latch_pending_q) && latch_ready;
  assign latch_limit = latch_i ? limit_peak_i : search_peak_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_pending_q <= 1'b0;
    end else if (latch_i || latch_pending_q) begin
      latch_pending_q <= !latch_ready;
    end
  end

  // Entries of the settled regime that a step ends, the regime estimate last
  // because it is the oldest. An entry later than 63 samples before the step
  // is later than the limit of every burst whose cyclic prefix or training
  // symbol holds the step, so it is left out.
  assign pre_limit      = step_index_i - PreStepLead;
  assign pre_earliest   = step_index_i - BurstLead + 1'b1;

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

  assign pre_hold = pre_kept && reached(
      pre_step_q, pre_earliest
  ) && (!regime_entry_q.valid || !reached(
      pre_earliest, regime_entry_q.time_index
  ));

  always_comb begin
    for (int entry = 0; entry < SnapDepth; entry++) begin
      pre_candidate[entry] = snap_q[entry];
      pre_candidate[entry].valid = snap_q[entry].valid && dc_started_q && !regime_armed_q &&
                                   reached(snap_q[entry].time_index, regime_settled) &&
          reached(pre_limit, snap_q[entry].time_index);
    end
    pre_candidate[SnapDepth] = regime_entry_q;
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
        pre_for_burst = dc_scaled_i ? pre_scaled_q[entry] : pre_entry_q[entry].dc;
      end
    end
  end

  assign pre_db_sum = (GainDbWidth + 1)'(pre_db_q) + (GainDbWidth + 1)'(step_db_i);
  assign pre_db_next = (pre_db_sum > (GainDbWidth + 1)'(StepDbMax)) ? StepDbMax :
                       (pre_db_sum < (GainDbWidth + 1)'(StepDbMin)) ? StepDbMin :
                       GainDbWidth'(pre_db_sum);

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

      if (preroll_i && !dc_started_q) begin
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

      if (accept_i) begin
        carry_valid_q <= 1'b1;
        carry_dc_q    <= dc_latched_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection rule
  // ---------------------------------------------------------------------------
  // Entries shift from 0 towards older, so the last match from the oldest on
  // is the newest valid one
  always_comb begin
    logic found;
    dc_for_burst = dc_i;
    found        = 1'b0;
    for (int entry = SnapDepth - 1; entry >= 0; entry--) begin
      if (snap_q[entry].valid && dc_started_q && !regime_armed_q && reached(
              snap_q[entry].time_index, regime_settled
          ) && reached(
              dc_limit, snap_q[entry].time_index
          )) begin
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
    if (!found && regime_entry_q.valid && !regime_after_air_q && reached(
            dc_limit + TimeWidth'(CpLen), regime_entry_q.time_index
        )) begin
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
  // Scaled pre-step estimates
  // ---------------------------------------------------------------------------
  // One multiplier visits the components of the kept entries in turn after
  // every step, with G split in two 10-bit halves as in the conditioning.
  logic                                  scale_pre;
  logic        [         ScaleWidth-1:0] scale_gain;
  logic        [     ComponentWidth-1:0] scale_select_q;
  logic        [     ComponentWidth-1:0] scale_operand_select_q;
  logic                                  scale_operand_valid_q;
  logic signed [        SampleWidth-1:0] scale_operand_q;
  logic        [         ScaleWidth-1:0] scale_gain_q;
  logic        [     ComponentWidth-1:0] scale_product_select_q;
  logic        [           AntWidth-1:0] scale_antenna;
  logic        [           AntWidth-1:0] scale_product_antenna;
  logic        [         EntryWidth-1:0] scale_entry;
  logic        [         EntryWidth-1:0] scale_product_entry;
  logic                                  scale_product_valid_q;
  logic signed [        SampleWidth-1:0] scale_operand;
  logic signed [SampleWidth+ScaleHalf:0] scale_low_q;
  logic signed [SampleWidth+ScaleHalf:0] scale_high_q;
  logic signed [      ScaleSumWidth-1:0] scale_sum;
  logic signed [        SampleWidth-1:0] scale_result;

  assign scale_pre = pre_settle_q > SettleWidth'(PreSettle - PreComponents);

  pcn_gain_table u_scale_gain (
      .step_db_i(pre_db_q),
      .gain_o   (scale_gain)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_settle_q           <= '0;
      scale_select_q         <= '0;
      scale_operand_select_q <= '0;
      scale_operand_valid_q  <= 1'b0;
      scale_product_select_q <= '0;
      scale_product_valid_q  <= 1'b0;
    end else begin
      if (step_new) begin
        pre_settle_q <= SettleWidth'(PreSettle);
      end else if (pre_settle_q != '0) begin
        pre_settle_q <= pre_settle_q - 1'b1;
      end

      if (step_new || (pre_settle_q == '0)) begin
        scale_select_q <= '0;
      end else if (scale_pre) begin
        scale_select_q <= scale_select_q + 1'b1;
      end
      scale_operand_select_q <= scale_select_q;
      scale_operand_valid_q  <= scale_pre && !step_new;
      scale_product_select_q <= scale_operand_select_q;
      scale_product_valid_q  <= scale_operand_valid_q && !step_new;
    end
  end

  // component select: entry, antenna, then re or im
  assign scale_antenna         = scale_select_q[1+:AntWidth];
  assign scale_entry           = scale_select_q[1+AntWidth+:EntryWidth];
  assign scale_product_antenna = scale_product_select_q[1+:AntWidth];
  assign scale_product_entry   = scale_product_select_q[1+AntWidth+:EntryWidth];

  // The entry select never passes the last entry, but the reads decode it
  // in full, because PreDepth is not a power of two
  always_comb begin
    pcn_iq_t source;
    source = pre_entry_q[0].dc[scale_antenna];
    for (int entry = 1; entry < PreDepth; entry++) begin
      if (scale_entry == EntryWidth'(entry)) begin
        source = pre_entry_q[entry].dc[scale_antenna];
      end
    end
    scale_operand = scale_select_q[0] ? source.im : source.re;
  end

  // Operand and G are registered, so the multiply has its own stage
  always_ff @(posedge clk_i) begin
    if (scale_pre) begin
      scale_operand_q <= scale_operand;
      scale_gain_q    <= scale_gain;
    end
    if (scale_operand_valid_q) begin
      scale_low_q  <= scale_operand_q * $signed({1'b0, scale_gain_q[ScaleHalf-1:0]});
      scale_high_q <= scale_operand_q * $signed({1'b0, scale_gain_q[ScaleWidth-1:ScaleHalf]});
    end
  end

  assign scale_sum    = ScaleSumWidth'(scale_low_q) + (ScaleSumWidth'(scale_high_q) <<< ScaleHalf);
  assign scale_result = round_saturate(scale_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < PreDepth; entry++) begin
        pre_scaled_q[entry] <= '0;
      end
    end else if (scale_product_valid_q) begin
      for (int entry = 0; entry < PreDepth; entry++) begin
        if (scale_product_entry == EntryWidth'(entry)) begin
          if (scale_product_select_q[0]) begin
            pre_scaled_q[entry][scale_product_antenna].im <= scale_result;
          end else begin
            pre_scaled_q[entry][scale_product_antenna].re <= scale_result;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Air time of accepted bursts
  // ---------------------------------------------------------------------------
  // A following job's PREROLL may run the estimators over the samples of a
  // burst still on the air. The estimators therefore restart when the burst
  // has left the air and run for 256 samples, as after a gain step. The
  // window ends where the AGC freeze ends, 256 samples after the burst.
  assign air_over      = air_pending_q && reached(sample_count_i, air_end_q);
  assign dc_restart_o  = air_over;
  assign after_burst_o = after_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_pending_q <= 1'b0;
      air_end_q     <= '0;
      after_burst_q <= 1'b0;
    end else begin
      if (accept_i) begin
        air_pending_q <= 1'b1;
        air_end_q     <= air_end_i;
      end else if (air_over) begin
        air_pending_q <= 1'b0;
        after_burst_q <= 1'b1;
      end else if (after_burst_q && reached(sample_count_i, freeze_until_i)) begin
        after_burst_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Step log
  // ===========================================================================
  // The last GainLogDepth steps, newest first, with the sample at which the
  // entry just pushed out was taken. Steps age out one entry per cycle.
  step_entry_t                 steps_q         [GainLogDepth];
  step_entry_t                 steps_next      [GainLogDepth];
  logic                        evicted_next_valid;
  logic        [TimeWidth-1:0] evicted_next_reach;
  logic                        evicted_valid_q;
  logic        [TimeWidth-1:0] evicted_index_q;
  logic        [TimeWidth-1:0] evicted_reach_q;
  logic        [TimeWidth-1:0] logged_seen_q;
  logic                        step_logged;
  logic        [ AgeWidth-1:0] age_pointer_q;
  logic        [TimeWidth-1:0] age_index;
  logic        [TimeWidth-1:0] age;
  logic                        age_over;

  assign step_logged = step_valid_i && (step_index_i != logged_seen_q);

  // Register contents after this cycle's step. A search that starts in the
  // cycle in which a step is reported latches these, so that its log holds
  // that step.
  always_comb begin
    steps_next         = steps_q;
    evicted_next_valid = evicted_valid_q;
    evicted_next_reach = evicted_reach_q;
    if (step_logged) begin
      steps_next[0] = '{
          valid: 1'b1,
          index: step_index_i,
          reach: step_index_i + BurstLead,
          db: step_db_i,
          total: SumWidth'(step_db_i)
      };
      for (int entry = 1; entry < GainLogDepth; entry++) begin
        steps_next[entry]       = steps_q[entry-1];
        steps_next[entry].total = steps_q[entry-1].total + SumWidth'(step_db_i);
      end
      evicted_next_valid = steps_q[GainLogDepth-1].valid;
      evicted_next_reach = steps_q[GainLogDepth-1].reach;
    end
  end

  always_comb begin
    age_index = evicted_index_q;
    for (int entry = 0; entry < GainLogDepth; entry++) begin
      if (age_pointer_q == AgeWidth'(entry)) begin
        age_index = steps_q[entry].index;
      end
    end
  end

  assign age      = sample_count_i - age_index;
  // A step's index runs up to LATENCY + 1 samples ahead of the count
  assign age_over = !age[TimeWidth-1] && ((age >> AgeLimit) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < GainLogDepth; entry++) begin
        steps_q[entry] <= '0;
      end
      evicted_valid_q <= 1'b0;
      evicted_index_q <= '0;
      evicted_reach_q <= '0;
      logged_seen_q   <= '0;
      age_pointer_q   <= '0;
    end else begin
      age_pointer_q <= (age_pointer_q == AgeWidth'(GainLogDepth)) ? '0 : age_pointer_q + 1'b1;
      if (step_logged) begin
        logged_seen_q   <= step_index_i;
        steps_q         <= steps_next;
        evicted_valid_q <= evicted_next_valid;
        evicted_index_q <= steps_q[GainLogDepth-1].index;
        evicted_reach_q <= evicted_next_reach;
      end else if (age_over) begin
        // The entry shifts with a step, so ageing waits for a cycle without one
        for (int entry = 0; entry < GainLogDepth; entry++) begin
          if (age_pointer_q == AgeWidth'(entry)) begin
            steps_q[entry].valid <= 1'b0;
          end
        end
        if (age_pointer_q == AgeWidth'(GainLogDepth)) begin
          evicted_valid_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Gain log of the burst
  // ===========================================================================
  // Latched with the steps whose index is at or after T0 - 1343. A stronger
  // peak that restarts the search tests the entries again for its own T0 in
  // the first cycle of the new request, which already takes the result.
  logic        [GainLogDepth-1:0] log_valid_q;
  logic        [GainLogDepth-1:0] log_valid;
  logic        [GainLogDepth-1:0] latch_span;
  logic        [GainLogDepth-1:0] check_span;
  logic        [   TimeWidth-1:0] log_index_q        [GainLogDepth];
  logic        [   TimeWidth-1:0] log_reach_q        [GainLogDepth];
  logic signed [ GainDbWidth-1:0] log_db_q           [GainLogDepth];
  logic signed [ GainDbWidth-1:0] log_gain_q         [GainLogDepth];
  pcn_iq_vec_t                    log_dc_q           [GainLogDepth];
  logic                           full_q;
  logic                           full_reach_valid_q;
  logic        [   TimeWidth-1:0] full_reach_q;
  logic                           check_q;

  for (genvar entry = 0; entry < GainLogDepth; entry++) begin : g_span
    assign latch_span[entry] = steps_next[entry].valid && reached(
        steps_next[entry].reach, latch_limit
    );
    assign check_span[entry] = reached(log_reach_q[entry], search_peak_i);
  end

  assign log_valid = log_valid_q & ~({GainLogDepth{check_q}} & ~check_span);

  // ---------------------------------------------------------------------------
  // DC of every gain period
  // ---------------------------------------------------------------------------
  // Period p ends at step p of the log, newest first. With the RFIC's DC
  // scaling with its gain, its DC is the burst's estimate brought back over
  // the steps from p to the final gain. Eight multipliers form one period
  // per cycle, and the search request waits until the last one is written.
  logic                                  period_busy_q;
  logic        [           LogWidth-1:0] period_select_q;
  logic                                  period_operand_valid_q;
  logic        [           LogWidth-1:0] period_operand_select_q;
  logic        [         ScaleWidth-1:0] period_gain_q;
  logic                                  period_product_valid_q;
  logic        [           LogWidth-1:0] period_product_select_q;
  logic signed [        GainDbWidth-1:0] period_back_db;
  logic        [         ScaleWidth-1:0] period_gain;
  logic                                  period_last;
  logic signed [        GainDbWidth-1:0] period_gain_db;
  logic        [         GainLogDepth:0] period_more;
  logic signed [SampleWidth+ScaleHalf:0] period_low_q            [Components];
  logic signed [SampleWidth+ScaleHalf:0] period_high_q           [Components];
  pcn_iq_vec_t                           period_dc;

  // The select never passes the last entry, but the reads decode it in full
  always_comb begin
    period_gain_db = '0;
    period_last    = 1'b1;
    for (int entry = 0; entry < GainLogDepth; entry++) begin
      if (period_select_q == LogWidth'(entry)) begin
        period_gain_db = log_gain_q[entry];
        period_last    = !period_more[entry+1];
      end
    end
  end

  // A step of -32 dB is undone by G(31)
  assign period_back_db = (period_gain_db == StepDbMin) ? StepDbMax : -period_gain_db;
  assign period_more    = {1'b0, log_valid_q};

  pcn_gain_table u_period_gain (
      .step_db_i(period_back_db),
      .gain_o   (period_gain)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_busy_q          <= 1'b0;
      period_select_q        <= '0;
      period_operand_valid_q <= 1'b0;
      period_product_valid_q <= 1'b0;
    end else begin
      if (latch_take) begin
        period_busy_q   <= dc_scaled_i && latch_span[0];
        period_select_q <= '0;
      end else if (latch_i) begin
        period_busy_q <= 1'b0;
      end else if (period_busy_q) begin
        period_busy_q   <= !period_last;
        period_select_q <= period_select_q + 1'b1;
      end
      period_operand_valid_q <= period_busy_q && !latch_i && !latch_take;
      period_product_valid_q <= period_operand_valid_q && !latch_i && !latch_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (period_busy_q) begin
      period_operand_select_q <= period_select_q;
      period_gain_q           <= period_gain;
    end
    if (period_operand_valid_q) begin
      period_product_select_q <= period_operand_select_q;
      for (int component = 0; component < Components; component++) begin
        logic signed [SampleWidth-1:0] operand;
        operand = component[0] ? dc_latched_q[component/2].im : dc_latched_q[component/2].re;
        period_low_q[component] <= operand * $signed({1'b0, period_gain_q[ScaleHalf-1:0]});
        period_high_q[component] <= operand * $signed(
            {1'b0, period_gain_q[ScaleWidth-1:ScaleHalf]}
        );
      end
    end
  end

  always_comb begin
    for (int component = 0; component < Components; component++) begin
      logic signed [ScaleSumWidth-1:0] sum;
      logic signed [  SampleWidth-1:0] result;
      sum    = ScaleSumWidth'(period_low_q[component]) +
               (ScaleSumWidth'(period_high_q[component]) <<< ScaleHalf);
      result = round_saturate(sum);
      if (component[0]) begin
        period_dc[component/2].im = result;
      end else begin
        period_dc[component/2].re = result;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latch and check
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q        <= '0;
      full_q             <= 1'b0;
      full_reach_valid_q <= 1'b0;
      full_reach_q       <= '0;
      check_q            <= 1'b0;
      dc_latched_q       <= '0;
      for (int entry = 0; entry < GainLogDepth; entry++) begin
        log_index_q[entry] <= '0;
        log_reach_q[entry] <= '0;
        log_db_q[entry]    <= '0;
        log_gain_q[entry]  <= '0;
        log_dc_q[entry]    <= '0;
      end
    end else begin
      if (latch_take) begin
        dc_latched_q       <= dc_for_burst;
        log_valid_q        <= latch_span;
        full_reach_valid_q <= evicted_next_valid;
        full_reach_q       <= evicted_next_reach;
        full_q             <= evicted_next_valid && reached(evicted_next_reach, latch_limit);
        check_q            <= 1'b1;
        for (int entry = 0; entry < GainLogDepth; entry++) begin
          log_index_q[entry] <= steps_next[entry].index;
          log_reach_q[entry] <= steps_next[entry].reach;
          log_db_q[entry]    <= steps_next[entry].db;
          log_gain_q[entry]  <= saturate_db(steps_next[entry].total);
          log_dc_q[entry]    <= dc_for_burst;
        end
      end else begin
        // A held latch leaves no log of an earlier burst in view
        check_q     <= restart_i;
        log_valid_q <= latch_i ? '0 : log_valid;
        if (check_q) begin
          full_q <= full_reach_valid_q && reached(full_reach_q, search_peak_i);
        end
        if (period_product_valid_q) begin
          log_dc_q[period_product_select_q] <= period_dc;
        end
      end
    end
  end

  assign log_ready_o = !latch_pending_q && !period_busy_q && !period_operand_valid_q &&
                       !period_product_valid_q;

  // ---------------------------------------------------------------------------
  // Conditioning coefficients and status
  // ---------------------------------------------------------------------------
  always_comb begin
    cond_o            = '0;
    cond_o.dc         = dc_latched_q;
    cond_o.dc_pre     = log_dc_q[0];
    cond_o.iq_corr    = iq_corr_i;
    cond_o.step_valid = log_valid[0];
    cond_o.step_index = log_index_q[0];
    cond_o.step_db    = log_db_q[0];
    for (int entry = 0; entry < Earlier; entry++) begin
      cond_o.earlier[entry].valid   = log_valid[entry+1];
      cond_o.earlier[entry].index   = log_index_q[entry+1];
      cond_o.earlier[entry].gain_db = log_gain_q[entry+1];
      cond_o.earlier[entry].dc      = log_dc_q[entry+1];
    end
  end

  always_comb begin
    status_o          = '0;
    status_o.log_full = full_q;
    for (int entry = 0; entry < GainLogDepth; entry++) begin
      status_o.steps = status_o.steps + LogCountWidth'(log_valid_q[entry]);
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic signed [SampleWidth-1:0] round_saturate(
      logic signed [ScaleSumWidth-1:0] value);
    logic signed [ScaleSumWidth-1:0] rounded;
    rounded = (value + ScaleSumWidth'(1 << (ScaleFrac - 1))) >>> ScaleFrac;
    if (rounded > ScaleSumWidth'(SampleMax)) return SampleMax;
    if (rounded < ScaleSumWidth'(SampleMin)) return SampleMin;
    return SampleWidth'(rounded);
  endfunction

  // ===========================================================================
  // Wait for the gain log
  // ===========================================================================
  // Cycles since the latch without the log ready, and cycles a held latch
  // has waited. They feed only the assertions below and the proofs' bound
  // on a search request's wait.
  logic [  LogWidth+1:0] ready_wait_q;
  logic [SettleWidth:0] latch_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
    end else if (latch_take) begin
      ready_wait_q <= '0;
    end else if (!log_ready_o && !latch_pending_q) begin
      ready_wait_q <= ready_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_wait_q <= '0;
    end else if ((latch_i || latch_pending_q) && !latch_ready) begin
      latch_wait_q <= latch_wait_q + 1'b1;
    end else begin
      latch_wait_q <= '0;
    end
  end

`ifdef FORMAL
  // The AGC steps at most once in 66 samples, so no step comes while a
  // latch is held
  always @* begin
    if (rst_ni) begin
      assume (!latch_pending_q || !step_new);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      dch_settle_range : assert (pre_settle_q <= SettleWidth'(PreSettle));
      dch_latch_wait :
      assert (!latch_pending_q ||
              (latch_wait_q != '0 && latch_wait_q <= (SettleWidth + 1)'(PreSettle + 1) -
                                                     (SettleWidth + 1)'(pre_settle_q)));
      dch_latch_idle : assert (latch_pending_q || latch_wait_q == '0);
      dch_held_quiet :
      assert (!latch_pending_q ||
              (!period_busy_q && !period_operand_valid_q && !period_product_valid_q));
      dch_ready_bound : assert (ready_wait_q <= (LogWidth + 2)'(GainLogDepth + 2));
      dch_select_range : assert (!period_busy_q || period_select_q < LogWidth'(GainLogDepth));
      dch_busy_wait : assert (!period_busy_q || ready_wait_q == (LogWidth + 2)'(period_select_q));
      dch_operand_wait :
      assert (!period_operand_valid_q ||
                                 ready_wait_q == (LogWidth + 2)'(period_operand_select_q) + 1'b1);
      dch_product_wait :
      assert (!period_product_valid_q ||
                                 ready_wait_q == (LogWidth + 2)'(period_product_select_q) + 2'd2);
    end
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Logged steps are in time order, newest first
  for (genvar entry = 1; entry < GainLogDepth; entry++) begin : g_order
    a_steps_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      steps_q[entry].valid && steps_q[entry-1].valid |->
      !reached(
        steps_q[entry].index, steps_q[entry-1].index
    ));

    a_log_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_valid[entry] |-> log_valid[entry-1]);
  end

  // The log of a search holds no step before T0 - 1343
  for (genvar entry = 0; entry < GainLogDepth; entry++) begin : g_span_check
    a_log_in_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      searching_i && !restart_i && log_valid[entry] |-> reached(
        log_reach_q[entry], search_peak_i
    ));
  end

  // The latched log holds every step reported up to the latch, so a step
  // reported in the cycle in which a search starts is in it
  logic [TimeWidth-1:0] newest_step;

  assign newest_step = step_logged ? step_index_i : logged_seen_q;

  a_latch_newest_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_take && (step_logged || steps_q[0].valid) &&
      reached(newest_step + BurstLead, latch_limit) |=>
      log_valid_q[0] && (log_index_q[0] == $past(newest_step)));

  a_latch_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_wait_q <= (SettleWidth + 1)'(PreSettle + 1));

  a_no_step_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_pending_q |-> !step_new);

  a_log_ready_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_wait_q <= (LogWidth + 2)'(GainLogDepth + 2));

  a_period_idle_latch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_i |-> log_ready_o);
`endif

endmodule
