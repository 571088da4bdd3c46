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
  localparam int FreqHighWidth = HalfWidth + FreqGainWidth;
  localparam int FreqLowWidth = FreqGainWidth;
  localparam int FreqScaledWidth = FreqHighWidth;
  localparam int FreqShift = 10;
  localparam int DeltaWidth = PhaseWidth + 1;
  localparam int WindowWidth = DeltaWidth + 10;
  localparam int FftShift = 10;
  localparam int PrefixShift = 8;
  localparam int RoundWidth = PhaseWidth + 1;

  localparam logic [NsymWidth-1:0] FirstDataIndex = NsymWidth'(1);
  localparam logic [NsymWidth-1:0] PredLead = NsymWidth'(2);
  localparam logic [NsymWidth-1:0] NcoLead = NsymWidth'(3);
  localparam logic signed [RoundWidth-1:0] SlopeHalf = RoundWidth'(1 << (SlopeExtra - 1));
  localparam logic signed [FreqGainWidth-1:0] FreqGainWord = FreqGainWidth'(FreqGain);
  localparam logic [FreqHighWidth-1:0] FreqGainWide = FreqHighWidth'(FreqGain);
  localparam logic signed [AngleWidth-1:0] AngleMax = {1'b0, {(AngleWidth - 1) {1'b1}}};
  localparam logic signed [AngleWidth-1:0] AngleMin = {1'b1, {(AngleWidth - 1) {1'b0}}};

  typedef logic signed [PhaseWidth-1:0] word_t;

  // One update per data symbol. The steps run in this order and every
  // multiply has a step of its own.
  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_DISTANCE,
    STEP_MULTIPLY,
    STEP_BASE,
    STEP_ERROR,
    STEP_SHIFT,
    STEP_UPDATE,
    STEP_PRED_DISTANCE,
    STEP_PRED_MULTIPLY,
    STEP_PRED_BASE,
    STEP_PRED_SUM,
    STEP_FREQ_DELTA,
    STEP_FREQ_WINDOW,
    STEP_SEND
  } step_e;

  step_e                            step_q;

  // ---------------------------------------------------------------------------
  // Measurement and symbol
  // ---------------------------------------------------------------------------
  logic signed [    AngleWidth-1:0] theta_q;
  logic signed [    AngleWidth-1:0] alpha_q;
  logic        [     NsymWidth-1:0] index_q;
  logic        [     NsymWidth-1:0] nsym_q;
  logic                             lost_q;
  logic        [GainShiftWidth-1:0] kp_q;
  logic        [GainShiftWidth-1:0] ki_q;
  logic        [   SerialWidth-1:0] serial_q;
  logic                             restart;

  // The training symbol has no pilots, so the state restarts with data
  // symbol 1 of each burst and whenever the serial moves on.
  assign restart = (meas_desc_i.index == FirstDataIndex) || (meas_desc_i.ctx.serial != serial_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q <= '0;
      index_q  <= '0;
      nsym_q   <= '0;
      lost_q   <= 1'b0;
      kp_q     <= '0;
      ki_q     <= '0;
    end else if (meas_valid_i) begin
      serial_q <= meas_desc_i.ctx.serial;
      index_q  <= meas_desc_i.index;
      nsym_q   <= meas_desc_i.ctx.nsym;
      lost_q   <= meas_desc_i.lost;
      kp_q     <= meas_desc_i.ctx.loop_kp_shift;
      ki_q     <= meas_desc_i.ctx.loop_ki_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_valid_i) begin
      theta_q <= meas_theta_i;
      alpha_q <= meas_alpha_i;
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
        STEP_IDLE:          step_q <= meas_valid_i ? STEP_DISTANCE : STEP_IDLE;
        STEP_DISTANCE:      step_q <= STEP_MULTIPLY;
        STEP_MULTIPLY:      step_q <= STEP_BASE;
        STEP_BASE:          step_q <= STEP_ERROR;
        STEP_ERROR:         step_q <= STEP_SHIFT;
        STEP_SHIFT:         step_q <= STEP_UPDATE;
        STEP_UPDATE:        step_q <= STEP_PRED_DISTANCE;
        STEP_PRED_DISTANCE: step_q <= STEP_PRED_MULTIPLY;
        STEP_PRED_MULTIPLY: step_q <= STEP_PRED_BASE;
        STEP_PRED_BASE:     step_q <= STEP_PRED_SUM;
        STEP_PRED_SUM:      step_q <= STEP_FREQ_DELTA;
        STEP_FREQ_DELTA:    step_q <= STEP_FREQ_WINDOW;
        STEP_FREQ_WINDOW:   step_q <= STEP_SEND;
        STEP_SEND:          step_q <= STEP_IDLE;
        default:            step_q <= STEP_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------
  // psi_q and omega_q are the phase (2^-32 turns) and its rate per symbol,
  // slope_q and rate_q the slope (2^-28 turns per subcarrier) and its rate,
  // all valid at base_q. freq_q is the NCO loop frequency sent last, which
  // applies to window m + 2 while symbol m is worked on. window_q holds the
  // phase A that the loop frequency adds to windows m, m + 1 and m + 2, and
  // sent_*_q the predictions sent for symbols m and m + 1.
  word_t                             psi_q;
  word_t                             omega_q;
  word_t                             slope_q;
  word_t                             rate_q;
  logic        [      NsymWidth-1:0] base_q;
  logic                              weighted_q;
  word_t                             freq_q;
  word_t                             window_q        [3];
  logic signed [     AngleWidth-1:0] sent_phase_q    [2];
  logic signed [     AngleWidth-1:0] sent_slope_q    [2];

  // Working registers
  logic        [  DistanceWidth-1:0] distance_q;
  logic        [     AngleWidth-1:0] meas_phase_q;
  logic signed [  SlopeSumWidth-1:0] meas_slope_q;
  word_t                             target_phase_q;
  word_t                             target_slope_q;
  word_t                             product_phase_q;
  word_t                             product_slope_q;
  word_t                             base_phase_q;
  word_t                             base_slope_q;
  word_t                             error_phase_q;
  word_t                             error_slope_q;
  word_t                             step_phase_q;
  word_t                             step_omega_q;
  word_t                             step_slope_q;
  word_t                             step_rate_q;
  word_t                             advance_q;
  logic signed [  FreqHighWidth-1:0] freq_high_q;
  logic        [   FreqLowWidth-1:0] freq_low_q;
  logic signed [FreqScaledWidth-1:0] freq_scaled_q;
  word_t                             freq_next_q;
  logic signed [     DeltaWidth-1:0] freq_delta_q;
  word_t                             window_step_q;
  logic        [       AngleWidth:0] pred_phase_q;
  logic signed [     RoundWidth-1:0] pred_slope_q;
  // verilator lint_off UNUSEDSIGNAL
  // Bits below the rounding bit of the phase are not sent.
  word_t                             pred_phase_sum;
  // verilator lint_on UNUSEDSIGNAL

  logic        [  DistanceWidth-1:0] distance_next;
  logic signed [    DistanceWidth:0] distance_signed;
  logic signed [     AngleWidth-1:0] pred_phase;
  logic signed [     AngleWidth-1:0] pred_slope;

  function automatic logic signed [AngleWidth-1:0] saturate(logic signed [RoundWidth-1:0] value);
    if (value > RoundWidth'(AngleMax)) begin
      return AngleMax;
    end else if (value < RoundWidth'(AngleMin)) begin
      return AngleMin;
    end
    return AngleWidth'(value);
  endfunction

  // Symbols since the base, for the innovation and then for m + 2
  assign distance_next = (step_q == STEP_PRED_DISTANCE) ?
      DistanceWidth'(index_q) + DistanceWidth'(PredLead) - DistanceWidth'(base_q) :
      DistanceWidth'(index_q) - DistanceWidth'(base_q);
  assign distance_signed = $signed({1'b0, distance_q});

  assign pred_phase_sum = base_phase_q + window_q[2];
  assign pred_phase = AngleWidth'(pred_phase_q[AngleWidth:1] + AngleWidth'(pred_phase_q[0]));
  assign pred_slope = saturate(pred_slope_q);

  // Innovation against the state
  always_ff @(posedge clk_i) begin
    unique case (step_q)
      STEP_DISTANCE: begin
        distance_q   <= distance_next;
        meas_phase_q <= AngleWidth'(theta_q + sent_phase_q[0]);
        meas_slope_q <= SlopeSumWidth'(alpha_q) + SlopeSumWidth'(sent_slope_q[0]);
      end
      STEP_MULTIPLY: begin
        product_phase_q <= word_t'(omega_q * distance_signed);
        product_slope_q <= word_t'(rate_q * distance_signed);
        target_phase_q  <= {meas_phase_q, {AngleToPhase{1'b0}}} - window_q[0];
        target_slope_q  <= word_t'(meas_slope_q) <<< SlopeExtra;
      end
      STEP_BASE: begin
        base_phase_q <= psi_q + product_phase_q;
        base_slope_q <= slope_q + product_slope_q;
        advance_q    <= window_q[2] + (freq_q <<< FftShift) + (freq_q <<< PrefixShift);
      end
      STEP_ERROR: begin
        error_phase_q <= target_phase_q - base_phase_q;
        error_slope_q <= target_slope_q - base_slope_q;
      end
      STEP_SHIFT: begin
        step_phase_q <= error_phase_q >>> kp_q;
        step_omega_q <= error_phase_q >>> ki_q;
        step_slope_q <= error_slope_q >>> kp_q;
        step_rate_q  <= error_slope_q >>> ki_q;
      end

      // Prediction for m + 2 and the NCO frequency from the new state
      STEP_PRED_DISTANCE: begin
        distance_q <= distance_next;
      end
      STEP_PRED_MULTIPLY: begin
        product_phase_q <= word_t'(omega_q * distance_signed);
        product_slope_q <= word_t'(rate_q * distance_signed);
        freq_high_q <= $signed(omega_q[PhaseWidth-1-:HalfWidth]) * FreqGainWord;
        freq_low_q      <= FreqLowWidth'((FreqHighWidth'(omega_q[HalfWidth-1:0]) * FreqGainWide)
                                         >> HalfWidth);
      end
      STEP_PRED_BASE: begin
        base_phase_q  <= psi_q + product_phase_q;
        base_slope_q  <= slope_q + product_slope_q;
        freq_scaled_q <= freq_high_q + FreqScaledWidth'($signed({1'b0, freq_low_q}));
      end
      STEP_PRED_SUM: begin
        pred_phase_q <= pred_phase_sum[PhaseWidth-1-:AngleWidth+1];
        pred_slope_q <= (RoundWidth'(base_slope_q) + SlopeHalf) >>> SlopeExtra;
        // A lost symbol leaves omega_q alone, so it sends the current F.
        freq_next_q  <= lost_q ? freq_q : -word_t'(freq_scaled_q >>> FreqShift);
      end
      STEP_FREQ_DELTA: begin
        freq_delta_q <= DeltaWidth'(freq_next_q) - DeltaWidth'(freq_q);
      end
      // 1023 / 2 of the frequency change, because the pilots see the mean
      // phase of samples 0 to 1023 and a new frequency starts at sample 0.
      STEP_FREQ_WINDOW: begin
        window_step_q <= advance_q + word_t'(((WindowWidth'(freq_delta_q) <<< FftShift) -
                                              WindowWidth'(freq_delta_q)) >>> 1);
      end
      default: ;
    endcase
  end

  // State updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psi_q        <= '0;
      omega_q      <= '0;
      slope_q      <= '0;
      rate_q       <= '0;
      base_q       <= '0;
      weighted_q   <= 1'b0;
      freq_q       <= '0;
      window_q     <= '{default: '0};
      sent_phase_q <= '{default: '0};
      sent_slope_q <= '{default: '0};
    end else if (meas_valid_i && restart) begin
      psi_q        <= '0;
      omega_q      <= '0;
      slope_q      <= '0;
      rate_q       <= '0;
      base_q       <= '0;
      weighted_q   <= 1'b0;
      freq_q       <= '0;
      window_q     <= '{default: '0};
      sent_phase_q <= '{default: '0};
      sent_slope_q <= '{default: '0};
    end else if (step_q == STEP_UPDATE && !lost_q) begin
      psi_q      <= base_phase_q + step_phase_q;
      omega_q    <= omega_q + step_omega_q;
      slope_q    <= base_slope_q + step_slope_q;
      rate_q     <= rate_q + step_rate_q;
      base_q     <= index_q;
      weighted_q <= 1'b1;
    end else if (step_q == STEP_SEND) begin
      freq_q          <= freq_next_q;
      window_q[0]     <= window_q[1];
      window_q[1]     <= window_q[2];
      window_q[2]     <= window_step_q;
      sent_phase_q[0] <= sent_phase_q[1];
      sent_phase_q[1] <= pred_phase;
      sent_slope_q[0] <= sent_slope_q[1];
      sent_slope_q[1] <= pred_slope;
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
                      (DistanceWidth'(index_q) + DistanceWidth'(PredLead) <= DistanceWidth'(nsym_q));
      if (step_q == STEP_SEND) begin
        nco_o.serial       <= serial_q;
        nco_o.apply_index  <= index_q + NcoLead;
        nco_o.freq         <= freq_next_q;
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
    return -word_t'(product >>> (HalfWidth + FreqShift));
  endfunction

  one_update_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meas_valid_i |-> step_q == STEP_IDLE);

  // The window and prediction registers advance by one symbol per update.
  symbols_in_sequence_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_valid_i && !restart |-> meas_desc_i.index == index_q + 1'b1);

  base_not_ahead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == STEP_DISTANCE |-> base_q <= index_q);

  // Between symbols the frequency sent last is the one of the state.
  frequency_of_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == STEP_IDLE |-> freq_q == loop_frequency(
      omega_q
  ));

  outputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nco_valid_o |-> !$isunknown(
      nco_o
  ) && (!pred_valid_o || !$isunknown(
      pred_o
  )));
`endif

endmodule
