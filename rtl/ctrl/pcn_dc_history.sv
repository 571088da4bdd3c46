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
    output logic                          after_reject_o,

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
    input logic                         reject_i,
    input logic         [TimeWidth-1:0] reject_end_i,
    input logic         [          7:0] agc_target_i,

    // burst
    output cond_t                  cond_o,
    output logic                   log_ready_o,
    output logic                   pick_valid_o,
    output status_t                status_o,
    output logic                   overdrive_valid_o,
    output logic   [TimeWidth-1:0] overdrive_index_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam logic [TimeWidth-1:0] BurstLead = TimeWidth'(SymSamples + 64 - 1);
  localparam int ScaleWidth = 20;
  localparam int ScaleHalf = ScaleWidth / 2;
  localparam int ScaleFrac = 14;
  localparam int ScaleSumWidth = SampleWidth + ScaleWidth + 2;
  localparam int Components = 2 * NumAnt;
  localparam logic signed [GainDbWidth-1:0] StepDbMax = GainDbWidth'(31);
  localparam logic signed [GainDbWidth-1:0] StepDbMin = GainDbWidth'(-32);
  localparam logic signed [SampleWidth-1:0] SampleMax = SampleWidth'(32767);
  localparam logic signed [SampleWidth-1:0] SampleMin = SampleWidth'(-32768);

  // gain log
  localparam int Earlier = GainLogDepth - 1;
  localparam int LogWidth = $clog2(GainLogDepth);
  localparam int SumWidth = GainDbWidth + $clog2(GainLogDepth) + 1;
  localparam int AgeWidth = $clog2(GainLogDepth + 1);
  localparam int HeadroomWidth = 8;
  // A logged step older than 2^AgeLimit samples is dropped, so that no step
  // can come round modulo 2^32 and read as a later one. The reduced counters
  // of the proofs take a lower limit.
  localparam int AgeLimit = (TimeWidth > 24) ? 20 : TimeWidth - 4;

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
  // Step log
  // ===========================================================================
  // The last GainLogDepth steps, newest first, with the sample at which the
  // entry just pushed out was taken. Steps age out one entry per cycle.
  step_entry_t                 steps_q            [GainLogDepth];
  step_entry_t                 steps_next         [GainLogDepth];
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
  // Kept estimates
  // ===========================================================================
  pcn_iq_vec_t                   pick_dc;
  logic                          pick_valid;
  logic signed [GainDbWidth-1:0] pick_db;
  logic                          pick_scale;
  pcn_iq_vec_t                   dc_latched_q;
  logic                          pick_valid_q;

  // The pick and its validity are latched when a search starts in LISTEN. A
  // restart on a stronger peak keeps both. G(0) is exact, so an estimate
  // with no step since skips the scaling.
  assign pick_scale   = dc_scaled_i && pick_valid && (pick_db != '0);
  assign pick_valid_o = pick_valid_q;

  pcn_dc_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_count_i(sample_count_i),
      .dc_i          (dc_i),
      .step_new_i    (step_logged),
      .step_index_i  (step_index_i),
      .step_db_i     (step_db_i),
      .dc_restart_o  (dc_restart_o),
      .after_burst_o (after_burst_o),
      .after_reject_o(after_reject_o),
      .preroll_i     (preroll_i),
      .latch_i       (latch_i),
      .searching_i   (searching_i),
      .limit_peak_i  (limit_peak_i),
      .accept_i      (accept_i),
      .air_end_i     (air_end_i),
      .freeze_until_i(freeze_until_i),
      .reject_i      (reject_i),
      .reject_end_i  (reject_end_i),
      .pick_dc_o     (pick_dc),
      .pick_valid_o  (pick_valid),
      .pick_db_o     (pick_db)
  );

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
        steps_next[entry].reach, limit_peak_i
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

  // scaling of the picked estimate, ahead of the periods
  logic                                  pick_scale_q;
  logic                                  pick_product_q;
  logic                                  period_pending_q;
  logic                                  scaled_q;
  logic        [         ScaleWidth-1:0] pick_gain;
  logic        [         ScaleWidth-1:0] pick_gain_q;
  logic        [         ScaleWidth-1:0] product_gain;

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

  pcn_gain_table u_pick_gain (
      .step_db_i(pick_db),
      .gain_o   (pick_gain)
  );

  assign product_gain = pick_scale_q ? pick_gain_q : period_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_busy_q          <= 1'b0;
      period_select_q        <= '0;
      period_operand_valid_q <= 1'b0;
      period_product_valid_q <= 1'b0;
      pick_scale_q           <= 1'b0;
      pick_product_q         <= 1'b0;
      period_pending_q       <= 1'b0;
      scaled_q               <= 1'b0;
    end else begin
      // A scaled pick takes the multipliers one cycle ahead of the periods,
      // whose products need the scaled estimate
      if (latch_i) begin
        period_busy_q    <= dc_scaled_i && latch_span[0] && !pick_scale;
        period_pending_q <= dc_scaled_i && latch_span[0] && pick_scale;
        period_select_q  <= '0;
      end else if (pick_scale_q) begin
        period_busy_q    <= period_pending_q;
        period_pending_q <= 1'b0;
      end else if (period_busy_q) begin
        period_busy_q   <= !period_last;
        period_select_q <= period_select_q + 1'b1;
      end
      pick_scale_q           <= latch_i && pick_scale;
      pick_product_q         <= pick_scale_q;
      period_operand_valid_q <= period_busy_q && !latch_i;
      period_product_valid_q <= period_operand_valid_q && !latch_i;
      if (latch_i) begin
        scaled_q <= pick_scale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (latch_i) begin
      pick_gain_q <= pick_gain;
    end
    if (period_busy_q) begin
      period_operand_select_q <= period_select_q;
      period_gain_q           <= period_gain;
    end
    if (period_operand_valid_q) begin
      period_product_select_q <= period_operand_select_q;
    end
    if (period_operand_valid_q || pick_scale_q) begin
      for (int component = 0; component < Components; component++) begin
        logic signed [SampleWidth-1:0] operand;
        operand = component[0] ? dc_latched_q[component/2].im : dc_latched_q[component/2].re;
        period_low_q[component] <= operand * $signed({1'b0, product_gain[ScaleHalf-1:0]});
        period_high_q[component] <= operand * $signed({1'b0, product_gain[ScaleWidth-1:ScaleHalf]});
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
      pick_valid_q       <= 1'b0;
      for (int entry = 0; entry < GainLogDepth; entry++) begin
        log_index_q[entry] <= '0;
        log_reach_q[entry] <= '0;
        log_db_q[entry]    <= '0;
        log_gain_q[entry]  <= '0;
        log_dc_q[entry]    <= '0;
      end
    end else begin
      if (latch_i) begin
        dc_latched_q       <= pick_dc;
        pick_valid_q       <= pick_valid;
        log_valid_q        <= latch_span;
        full_reach_valid_q <= evicted_next_valid;
        full_reach_q       <= evicted_next_reach;
        full_q             <= evicted_next_valid && reached(evicted_next_reach, limit_peak_i);
        check_q            <= 1'b1;
        for (int entry = 0; entry < GainLogDepth; entry++) begin
          log_index_q[entry] <= steps_next[entry].index;
          log_reach_q[entry] <= steps_next[entry].reach;
          log_db_q[entry]    <= steps_next[entry].db;
          log_gain_q[entry]  <= saturate_db(steps_next[entry].total);
          log_dc_q[entry]    <= pick_dc;
        end
      end else begin
        check_q     <= restart_i;
        log_valid_q <= log_valid;
        if (pick_product_q) begin
          dc_latched_q <= period_dc;
        end
        if (check_q) begin
          full_q <= full_reach_valid_q && reached(full_reach_q, search_peak_i);
        end
        if (period_product_valid_q) begin
          log_dc_q[period_product_select_q] <= period_dc;
        end
      end
    end
  end

  assign log_ready_o = !pick_scale_q && !pick_product_q && !period_busy_q &&
                       !period_operand_valid_q && !period_product_valid_q;

  // ---------------------------------------------------------------------------
  // Overdrive boundary
  // ---------------------------------------------------------------------------
  // The newest step whose preceding period lay more than H dB above the final
  // gain, D < -H with D the saturated sum from that step on. The select takes
  // the newest such step of the whole register and leaves the span test out
  // of its path. The burst's log is a prefix of the register, so it holds the
  // boundary exactly when it holds that step, and a restart drops the
  // boundary together with its entry.
  logic signed [HeadroomWidth+2:0] headroom_scaled;
  logic signed [HeadroomWidth-1:0] headroom_q;
  logic        [ GainLogDepth-1:0] overdrive_deep;
  logic        [ GainLogDepth-1:0] overdrive_select;
  logic        [ GainLogDepth-1:0] overdrive_select_q;

  // H = floor((3 (176 - TARGET) + 4) / 8), from -30 to 66
  assign headroom_scaled = (HeadroomWidth + 3)'(532) -
                           $signed({2'b00, agc_target_i, 1'b0}) -
                           $signed({3'b000, agc_target_i});

  for (genvar entry = 0; entry < GainLogDepth; entry++) begin : g_deep
    logic signed [HeadroomWidth:0] margin;

    assign margin = (HeadroomWidth + 1)'(saturate_db(steps_next[entry].total)) +
                    (HeadroomWidth + 1)'(headroom_q);
    assign overdrive_deep[entry] = steps_next[entry].valid && margin[HeadroomWidth];
  end

  always_comb begin
    logic newer;
    newer = 1'b0;
    for (int entry = 0; entry < GainLogDepth; entry++) begin
      overdrive_select[entry] = overdrive_deep[entry] && !newer;
      newer                   = newer || overdrive_deep[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headroom_q         <= '0;
      overdrive_select_q <= '0;
    end else begin
      headroom_q <= HeadroomWidth'(headroom_scaled >>> 3);
      if (latch_i) begin
        overdrive_select_q <= overdrive_select;
      end
    end
  end

  always_comb begin
    overdrive_valid_o = |(overdrive_select_q & log_valid);
    overdrive_index_o = '0;
    for (int entry = 0; entry < GainLogDepth; entry++) begin
      overdrive_index_o = overdrive_index_o |
                          (log_index_q[entry] & {TimeWidth{overdrive_select_q[entry]}});
    end
  end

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
  // Cycles since the latch without the log ready. They feed only the
  // assertions below and the proofs' bound on a search request's wait.
  logic [LogWidth+1:0] ready_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
    end else if (latch_i) begin
      ready_wait_q <= '0;
    end else if (!log_ready_o) begin
      ready_wait_q <= ready_wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // Boundary from the burst's log
  // ===========================================================================
  // The newest entry of the burst's log with log_gain_q + H < 0, for the
  // assertions below and the proofs
  logic [GainLogDepth-1:0] log_deep;
  logic                    expect_overdrive_valid;
  logic [   TimeWidth-1:0] expect_overdrive_index;

  always_comb begin
    expect_overdrive_valid = 1'b0;
    expect_overdrive_index = '0;
    for (int entry = GainLogDepth - 1; entry >= 0; entry--) begin
      log_deep[entry] = int'(log_gain_q[entry]) + int'(headroom_q) < 0;
      if (log_valid[entry] && log_deep[entry]) begin
        expect_overdrive_valid = 1'b1;
        expect_overdrive_index = log_index_q[entry];
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      dch_ready_bound : assert (ready_wait_q <= (LogWidth + 2)'(GainLogDepth + 3));
      dch_pick_wait : assert (!pick_scale_q || (ready_wait_q == '0 && scaled_q));
      dch_pick_product_wait : assert (!pick_product_q || (ready_wait_q == 1 && scaled_q));
      dch_pending : assert (!period_pending_q || pick_scale_q);
      dch_select_range : assert (!period_busy_q || period_select_q < LogWidth'(GainLogDepth));
      dch_busy_wait :
      assert (!period_busy_q ||
              ready_wait_q == (LogWidth + 2)'(period_select_q) + (LogWidth + 2)'(scaled_q));
      dch_operand_wait :
      assert (!period_operand_valid_q ||
              ready_wait_q == (LogWidth + 2)'(period_operand_select_q) + 1'b1 +
                              (LogWidth + 2)'(scaled_q));
      dch_product_wait :
      assert (!period_product_valid_q ||
              ready_wait_q == (LogWidth + 2)'(period_product_select_q) + 2'd2 +
                              (LogWidth + 2)'(scaled_q));
      dch_headroom :
      assert (!searching_i ||
              (int'(headroom_q) * 8 <= 3 * (176 - int'(agc_target_i)) + 4 &&
               3 * (176 - int'(agc_target_i)) + 4 < int'(headroom_q) * 8 + 8));
      // The proofs keep no order of the entries, so they check the boundary
      // only where it does not rest on the log being a prefix. The select
      // holds one deep entry and no newer entry of the log is deep.
      dch_overdrive_single : assert ((overdrive_select_q & (overdrive_select_q - 1'b1)) == '0);
      dch_overdrive_deep : assert (!searching_i || (overdrive_select_q & ~log_deep) == '0);
      dch_overdrive_newer :
      assert (!searching_i ||
              (log_valid_q & log_deep & (overdrive_select_q - 1'b1) & ~overdrive_select_q) == '0);
      dch_overdrive_newest :
      assert (!searching_i || !overdrive_valid_o ||
              (expect_overdrive_valid && overdrive_index_o == expect_overdrive_index));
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
      latch_i && (step_logged || steps_q[0].valid) &&
      reached(
      newest_step + BurstLead, limit_peak_i
  ) |=> log_valid_q[0] && (log_index_q[0] == $past(
      newest_step
  )));

  a_log_ready_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_wait_q <= (LogWidth + 2)'(GainLogDepth + 3));

  // The multipliers serve the pick and the periods in turn
  a_pick_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_scale_q |-> !period_busy_q && !period_operand_valid_q && !period_product_valid_q);

  // Periods of a scaled pick start one cycle later
  a_scaled_periods :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      period_busy_q && period_select_q == '0 |-> ready_wait_q == (LogWidth + 2)'(scaled_q));

  // H is the floor of (3 (176 - TARGET) + 4) / 8
  a_headroom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      searching_i |-> int'(headroom_q) * 8 <= 3 * (176 - int'(agc_target_i)) + 4 &&
                      3 * (176 - int'(agc_target_i)) + 4 < int'(headroom_q) * 8 + 8);

  // The boundary is the newest step of the burst's log more than H dB above
  // the final gain
  logic [GainLogDepth-1:0] overdrive_match;

  for (genvar entry = 0; entry < GainLogDepth; entry++) begin : g_overdrive_match
    assign overdrive_match[entry] = log_valid[entry] && (log_index_q[entry] == overdrive_index_o);
  end

  a_overdrive_in_log :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overdrive_valid_o |-> overdrive_match != '0);

  a_overdrive_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      searching_i |-> overdrive_valid_o == expect_overdrive_valid &&
                      (!expect_overdrive_valid || overdrive_index_o == expect_overdrive_index));

  // The validity of the pick changes only at a latch
  a_pick_valid_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !latch_i |=> $stable(pick_valid_q));

  a_period_idle_latch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_i |-> log_ready_o);
`endif

endmodule
