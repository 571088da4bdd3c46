// =============================================================================
// pcn_listen.sv : cyclic-prefix autocorrelator and peak detection
// =============================================================================

module pcn_listen
  import pcn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        sleep_i,
    input  logic                        clear_i,
    input  logic                        enable_i,
    // verilator lint_off UNUSEDSIGNAL
    input  pcn_cfg_t                    cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [          1:0] listen_ant_i,
    input  logic                        cur_valid_i,
    input  pcn_iq_t                     cur_sample_i,
    input  logic        [TimeWidth-1:0] cur_index_i,
    input  logic                        old_valid_i,
    input  pcn_raw_t                    old_sample_i,
    input  logic                        old_missing_i,
    input  logic        [TimeWidth-1:0] old_index_i,
    input  pcn_iq_t                     old_dc_i,
    // latest gain step from the AGC
    input  logic                        step_valid_i,
    input  logic        [TimeWidth-1:0] step_index_i,
    input  logic signed [          5:0] step_db_i,
    output logic                        detect_valid_o,
    output pcn_detect_t                 detect_o,
    output logic                        pending_o
);

  // ---------------------------------------------------------------------------
  // Word widths
  // ---------------------------------------------------------------------------
  localparam int Window = CpLen;
  localparam int CorrShift = 14;
  localparam int Lag = FftSize;
  localparam int PtrWidth = $clog2(Window);
  localparam int FillWidth = PtrWidth + 1;
  localparam int DiffWidth = SampleWidth + 1;
  localparam int CoefWidth = $bits(pcn_iq_corr_t) / 2;
  localparam int OldProdWidth = CoefWidth + DiffWidth;
  localparam int CurProdWidth = CoefWidth + SampleWidth;
  localparam int CorrWidth = OldProdWidth + 1 - CorrShift;
  localparam int CurCorrWidth = CurProdWidth + 1 - CorrShift;
  localparam int MulWidth = 2 * SampleWidth;
  localparam int TermWidth = 32;
  localparam int HistWidth = 3 * TermWidth;
  localparam int SumWidth = TermWidth + PtrWidth;
  localparam int ShiftWidth = $clog2(SumWidth);
  localparam int PnWidth = 15;
  localparam int GnWidth = PnWidth + 2;
  localparam int SquareWidth = 2 * GnWidth;
  localparam int AWidth = SquareWidth;
  localparam int BWidth = 2 * PnWidth;
  localparam int T2Width = 32;
  localparam int T2BWidth = T2Width + BWidth;
  localparam int CrossWidth = AWidth + BWidth;
  localparam int AHalf = (AWidth + 1) / 2;
  localparam int BHalf = BWidth / 2;
  localparam int T2Half = T2Width / 2;
  localparam int QuotWidth = 32;
  localparam int RootWidth = QuotWidth / 2;
  localparam int RemWidth = BWidth;
  localparam int RootRemWidth = RootWidth + 2;
  localparam int HoldWidth = 8;
  localparam int MetricWidth = 16;
  localparam int StepSlots = 16;
  localparam int AgeWidth = TimeWidth;
  localparam int StepKeep = 8;
  localparam int StepAhead = 64;
  localparam int StepDbWidth = 6;
  localparam int SpanDbWidth = StepDbWidth + $clog2(StepSlots);
  localparam int ScaleWidth = 20;
  localparam int ScaleHalf = ScaleWidth / 2;
  localparam int PartWidth = CorrWidth + ScaleHalf + 1;
  localparam int ScaledWidth = CorrWidth + ScaleWidth + 1;
  localparam int GainShift = 14;
  localparam int ClipAgeWidth = PtrWidth + 1;
  localparam int MagWidth = SampleWidth;
  localparam int RawHigh = 16 * ((1 << (RawWidth - 1)) - 1);
  localparam int RawLow = -16 * (1 << (RawWidth - 1));

  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [MulWidth-1:0] mul_t;

  // ---------------------------------------------------------------------------
  // Index alignment of the current and the delayed sample
  // ---------------------------------------------------------------------------
  logic                     accept;
  logic                     old_held_q;
  pcn_raw_t                 old_held_sample_q;
  logic                     old_held_missing_q;
  logic     [TimeWidth-1:0] old_held_index_q;
  logic                     old_ready_q;
  logic                     cur_held_q;
  pcn_iq_t                  cur_held_sample_q;
  logic                     cur_held_clip_q;
  logic     [TimeWidth-1:0] cur_held_index_q;
  logic     [TimeWidth-1:0] index_gap;
  logic                     both_held;
  logic                     index_match;
  logic                     match;
  logic                     old_arrival;
  logic                     launch;
  logic                     drop_old;
  logic                     drop_cur;

  assign accept      = enable_i && !sleep_i && !clear_i;
  assign old_arrival = old_valid_i && accept;
  assign both_held   = old_held_q && cur_held_q;
  assign index_gap   = cur_held_index_q - old_held_index_q - TimeWidth'(Lag);
  assign index_match = index_gap == '0;
  assign match       = both_held && index_match;

  // A pair waits for the DC difference of its delayed sample
  assign launch      = match && old_ready_q && accept;

  // The partner of a sample that is behind in index never comes, so it goes
  assign drop_old    = both_held && !index_match && !index_gap[TimeWidth-1];
  assign drop_cur    = both_held && !index_match && index_gap[TimeWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_held_q  <= 1'b0;
      old_ready_q <= 1'b0;
      cur_held_q  <= 1'b0;
    end else if (clear_i) begin
      old_held_q  <= 1'b0;
      old_ready_q <= 1'b0;
      cur_held_q  <= 1'b0;
    end else begin
      old_held_q  <= old_arrival || (old_held_q && !launch && !drop_old);
      old_ready_q <= !old_arrival && old_held_q && !launch && !drop_old;
      cur_held_q  <= (cur_valid_i && accept) || (cur_held_q && !launch && !drop_cur);
    end
  end

  // The current sample arrives as 16 r - dc with the DC estimate of its strobe
  // cycle, one cycle before cur_valid_i, so that estimate is kept here to
  // recover 16 r. A sample saturated to 16 bits cannot be recovered and
  // counts as clipped. The delayed sample arrives raw.
  pcn_iq_t                     dc_strobe_q;
  logic signed [DiffWidth-1:0] cur_raw_re;
  logic signed [DiffWidth-1:0] cur_raw_im;
  logic                        cur_clip;
  logic                        old_clip;

  always_ff @(posedge clk_i) begin
    dc_strobe_q <= old_dc_i;
  end

  assign cur_raw_re = DiffWidth'(cur_sample_i.re) + DiffWidth'(dc_strobe_q.re);
  assign cur_raw_im = DiffWidth'(cur_sample_i.im) + DiffWidth'(dc_strobe_q.im);
  assign cur_clip   = raw_limit(cur_raw_re, cur_raw_im) || sample_limit(cur_sample_i);
  assign old_clip   = is_clipped(old_held_sample_q.re) || is_clipped(old_held_sample_q.im);

  always_ff @(posedge clk_i) begin
    if (old_arrival) begin
      old_held_sample_q  <= old_sample_i;
      old_held_missing_q <= old_missing_i;
      old_held_index_q   <= old_index_i;
    end
    if (cur_valid_i && accept) begin
      cur_held_sample_q <= cur_sample_i;
      cur_held_index_q  <= cur_index_i;
      cur_held_clip_q   <= cur_clip;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain steps between the delayed and the current sample
  // ---------------------------------------------------------------------------
  // Every step the AGC records is kept until the current samples are 1,032
  // past it, which leaves eight samples for the last pair that needs it to
  // launch. A pair (t, t - 1024) needs the steps with t - 1024 < index <= t,
  // and the delayed sample is scaled by their sum so that both carry the gain
  // of sample t. Steps are at least 65 samples apart, so no more than 16 are
  // kept. A step counts as ahead only within 64 samples of the current one.
  // The list outlives clear_i, because the pairs after a late PREROLL still
  // reach back to the steps before it.
  logic                          step_seen_q;
  logic        [  TimeWidth-1:0] step_seen_index_q;
  logic                          step_new;
  logic        [  StepSlots-1:0] slot_valid_q;
  logic        [   AgeWidth-1:0] slot_index_q      [StepSlots];
  logic signed [StepDbWidth-1:0] slot_db_q         [StepSlots];
  logic        [  StepSlots-1:0] slot_free;
  logic        [  StepSlots-1:0] slot_take;
  logic        [  StepSlots-1:0] slot_hit;
  logic        [  StepSlots-1:0] slot_expire;
  logic        [   AgeWidth-1:0] slot_age          [StepSlots];
  logic        [   AgeWidth-1:0] slot_arrival_age  [StepSlots];

  assign step_new  = step_valid_i && (!step_seen_q || step_index_i != step_seen_index_q);
  assign slot_free = ~slot_valid_q;

  // lowest free slot
  always_comb begin
    slot_take = '0;
    for (int slot = StepSlots - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) slot_take = StepSlots'(1) << slot;
    end
  end

  for (genvar slot = 0; slot < StepSlots; slot++) begin : g_slot_age
    assign slot_age[slot] = AgeWidth'(cur_held_index_q) - slot_index_q[slot];
    assign slot_arrival_age[slot] = AgeWidth'(cur_index_i) - slot_index_q[slot];
    assign slot_hit[slot] = slot_valid_q[slot] && (slot_age[slot] < AgeWidth'(Lag));
    assign slot_expire[slot] = slot_valid_q[slot] && cur_valid_i
        && (slot_arrival_age[slot] >= AgeWidth'(Lag + StepKeep))
        && (slot_arrival_age[slot] <= AgeWidth'(-StepAhead - 1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_seen_q  <= 1'b0;
      slot_valid_q <= '0;
    end else begin
      if (step_new) begin
        step_seen_q <= 1'b1;
      end
      slot_valid_q <= (slot_valid_q & ~slot_expire)
          | ((step_new && step_db_i != '0) ? slot_take : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_new) begin
      step_seen_index_q <= step_index_i;
    end
    for (int slot = 0; slot < StepSlots; slot++) begin
      if (step_new && slot_take[slot]) begin
        slot_index_q[slot] <= AgeWidth'(step_index_i);
        slot_db_q[slot]    <= step_db_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delayed sample in raw x 16 units, registered before its pair launches
  // ---------------------------------------------------------------------------
  // The DC estimate is taken in the cycle after the delayed sample arrives,
  // which in the top level follows its partner's strobe and update.
  logic signed [DiffWidth-1:0] old_diff_re_q;
  logic signed [DiffWidth-1:0] old_diff_im_q;
  logic signed [DiffWidth-1:0] old_re;
  logic signed [DiffWidth-1:0] old_im;

  assign old_re = DiffWidth'($signed({old_held_sample_q.re, 4'b0000})) - DiffWidth'(old_dc_i.re);
  assign old_im = DiffWidth'($signed({old_held_sample_q.im, 4'b0000})) - DiffWidth'(old_dc_i.im);

  always_ff @(posedge clk_i) begin
    if (old_held_q && !old_ready_q) begin
      old_diff_re_q <= old_re;
      old_diff_im_q <= old_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: I/Q correction products of both samples, steps in the span
  // ---------------------------------------------------------------------------
  logic                            valid_1;
  logic signed  [ SampleWidth-1:0] cur_re_1;
  logic signed  [CurProdWidth-1:0] cur_gain_prod_1;
  logic signed  [CurProdWidth-1:0] cur_phase_prod_1;
  logic signed  [   DiffWidth-1:0] old_re_1;
  logic signed  [OldProdWidth-1:0] old_gain_prod_1;
  logic signed  [OldProdWidth-1:0] old_phase_prod_1;
  logic                            missing_1;
  logic         [   TimeWidth-1:0] index_1;
  logic         [   StepSlots-1:0] hit_1;
  logic                            clip_1;
  logic                            old_clip_1;
  pcn_iq_corr_t                    corr;

  assign corr = cfg_i.iq_corr[listen_ant_i];

  always_ff @(posedge clk_i) begin
    if (launch) begin
      cur_re_1         <= cur_held_sample_q.re;
      cur_gain_prod_1  <= corr.gain * cur_held_sample_q.im;
      cur_phase_prod_1 <= corr.phase * cur_held_sample_q.re;
      old_re_1         <= old_diff_re_q;
      old_gain_prod_1  <= corr.gain * old_diff_im_q;
      old_phase_prod_1 <= corr.phase * old_diff_re_q;
      missing_1        <= old_held_missing_q;
      index_1          <= cur_held_index_q;
      hit_1            <= slot_hit;
      clip_1           <= cur_held_clip_q || old_clip;
      old_clip_1       <= old_clip;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: I/Q correction rounded, gain of the span limited to -32..31 dB
  // ---------------------------------------------------------------------------
  logic                           valid_2;
  pcn_iq_t                        cur_2;
  logic signed [   CorrWidth-1:0] old_re_2;
  logic signed [   CorrWidth-1:0] old_im_2;
  logic        [   TimeWidth-1:0] index_2;
  logic        [  ScaleWidth-1:0] gain_2;
  logic                           clip_2;
  logic                           old_clip_2;
  logic signed [   CorrWidth-1:0] old_im1;
  logic signed [CurCorrWidth-1:0] cur_im1;
  logic signed [ SpanDbWidth-1:0] span_db;
  logic signed [ StepDbWidth-1:0] span_db_limited;
  logic        [  ScaleWidth-1:0] span_gain;

  always_comb begin
    span_db = '0;
    for (int slot = 0; slot < StepSlots; slot++) begin
      if (hit_1[slot]) span_db = span_db + SpanDbWidth'(slot_db_q[slot]);
    end
    if (span_db > SpanDbWidth'(31)) begin
      span_db_limited = StepDbWidth'(31);
    end else if (span_db < -SpanDbWidth'(32)) begin
      span_db_limited = StepDbWidth'(-32);
    end else begin
      span_db_limited = StepDbWidth'(span_db);
    end
  end

  pcn_gain_table u_gain_table (
      .step_db_i(span_db_limited),
      .gain_o   (span_gain)
  );

  assign old_im1 = CorrWidth'(((OldProdWidth + 1)'(old_gain_prod_1) +
                               (OldProdWidth + 1)'(old_phase_prod_1) +
                               (OldProdWidth + 1)'(1 << (CorrShift - 1))) >>> CorrShift);
  assign cur_im1 = CurCorrWidth'(((CurProdWidth + 1)'(cur_gain_prod_1) +
                                  (CurProdWidth + 1)'(cur_phase_prod_1) +
                                  (CurProdWidth + 1)'(1 << (CorrShift - 1))) >>> CorrShift);

  // A delayed sample not written in this run is zero after its DC removal
  always_ff @(posedge clk_i) begin
    if (valid_1) begin
      cur_2.re <= cur_re_1;
      cur_2.im <= saturate_sample(CorrWidth'(cur_im1));
      old_re_2 <= missing_1 ? '0 : CorrWidth'(old_re_1);
      old_im_2 <= missing_1 ? '0 : old_im1;
      index_2 <= index_1;
      gain_2 <= span_gain;
      clip_2 <= clip_1;
      old_clip_2 <= old_clip_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: delayed sample times the low and the high half of the gain
  // ---------------------------------------------------------------------------
  logic                        valid_3;
  pcn_iq_t                     cur_3;
  logic        [TimeWidth-1:0] index_3;
  logic signed [PartWidth-1:0] re_low_3;
  logic signed [PartWidth-1:0] re_high_3;
  logic signed [PartWidth-1:0] im_low_3;
  logic signed [PartWidth-1:0] im_high_3;
  logic                        clip_3;
  logic                        old_clip_3;
  logic signed [  ScaleHalf:0] gain_low;
  logic signed [  ScaleHalf:0] gain_high;

  assign gain_low  = $signed({1'b0, gain_2[ScaleHalf-1:0]});
  assign gain_high = $signed({1'b0, gain_2[ScaleWidth-1:ScaleHalf]});

  always_ff @(posedge clk_i) begin
    if (valid_2) begin
      cur_3      <= cur_2;
      index_3    <= index_2;
      clip_3     <= clip_2;
      old_clip_3 <= old_clip_2;
      re_low_3   <= PartWidth'(old_re_2) * PartWidth'(gain_low);
      re_high_3  <= PartWidth'(old_re_2) * PartWidth'(gain_high);
      im_low_3   <= PartWidth'(old_im_2) * PartWidth'(gain_low);
      im_high_3  <= PartWidth'(old_im_2) * PartWidth'(gain_high);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: scaled delayed sample, rounded half up and saturated, history read
  // ---------------------------------------------------------------------------
  logic                    valid_4;
  pcn_iq_t                 cur_4;
  pcn_iq_t                 old_4;
  logic    [TimeWidth-1:0] index_4;
  logic                    subtract_4;
  logic                    clip_4;
  logic                    old_clip_4;
  logic    [ PtrWidth-1:0] ptr_q;
  logic    [FillWidth-1:0] fill_q;

  always_ff @(posedge clk_i) begin
    if (valid_3) begin
      cur_4      <= cur_3;
      old_4.re   <= scale_sample(re_high_3, re_low_3);
      old_4.im   <= scale_sample(im_high_3, im_low_3);
      index_4    <= index_3;
      subtract_4 <= fill_q == FillWidth'(Window);
      clip_4     <= clip_3;
      old_clip_4 <= old_clip_3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: products, expiring history entry
  // ---------------------------------------------------------------------------
  logic                  valid_5;
  mul_t                  re_re_5;
  mul_t                  im_im_5;
  mul_t                  im_re_5;
  mul_t                  re_im_5;
  mul_t                  cur_re_5;
  mul_t                  cur_im_5;
  mul_t                  old_re_5;
  mul_t                  old_im_5;
  logic  [TimeWidth-1:0] index_5;
  logic                  clip_5;
  logic                  old_clip_5;
  logic  [ MagWidth-1:0] cur_mag_5;
  logic  [ MagWidth-1:0] old_mag_5;
  term_t                 expire_re_5;
  term_t                 expire_im_5;
  logic  [TermWidth-1:0] expire_energy_5;
  logic  [HistWidth-1:0] hist_rdata;

  always_ff @(posedge clk_i) begin
    if (valid_4) begin
      re_re_5 <= cur_4.re * old_4.re;
      im_im_5 <= cur_4.im * old_4.im;
      im_re_5 <= cur_4.im * old_4.re;
      re_im_5 <= cur_4.re * old_4.im;
      cur_re_5 <= cur_4.re * cur_4.re;
      cur_im_5 <= cur_4.im * cur_4.im;
      old_re_5 <= old_4.re * old_4.re;
      old_im_5 <= old_4.im * old_4.im;
      index_5 <= index_4;
      clip_5 <= clip_4;
      old_clip_5 <= old_clip_4;
      {expire_re_5, expire_im_5, expire_energy_5} <= subtract_4 ? hist_rdata : '0;
    end
  end

  // Magnitudes of a pair whose delayed sample clipped
  always_ff @(posedge clk_i) begin
    if (valid_4 && old_clip_4) begin
      cur_mag_5 <= magnitude(cur_4);
      old_mag_5 <= magnitude(old_4);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: correlation term y[t] conj(y[t - 1024]) and half energy
  // ---------------------------------------------------------------------------
  logic                  valid_6;
  term_t                 term_re_6;
  term_t                 term_im_6;
  logic  [TermWidth-1:0] energy_6;
  logic  [TimeWidth-1:0] index_6;
  logic                  clip_6;
  term_t                 expire_re_6;
  term_t                 expire_im_6;
  logic  [TermWidth-1:0] expire_energy_6;
  logic  [  TermWidth:0] energy_sum;
  term_t                 term_re;
  term_t                 term_im;
  logic  [TermWidth-1:0] matched_energy;

  assign energy_sum = (TermWidth + 1)'(cur_re_5) + (TermWidth + 1)'(cur_im_5) +
                      (TermWidth + 1)'(old_re_5) + (TermWidth + 1)'(old_im_5);
  assign matched_energy = TermWidth'(cur_mag_5) * TermWidth'(old_mag_5);
  assign term_re = saturate_term((MulWidth + 1)'(re_re_5) + (MulWidth + 1)'(im_im_5));
  assign term_im = saturate_term((MulWidth + 1)'(im_re_5) - (MulWidth + 1)'(re_im_5));

  // A clipped delayed sample keeps its phase but not its magnitude. Its pair
  // takes the product of the two magnitudes as energy, so that it weighs on
  // the metric as a matched pair would. With the mean of the squares it held
  // down every window that contains it, and the window that sheds it while
  // moving past T0 peaked late.
  always_ff @(posedge clk_i) begin
    if (valid_5) begin
      term_re_6       <= term_re;
      term_im_6       <= term_im;
      energy_6        <= old_clip_5 ? matched_energy : TermWidth'(energy_sum >> 1);
      index_6         <= index_5;
      clip_6          <= clip_5;
      expire_re_6     <= expire_re_5;
      expire_im_6     <= expire_im_5;
      expire_energy_6 <= expire_energy_5;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: history write, recursive sums
  // ---------------------------------------------------------------------------
  logic                 valid_7;
  sum_t                 gamma_re_q;
  sum_t                 gamma_im_q;
  logic [ SumWidth-1:0] phi_q;
  logic [TimeWidth-1:0] index_7;
  logic                 armed_7;
  logic [FillWidth-1:0] fill_next;

  assign fill_next = (fill_q == FillWidth'(Window)) ? fill_q : fill_q + 1'b1;

  // Pairs since the last clipped one, held at 256 when there is none in the
  // sums, so a clip flag covers exactly the pairs of Gamma
  logic [ClipAgeWidth-1:0] clip_age_q;
  logic [ClipAgeWidth-1:0] clip_age_next;
  logic                    clip_7;

  always_comb begin
    if (clip_6) begin
      clip_age_next = '0;
    end else if (clip_age_q == ClipAgeWidth'(Window)) begin
      clip_age_next = clip_age_q;
    end else begin
      clip_age_next = clip_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_age_q <= ClipAgeWidth'(Window);
    end else if (clear_i) begin
      clip_age_q <= ClipAgeWidth'(Window);
    end else if (valid_6) begin
      clip_age_q <= clip_age_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gamma_re_q <= '0;
      gamma_im_q <= '0;
      phi_q      <= '0;
      ptr_q      <= '0;
      fill_q     <= '0;
    end else if (clear_i) begin
      gamma_re_q <= '0;
      gamma_im_q <= '0;
      phi_q      <= '0;
      fill_q     <= '0;
    end else if (valid_6) begin
      gamma_re_q <= gamma_re_q + SumWidth'(term_re_6) - SumWidth'(expire_re_6);
      gamma_im_q <= gamma_im_q + SumWidth'(term_im_6) - SumWidth'(expire_im_6);
      phi_q      <= phi_q + SumWidth'(energy_6) - SumWidth'(expire_energy_6);
      ptr_q      <= ptr_q + 1'b1;
      fill_q     <= fill_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_6) begin
      index_7 <= index_6;
      armed_7 <= fill_next == FillWidth'(Window);
      clip_7  <= clip_age_next != ClipAgeWidth'(Window);
    end
  end

  // One launch every four cycles at most, so the read in stage 1 and the
  // write in stage 4 never meet on the single port
  pcn_ram_sp #(
      .Depth(Window),
      .Width(HistWidth)
  ) u_history (
      .clk_i   (clk_i),
      .sleep_i (sleep_i),
      .enable_i(valid_3 || valid_6),
      .write_i (valid_6),
      .addr_i  (ptr_q),
      .wdata_i ({term_re_6, term_im_6, energy_6}),
      .rdata_o (hist_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 8: common shift of Gamma and Phi to a 15-bit Phi
  // ---------------------------------------------------------------------------
  logic                         valid_8;
  logic signed [   GnWidth-1:0] gn_re_8;
  logic signed [   GnWidth-1:0] gn_im_8;
  logic        [   PnWidth-1:0] pn_8;
  logic        [ TimeWidth-1:0] index_8;
  logic                         armed_8;
  logic                         clip_8;
  logic        [ShiftWidth-1:0] shift;
  sum_t                         gamma_re_shifted;
  sum_t                         gamma_im_shifted;

  always_comb begin
    shift = '0;
    for (int bit_index = PnWidth; bit_index < SumWidth; bit_index++) begin
      if (phi_q[bit_index]) shift = ShiftWidth'(bit_index - PnWidth + 1);
    end
  end

  assign gamma_re_shifted = gamma_re_q >>> shift;
  assign gamma_im_shifted = gamma_im_q >>> shift;

  always_ff @(posedge clk_i) begin
    if (valid_7) begin
      gn_re_8 <= gamma_re_shifted[GnWidth-1:0];
      gn_im_8 <= gamma_im_shifted[GnWidth-1:0];
      pn_8    <= PnWidth'(phi_q >> shift);
      index_8 <= index_7;
      armed_8 <= armed_7;
      clip_8  <= clip_7;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: squares
  // ---------------------------------------------------------------------------
  logic                          valid_9;
  logic signed [SquareWidth-1:0] gn_re_square_9;
  logic signed [SquareWidth-1:0] gn_im_square_9;
  logic        [     BWidth-1:0] b_9;
  logic        [  TimeWidth-1:0] index_9;
  logic                          armed_9;
  logic signed [    GnWidth-1:0] gn_re_9;
  logic signed [    GnWidth-1:0] gn_im_9;
  logic                          clip_9;

  // Gamma and the clip flag stop here rather than follow the sample to stage
  // 12. Pairs launch four cycles apart, so stage 9 still holds the sample
  // that stage 12 decides on.
  always_ff @(posedge clk_i) begin
    if (valid_8) begin
      gn_re_square_9 <= gn_re_8 * gn_re_8;
      gn_im_square_9 <= gn_im_8 * gn_im_8;
      b_9            <= pn_8 * pn_8;
      index_9        <= index_8;
      armed_9        <= armed_8;
      gn_re_9        <= gn_re_8;
      gn_im_9        <= gn_im_8;
      clip_9         <= clip_8;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: |Gamma|^2, THRESH^2 x Phi^2 partial products
  // ---------------------------------------------------------------------------
  logic                    valid_10;
  logic [      AWidth-1:0] a_10;
  logic [      BWidth-1:0] b_10;
  logic [   TimeWidth-1:0] index_10;
  logic                    armed_10;
  logic [     T2Width-1:0] thresh_square_q;
  logic [T2Half+BHalf-1:0] t2b_high_high_10;
  logic [T2Half+BHalf-1:0] t2b_high_low_10;
  logic [T2Half+BHalf-1:0] t2b_low_high_10;
  logic [T2Half+BHalf-1:0] t2b_low_low_10;

  always_ff @(posedge clk_i) begin
    thresh_square_q <= cfg_i.listen_thresh * cfg_i.listen_thresh;
  end

  always_ff @(posedge clk_i) begin
    if (valid_9) begin
      a_10             <= AWidth'(unsigned'(gn_re_square_9)) + AWidth'(unsigned'(gn_im_square_9));
      b_10             <= b_9;
      index_10         <= index_9;
      armed_10         <= armed_9;
      t2b_high_high_10 <= thresh_square_q[T2Width-1:T2Half] * b_9[BWidth-1:BHalf];
      t2b_high_low_10  <= thresh_square_q[T2Width-1:T2Half] * b_9[BHalf-1:0];
      t2b_low_high_10  <= thresh_square_q[T2Half-1:0] * b_9[BWidth-1:BHalf];
      t2b_low_low_10   <= thresh_square_q[T2Half-1:0] * b_9[BHalf-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 11: THRESH^2 x Phi^2, cross products against the peak
  // ---------------------------------------------------------------------------
  logic                   valid_11;
  logic [     AWidth-1:0] a_11;
  logic [     BWidth-1:0] b_11;
  logic [  TimeWidth-1:0] index_11;
  logic                   armed_11;
  logic [   T2BWidth-1:0] t2b_11;
  logic [     AWidth-1:0] peak_a_q;
  logic [     BWidth-1:0] peak_b_q;
  logic [AHalf+BHalf-1:0] new_parts_11 [4];
  logic [AHalf+BHalf-1:0] peak_parts_11[4];

  always_ff @(posedge clk_i) begin
    if (valid_10) begin
      a_11 <= a_10;
      b_11 <= b_10;
      index_11 <= index_10;
      armed_11 <= armed_10;
      t2b_11   <= (T2BWidth'(t2b_high_high_10) << (T2Half + BHalf)) +
                 (T2BWidth'(t2b_high_low_10) << T2Half) +
                 (T2BWidth'(t2b_low_high_10) << BHalf) + T2BWidth'(t2b_low_low_10);
      new_parts_11[0] <= a_10[AWidth-1:AHalf] * peak_b_q[BWidth-1:BHalf];
      new_parts_11[1] <= a_10[AWidth-1:AHalf] * peak_b_q[BHalf-1:0];
      new_parts_11[2] <= a_10[AHalf-1:0] * peak_b_q[BWidth-1:BHalf];
      new_parts_11[3] <= a_10[AHalf-1:0] * peak_b_q[BHalf-1:0];
      peak_parts_11[0] <= peak_a_q[AWidth-1:AHalf] * b_10[BWidth-1:BHalf];
      peak_parts_11[1] <= peak_a_q[AWidth-1:AHalf] * b_10[BHalf-1:0];
      peak_parts_11[2] <= peak_a_q[AHalf-1:0] * b_10[BWidth-1:BHalf];
      peak_parts_11[3] <= peak_a_q[AHalf-1:0] * b_10[BHalf-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 12: threshold test, cross sums
  // ---------------------------------------------------------------------------
  logic                  valid_12;
  logic [    AWidth-1:0] a_12;
  logic [    BWidth-1:0] b_12;
  logic [ TimeWidth-1:0] index_12;
  logic                  armed_12;
  logic                  above_12;
  logic [CrossWidth-1:0] new_cross_12;
  logic [CrossWidth-1:0] peak_cross_12;

  always_ff @(posedge clk_i) begin
    if (valid_11) begin
      a_12          <= a_11;
      b_12          <= b_11;
      index_12      <= index_11;
      armed_12      <= armed_11;
      above_12      <= {a_11, 32'b0} > (AWidth + 32)'(t2b_11);
      new_cross_12  <= join_parts(new_parts_11);
      peak_cross_12 <= join_parts(peak_parts_11);
    end
  end

  // ---------------------------------------------------------------------------
  // Peak metric state
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    METRIC_IDLE,
    METRIC_DIVIDE,
    METRIC_ROOT
  } metric_state_e;

  metric_state_e                    metric_state_q;
  logic                             metric_done_q;
  logic          [             4:0] metric_count_q;
  logic          [    RemWidth-1:0] remainder_q;
  logic          [   QuotWidth-1:0] quotient_q;
  logic          [RootRemWidth-1:0] root_rem_q;
  logic          [   RootWidth-1:0] root_q;
  logic          [ MetricWidth-1:0] metric_q;
  logic          [      RemWidth:0] remainder_shifted;
  logic                             quotient_bit;
  logic          [RootRemWidth+1:0] root_rem_shifted;
  logic          [RootRemWidth+1:0] root_trial;
  logic                             root_bit;

  // ---------------------------------------------------------------------------
  // Stage 13: peak tracking
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PEAK_IDLE,
    PEAK_CANDIDATE,
    PEAK_CONFIRMED
  } peak_state_e;

  peak_state_e                 state_q;
  logic        [HoldWidth-1:0] hold_count_q;
  logic        [TimeWidth-1:0] peak_index_q;
  logic                        report_q;
  logic                        greater;
  logic                        decide;
  logic                        take;
  logic                        confirm;
  logic        [  HoldWidth:0] hold_next;

  // A confirmed peak keeps its registers until its metric is reported
  assign decide    = valid_12 && armed_12 && !report_q;
  assign greater   = new_cross_12 > peak_cross_12;
  assign hold_next = (HoldWidth + 1)'(hold_count_q) + 1'b1;

  always_comb begin
    take    = 1'b0;
    confirm = 1'b0;
    if (decide) begin
      unique case (state_q)
        PEAK_IDLE: take = above_12;
        PEAK_CANDIDATE: begin
          take    = greater;
          confirm = !greater && (hold_next >= (HoldWidth + 1)'(cfg_i.holdoff));
        end
        default:   take = above_12 && greater;
      endcase
      if (take && cfg_i.holdoff == '0) confirm = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PEAK_IDLE;
      hold_count_q <= '0;
      report_q     <= 1'b0;
    end else if (clear_i) begin
      state_q      <= PEAK_IDLE;
      hold_count_q <= '0;
      report_q     <= 1'b0;
    end else begin
      if (confirm) begin
        state_q  <= PEAK_CONFIRMED;
        report_q <= 1'b1;
      end else if (take) begin
        state_q <= PEAK_CANDIDATE;
      end else if (valid_12 && state_q == PEAK_CONFIRMED && !above_12) begin
        state_q <= PEAK_IDLE;
      end

      if (take) begin
        hold_count_q <= '0;
      end else if (decide && state_q == PEAK_CANDIDATE) begin
        hold_count_q <= HoldWidth'(hold_next);
      end

      if (report_q && metric_done_q) begin
        report_q <= 1'b0;
      end
    end
  end

  logic signed [GnWidth-1:0] peak_gamma_re_q;
  logic signed [GnWidth-1:0] peak_gamma_im_q;
  logic                      peak_clip_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      peak_a_q        <= a_12;
      peak_b_q        <= b_12;
      peak_index_q    <= index_12;
      peak_gamma_re_q <= gn_re_9;
      peak_gamma_im_q <= gn_im_9;
      peak_clip_q     <= clip_9;
    end
  end

  // ---------------------------------------------------------------------------
  // Peak metric: quotient A x 2^32 / B by shift and subtract, then its root
  // ---------------------------------------------------------------------------
  assign remainder_shifted = {remainder_q, 1'b0};
  assign quotient_bit      = remainder_shifted >= (RemWidth + 1)'(peak_b_q);
  assign root_rem_shifted  = {root_rem_q, quotient_q[QuotWidth-1-:2]};
  assign root_trial        = (RootRemWidth + 2)'({root_q, 2'b01});
  assign root_bit          = root_rem_shifted >= root_trial;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_state_q <= METRIC_IDLE;
      metric_done_q  <= 1'b0;
      metric_count_q <= '0;
    end else if (clear_i) begin
      metric_state_q <= METRIC_IDLE;
      metric_done_q  <= 1'b0;
    end else if (take) begin
      metric_done_q  <= a_12 >= AWidth'(b_12);
      metric_state_q <= (a_12 >= AWidth'(b_12)) ? METRIC_IDLE : METRIC_DIVIDE;
      metric_count_q <= 5'(QuotWidth - 1);
    end else begin
      unique case (metric_state_q)
        METRIC_DIVIDE: begin
          metric_count_q <= metric_count_q - 1'b1;
          if (metric_count_q == '0) begin
            metric_state_q <= METRIC_ROOT;
            metric_count_q <= 5'(RootWidth - 1);
          end
        end
        METRIC_ROOT: begin
          metric_count_q <= metric_count_q - 1'b1;
          if (metric_count_q == '0) begin
            metric_state_q <= METRIC_IDLE;
            metric_done_q  <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      remainder_q <= RemWidth'(a_12);
      quotient_q  <= '0;
      root_rem_q  <= '0;
      root_q      <= '0;
      metric_q    <= '1;
    end else begin
      unique case (metric_state_q)
        METRIC_DIVIDE: begin
          remainder_q <= RemWidth'(quotient_bit ? remainder_shifted - (RemWidth + 1)'(peak_b_q) :
                                                  remainder_shifted);
          quotient_q <= {quotient_q[QuotWidth-2:0], quotient_bit};
        end
        METRIC_ROOT: begin
          root_rem_q <= RootRemWidth'(root_bit ? root_rem_shifted - root_trial : root_rem_shifted);
          root_q     <= {root_q[RootWidth-2:0], root_bit};
          quotient_q <= {quotient_q[QuotWidth-3:0], 2'b00};
          if (metric_count_q == '0) metric_q <= {root_q[RootWidth-2:0], root_bit};
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_valid_o <= 1'b0;
    end else begin
      detect_valid_o <= report_q && metric_done_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_q && metric_done_q) begin
      detect_o.peak_index  <= peak_index_q;
      detect_o.peak_metric <= metric_q;
      detect_o.gamma_re    <= peak_gamma_re_q;
      detect_o.gamma_im    <= peak_gamma_im_q;
      detect_o.cp_clip     <= peak_clip_q;
    end
  end

  assign pending_o = (state_q == PEAK_CANDIDATE) || report_q || detect_valid_o;

  // ---------------------------------------------------------------------------
  // Valid pipeline, cleared with the sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      {valid_1, valid_2, valid_3, valid_4, valid_5, valid_6, valid_7, valid_8, valid_9, valid_10,
       valid_11, valid_12} <= '0;
    end else if (clear_i) begin
      {valid_1, valid_2, valid_3, valid_4, valid_5, valid_6, valid_7, valid_8, valid_9, valid_10,
       valid_11, valid_12} <= '0;
    end else begin
      {valid_1, valid_2, valid_3, valid_4, valid_5, valid_6, valid_7, valid_8, valid_9, valid_10,
       valid_11, valid_12} <= {
        launch,
        valid_1,
        valid_2,
        valid_3,
        valid_4,
        valid_5,
        valid_6,
        valid_7,
        valid_8,
        valid_9,
        valid_10,
        valid_11
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // (d x g + 2^13) >> 14 from the two partial products, saturated to 16 bits
  function automatic logic signed [SampleWidth-1:0] scale_sample(logic signed [PartWidth-1:0] high,
                                                                 logic signed [PartWidth-1:0] low);
    logic signed [ScaledWidth-1:0] total;
    total = (ScaledWidth'(high) <<< ScaleHalf) + ScaledWidth'(low)
        + ScaledWidth'(1 << (GainShift - 1));
    total = total >>> GainShift;
    if (total > ScaledWidth'(32767)) return 16'sh7FFF;
    if (total < -ScaledWidth'(32768)) return 16'sh8000;
    return total[SampleWidth-1:0];
  endfunction

  function automatic logic signed [SampleWidth-1:0] saturate_sample(
      logic signed [CorrWidth-1:0] value);
    if (value > CorrWidth'(32767)) return 16'sh7FFF;
    if (value < -CorrWidth'(32768)) return 16'sh8000;
    return value[SampleWidth-1:0];
  endfunction

  // Upper chords of |x|, at most 3.2 % high from L = 1024
  // A magnitude that reads low lets a clipped pair exceed |p| <= e + 1/2, and
  // a correlated stretch stuck at full scale then breaks |Gamma| <= Phi + 128.
  // Both fractions are therefore rounded up.
  function automatic logic [MagWidth-1:0] magnitude(pcn_iq_t value);
    logic [MagWidth-1:0] re_abs;
    logic [MagWidth-1:0] im_abs;
    logic [MagWidth-1:0] larger;
    logic [MagWidth-1:0] smaller;
    logic [MagWidth-1:0] near_axis;
    logic [MagWidth+5:0] near_diag;
    re_abs    = value.re[SampleWidth-1] ? MagWidth'(-value.re) : MagWidth'(value.re);
    im_abs    = value.im[SampleWidth-1] ? MagWidth'(-value.im) : MagWidth'(value.im);
    larger    = (re_abs > im_abs) ? re_abs : im_abs;
    smaller   = (re_abs > im_abs) ? im_abs : re_abs;
    // L + S/4 and 27/32 L + 19/32 S
    near_axis = larger + MagWidth'(((MagWidth + 1)'(smaller) + (MagWidth + 1)'(3)) >> 2);
    near_diag = ((MagWidth + 6)'(27) * (MagWidth + 6)'(larger) +
                 (MagWidth + 6)'(19) * (MagWidth + 6)'(smaller) + (MagWidth + 6)'(31)) >> 5;
    return (near_diag > (MagWidth + 6)'(near_axis)) ? MagWidth'(near_diag) : near_axis;
  endfunction

  function automatic logic is_clipped(logic signed [RawWidth-1:0] value);
    return (value == {1'b1, {(RawWidth - 1) {1'b0}}}) || (value == {1'b0, {(RawWidth - 1) {1'b1}}});
  endfunction

  // Either part at -2048 or +2047, in raw x 16 units
  function automatic logic raw_limit(logic signed [DiffWidth-1:0] re,
                                     logic signed [DiffWidth-1:0] im);
    return (re == DiffWidth'(RawLow)) || (re == DiffWidth'(RawHigh))
        || (im == DiffWidth'(RawLow)) || (im == DiffWidth'(RawHigh));
  endfunction

  function automatic logic sample_limit(pcn_iq_t value);
    localparam logic signed [SampleWidth-1:0] Low = {1'b1, {(SampleWidth - 1) {1'b0}}};
    localparam logic signed [SampleWidth-1:0] High = {1'b0, {(SampleWidth - 1) {1'b1}}};
    return (value.re == Low) || (value.re == High) || (value.im == Low) || (value.im == High);
  endfunction

  function automatic logic [SquareWidth-1:0] square(logic signed [GnWidth-1:0] value);
    logic signed [SquareWidth-1:0] wide;
    wide = SquareWidth'(value);
    return unsigned'(wide * wide);
  endfunction

  function automatic term_t saturate_term(logic signed [MulWidth:0] value);
    if (value[MulWidth] != value[MulWidth-1]) begin
      return {value[MulWidth], {(TermWidth - 1) {!value[MulWidth]}}};
    end
    return value[TermWidth-1:0];
  endfunction

  function automatic logic [CrossWidth-1:0] join_parts(logic [AHalf+BHalf-1:0] parts[4]);
    return (CrossWidth'(parts[0]) << (AHalf + BHalf)) + (CrossWidth'(parts[1]) << AHalf) +
           (CrossWidth'(parts[2]) << BHalf) + CrossWidth'(parts[3]);
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [AWidth-1:0] magnitude_9;

  assign magnitude_9 = AWidth'(square(gn_re_9)) + AWidth'(square(gn_im_9));

  launch_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |=> !launch [* 3]);

  // Every pair has |p| <= e + 1/2
  localparam int SquareSumWidth = 2 * SumWidth + 2;

  logic signed [SquareSumWidth-1:0] gamma_square;
  logic        [SquareSumWidth-1:0] phi_bound;

  assign gamma_square = SquareSumWidth'(gamma_re_q) * SquareSumWidth'(gamma_re_q) +
      SquareSumWidth'(gamma_im_q) * SquareSumWidth'(gamma_im_q);
  assign phi_bound = SquareSumWidth'(phi_q) + SquareSumWidth'(Window / 2);

  gamma_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_7 |-> unsigned'(gamma_square) <= phi_bound * phi_bound);

  // |Gamma| <= Phi + 128 keeps the shifted Gamma within 17 bits
  gamma_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_7 |-> gamma_re_shifted == SumWidth'($signed(
      gamma_re_shifted[GnWidth-1:0]
  )) && gamma_im_shifted == SumWidth'($signed(
      gamma_im_shifted[GnWidth-1:0]
  )));

  no_launch_asleep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(launch && sleep_i));

  step_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_new && step_db_i != '0 |-> slot_free != '0);

  // Stage 9 holds the Gamma of the sample decided in stage 12
  gamma_of_decision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_12 |-> a_12 == magnitude_9);

  // A clipped pair flags the next 256 sums and no others
  clip_flag_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_6 && clip_6 |=> clip_7);

  clip_flag_clear_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_6 && !clip_6 && clip_age_q >= ClipAgeWidth'(Window - 1) |=> !clip_7);

  // The record carries the correlation and clip flag of its own peak
  detect_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      detect_valid_o |-> detect_o.peak_index == peak_index_q
          && detect_o.gamma_re == peak_gamma_re_q && detect_o.gamma_im == peak_gamma_im_q
          && detect_o.cp_clip == peak_clip_q);
`endif

endmodule
