// =============================================================================
// pcn_track_loop.sv : tracking loop state, NCO update and prediction
// =============================================================================

module pcn_track_loop
  import pcn_pkg::*;
#(
    parameter type nco_t  = pcn_nco_upd_t,
    parameter type pred_t = pcn_pred_upd_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           meas_valid_i,
    input  logic signed   [AngleWidth-1:0] meas_theta_i,
    input  logic signed   [AngleWidth-1:0] meas_alpha_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the index, lost flag, serial, gains and NSYM are read
    input  pcn_sym_desc_t                  meas_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           nco_valid_o,
    output nco_t                           nco_o,
    output logic                           pred_valid_o,
    output pred_t                          pred_o
);

  localparam int DistanceWidth = NsymWidth + 1;
  localparam int GainShiftWidth = 4;
  localparam int AngleToPhase = PhaseWidth - AngleWidth;
  localparam int SlopeExtra = 8;
  localparam int SlopeSumWidth = AngleWidth + 1;
  localparam int HalfWidth = AngleWidth;
  localparam int FreqGain = 52429;
  localparam int FreqGainWidth = 17;
  localparam int FreqProductWidth = HalfWidth + FreqGainWidth;
  localparam int FreqShift = 26;
  localparam int FreqSumWidth = FreqProductWidth + HalfWidth;
  localparam int DeltaWidth = PhaseWidth + 1;
  localparam int WindowWidth = DeltaWidth + 10;
  localparam int FftShift = 10;
  localparam int PrefixShift = 8;
  localparam int RoundWidth = PhaseWidth + 1;

  localparam logic [NsymWidth-1:0] FirstDataIndex = NsymWidth'(1);
  localparam logic [DistanceWidth-1:0] NextLead = DistanceWidth'(1);
  localparam logic [DistanceWidth-1:0] PredDistance = DistanceWidth'(2);
  localparam logic [NsymWidth-1:0] PredLead = NsymWidth'(2);
  localparam logic [NsymWidth-1:0] NcoLead = NsymWidth'(3);
  localparam logic signed [RoundWidth-1:0] SlopeHalf = RoundWidth'(1 << (SlopeExtra - 1));
  localparam logic signed [FreqGainWidth-1:0] FreqGainNeg = -FreqGainWidth'(FreqGain);
  localparam logic [FreqProductWidth-1:0] FreqGainWide = FreqProductWidth'(FreqGain);
  localparam logic signed [FreqSumWidth-1:0] FreqCeil = FreqSumWidth'((1 << FreqShift) - 1);
  localparam logic signed [AngleWidth-1:0] AngleZero = '0;
  localparam logic signed [AngleWidth-1:0] AngleMax = {1'b0, {(AngleWidth - 1) {1'b1}}};
  localparam logic signed [AngleWidth-1:0] AngleMin = {1'b1, {(AngleWidth - 1) {1'b0}}};

  typedef logic signed [PhaseWidth-1:0] word_t;

  // Four steps from the measurement to the updates. The terms of the
  // innovation and of a lost symbol's prediction are prepared after the
  // previous symbol, so that the updates leave while the back end is still
  // clocked at the end of a burst.
  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_UPDATE,
    STEP_PREDICT,
    STEP_SEND,
    PREP_DELTA,
    PREP_HALF,
    PREP_WINDOW,
    PREP_SUM,
    PREP_LOST
  } step_e;

  step_e                      step_q;

  // ---------------------------------------------------------------------------
  // Symbol
  // ---------------------------------------------------------------------------
  logic  [     NsymWidth-1:0] index_q;
  logic  [     NsymWidth-1:0] nsym_q;
  logic                       lost_q;
  logic  [GainShiftWidth-1:0] kp_q;
  logic  [GainShiftWidth-1:0] ki_q;
  logic  [   SerialWidth-1:0] serial_q;
  logic                       adjacent_q;
  logic                       restart;
  logic                       adjacent;

  // The training symbol has no pilots, so the state restarts with data
  // symbol 1 of each burst and whenever the serial moves on.
  assign restart = (meas_desc_i.index == FirstDataIndex) || (meas_desc_i.ctx.serial != serial_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q   <= '0;
      index_q    <= '0;
      nsym_q     <= '0;
      lost_q     <= 1'b0;
      adjacent_q <= 1'b0;
      kp_q       <= '0;
      ki_q       <= '0;
    end else if (meas_valid_i) begin
      serial_q   <= meas_desc_i.ctx.serial;
      index_q    <= meas_desc_i.index;
      nsym_q     <= meas_desc_i.ctx.nsym;
      lost_q     <= meas_desc_i.lost;
      adjacent_q <= adjacent;
      kp_q       <= meas_desc_i.ctx.loop_kp_shift;
      ki_q       <= meas_desc_i.ctx.loop_ki_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
    end else begin
      unique case (step_q)
        STEP_IDLE:    step_q <= meas_valid_i ? STEP_UPDATE : STEP_IDLE;
        STEP_UPDATE:  step_q <= STEP_PREDICT;
        STEP_PREDICT: step_q <= STEP_SEND;
        STEP_SEND:    step_q <= PREP_DELTA;
        PREP_DELTA:   step_q <= PREP_HALF;
        PREP_HALF:    step_q <= PREP_WINDOW;
        PREP_WINDOW:  step_q <= PREP_SUM;
        PREP_SUM:     step_q <= PREP_LOST;
        PREP_LOST:    step_q <= STEP_IDLE;
        default:      step_q <= STEP_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  // psi_q and omega_q are the phase (2^-32 turns) and its rate per symbol,
  // slope_q and rate_q the slope (2^-28 turns per subcarrier) and its rate,
  // all taken at symbol base_q. Between symbols, with m the next symbol,
  // freq_q is the NCO loop frequency of window m + 2, window_q holds the
  // phase A that the loop frequency adds to windows m, m + 1 and m + 2, and
  // sent_*_q the predictions sent for symbols m and m + 1.
  word_t                              psi_q;
  word_t                              omega_q;
  word_t                              slope_q;
  word_t                              rate_q;
  logic        [       NsymWidth-1:0] base_q;
  logic                               measured_q;
  logic                               weighted_q;
  word_t                              freq_q;
  word_t                              freq_prev_q;
  word_t                              window_q           [3];
  logic signed [      AngleWidth-1:0] sent_phase_q       [2];
  logic signed [      AngleWidth-1:0] sent_slope_q       [2];

  // Prepared for symbol m: the state carried to m, the predicted phase
  // th_cur(m), and the prediction for m + 2 that a lost symbol sends.
  word_t                              ready_phase_q;
  word_t                              ready_slope_q;
  word_t                              ready_cur_q;
  word_t                              ready_lost_phase_q;
  word_t                              ready_lost_slope_q;

  // Working registers
  word_t                              error_phase_q;
  word_t                              error_slope_q;
  logic signed [FreqProductWidth-1:0] freq_high_q;
  logic        [FreqProductWidth-1:0] freq_low_q;
  word_t                              pred_phase_q;
  word_t                              pred_slope_q;
  logic        [   DistanceWidth-1:0] distance_q;
  word_t                              product_phase_q;
  word_t                              product_slope_q;
  logic signed [      DeltaWidth-1:0] freq_delta_q;
  word_t                              advance_q;
  word_t                              half_q;

  logic        [      AngleWidth-1:0] meas_phase;
  logic signed [   SlopeSumWidth-1:0] meas_slope;
  word_t                              cur_phase;
  word_t                              cur_slope;
  logic        [   DistanceWidth-1:0] distance_pred;
  logic signed [     DistanceWidth:0] multiplier;
  logic signed [    FreqSumWidth-1:0] freq_sum;
  word_t                              freq_next;
  logic signed [      RoundWidth-1:0] pred_slope_round;
  logic signed [      AngleWidth-1:0] pred_phase;
  logic signed [      AngleWidth-1:0] pred_slope;

  function automatic logic signed [AngleWidth-1:0] saturate(logic signed [RoundWidth-1:0] value);
    if (value > RoundWidth'(AngleMax)) begin
      return AngleMax;
    end else if (value < RoundWidth'(AngleMin)) begin
      return AngleMin;
    end
    return AngleWidth'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Innovation
  // ---------------------------------------------------------------------------
  // A restart reads the cleared state, which is zero throughout.
  assign meas_phase = AngleWidth'(meas_theta_i + (restart ? AngleZero : sent_phase_q[0]));
  assign meas_slope = SlopeSumWidth'(meas_alpha_i) +
      SlopeSumWidth'(restart ? AngleZero : sent_slope_q[0]);
  assign cur_phase = restart ? '0 : ready_cur_q;
  assign cur_slope = restart ? '0 : ready_slope_q;

  // A gap of g symbols since the base would multiply the rate gain by g,
  // which can diverge, so a symbol after lost ones moves phase and slope only.
  assign adjacent = DistanceWidth'(meas_desc_i.index) - DistanceWidth'(restart ? '0 : base_q) ==
      NextLead;

  always_ff @(posedge clk_i) begin
    if (meas_valid_i) begin
      error_phase_q <= {meas_phase, {AngleToPhase{1'b0}}} - cur_phase;
      error_slope_q <= (word_t'(meas_slope) <<< SlopeExtra) - cur_slope;
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction for m + 2 and NCO frequency for m + 3
  // ---------------------------------------------------------------------------
  // After a measured symbol the base is m, so m + 2 lies two symbols on.
  // The frequency is -floor(omega x 52429 / 2^26), formed as a ceiling of
  // the negated product.
  assign freq_sum = (FreqSumWidth'(freq_high_q) <<< HalfWidth) - FreqSumWidth'($signed(
      {1'b0, freq_low_q}
  )) + FreqCeil;
  assign freq_next = lost_q ? freq_q : word_t'(freq_sum >>> FreqShift);
  assign pred_slope_round = RoundWidth'(pred_slope_q) + SlopeHalf;
  assign pred_phase = AngleWidth'(pred_phase_q[PhaseWidth-1-:AngleWidth] +
                                  AngleWidth'(pred_phase_q[AngleToPhase-1]));
  assign pred_slope = saturate(pred_slope_round >>> SlopeExtra);

  always_ff @(posedge clk_i) begin
    if (step_q == STEP_PREDICT) begin
      freq_high_q  <= $signed(omega_q[PhaseWidth-1-:HalfWidth]) * FreqGainNeg;
      freq_low_q   <= FreqProductWidth'(omega_q[HalfWidth-1:0]) * FreqGainWide;
      pred_phase_q <= lost_q ? ready_lost_phase_q : psi_q + (omega_q <<< 1) + window_q[2];
      pred_slope_q <= lost_q ? ready_lost_slope_q : slope_q + (rate_q <<< 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Preparation for symbol m + 1
  // ---------------------------------------------------------------------------
  assign distance_pred = distance_q + PredDistance;
  assign multiplier = $signed({1'b0, (step_q == PREP_WINDOW) ? distance_pred : distance_q});

  always_ff @(posedge clk_i) begin
    unique case (step_q)
      PREP_DELTA: begin
        freq_delta_q <= DeltaWidth'(freq_q) - DeltaWidth'(freq_prev_q);
        advance_q    <= window_q[2] + (freq_prev_q <<< FftShift) + (freq_prev_q <<< PrefixShift);
        distance_q   <= DistanceWidth'(index_q) + NextLead - DistanceWidth'(base_q);
      end
      // 1023 / 2 of the frequency change, because the pilots see the mean
      // phase of samples 0 to 1023 and a new frequency starts at sample 0.
      PREP_HALF: begin
        half_q          <= word_t'(((WindowWidth'(freq_delta_q) <<< FftShift) -
                                    WindowWidth'(freq_delta_q)) >>> 1);
        product_phase_q <= word_t'(omega_q * multiplier);
        product_slope_q <= word_t'(rate_q * multiplier);
      end
      PREP_WINDOW: begin
        product_phase_q <= word_t'(omega_q * multiplier);
        product_slope_q <= word_t'(rate_q * multiplier);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // State updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psi_q              <= '0;
      omega_q            <= '0;
      slope_q            <= '0;
      rate_q             <= '0;
      base_q             <= '0;
      measured_q         <= 1'b0;
      weighted_q         <= 1'b0;
      freq_q             <= '0;
      freq_prev_q        <= '0;
      window_q           <= '{default: '0};
      sent_phase_q       <= '{default: '0};
      sent_slope_q       <= '{default: '0};
      ready_phase_q      <= '0;
      ready_slope_q      <= '0;
      ready_cur_q        <= '0;
      ready_lost_phase_q <= '0;
      ready_lost_slope_q <= '0;
    end else if (meas_valid_i && restart) begin
      psi_q              <= '0;
      omega_q            <= '0;
      slope_q            <= '0;
      rate_q             <= '0;
      base_q             <= '0;
      measured_q         <= 1'b0;
      weighted_q         <= 1'b0;
      freq_q             <= '0;
      freq_prev_q        <= '0;
      window_q           <= '{default: '0};
      sent_phase_q       <= '{default: '0};
      sent_slope_q       <= '{default: '0};
      ready_phase_q      <= '0;
      ready_slope_q      <= '0;
      ready_cur_q        <= '0;
      ready_lost_phase_q <= '0;
      ready_lost_slope_q <= '0;
    end else begin
      unique case (step_q)
        STEP_UPDATE: begin
          // One measurement leaves the rate unknown, so the estimator weights
          // the prediction only from the second measured symbol on.
          if (!lost_q) begin
            psi_q      <= ready_phase_q + (error_phase_q >>> kp_q);
            slope_q    <= ready_slope_q + (error_slope_q >>> kp_q);
            base_q     <= index_q;
            measured_q <= 1'b1;
            weighted_q <= measured_q;
          end
          if (!lost_q && adjacent_q) begin
            omega_q <= omega_q + (error_phase_q >>> ki_q);
            rate_q  <= rate_q + (error_slope_q >>> ki_q);
          end
        end
        STEP_SEND: begin
          freq_q          <= freq_next;
          freq_prev_q     <= freq_q;
          sent_phase_q[0] <= sent_phase_q[1];
          sent_phase_q[1] <= pred_phase;
          sent_slope_q[0] <= sent_slope_q[1];
          sent_slope_q[1] <= pred_slope;
        end
        PREP_WINDOW: begin
          window_q[0]   <= window_q[1];
          window_q[1]   <= window_q[2];
          window_q[2]   <= advance_q + half_q;
          ready_phase_q <= psi_q + product_phase_q;
          ready_slope_q <= slope_q + product_slope_q;
        end
        PREP_SUM: begin
          ready_cur_q        <= ready_phase_q + window_q[0];
          ready_lost_phase_q <= psi_q + product_phase_q;
          ready_lost_slope_q <= slope_q + product_slope_q;
        end
        PREP_LOST: begin
          ready_lost_phase_q <= ready_lost_phase_q + window_q[2];
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The estimator has no symbol past NSYM, so that prediction is not sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_valid_o  <= 1'b0;
      pred_valid_o <= 1'b0;
      nco_o        <= '0;
      pred_o       <= '0;
    end else begin
      nco_valid_o <= (step_q == STEP_SEND);
      pred_valid_o <= (step_q == STEP_SEND) &&
          (DistanceWidth'(index_q) + PredDistance <= DistanceWidth'(nsym_q));
      if (step_q == STEP_SEND) begin
        nco_o.serial       <= serial_q;
        nco_o.apply_index  <= index_q + NcoLead;
        nco_o.freq         <= freq_next;
        nco_o.phase        <= '0;
        pred_o.serial      <= serial_q;
        pred_o.apply_index <= index_q + PredLead;
        pred_o.phase       <= pred_phase;
        pred_o.slope       <= pred_slope;
        pred_o.weighted    <= weighted_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int CheckWidth = PhaseWidth + FreqGainWidth;

  function automatic word_t loop_frequency(word_t omega);
    logic signed [CheckWidth-1:0] product;
    product = CheckWidth'(omega) * CheckWidth'(FreqGain);
    return -word_t'(product >>> FreqShift);
  endfunction

  one_update_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meas_valid_i |-> step_q == STEP_IDLE);

  // The window and prediction registers advance by one symbol per update.
  symbols_in_sequence_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_valid_i && !restart |-> meas_desc_i.index == index_q + 1'b1);

  base_not_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == PREP_DELTA |-> base_q <= index_q);

  // Between symbols the frequency sent last is the one of the state.
  frequency_of_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == STEP_IDLE |-> freq_q == loop_frequency(
      omega_q
  ));

  rate_held_after_gap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == STEP_UPDATE && !adjacent_q |=> $stable(
      omega_q
  ) && $stable(
      rate_q
  ));

  weighted_after_measured_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) weighted_q |-> measured_q);

  outputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nco_valid_o |-> !$isunknown(
      nco_o
  ) && (!pred_valid_o || !$isunknown(
      pred_o
  )));
`endif

endmodule
