// =============================================================================
// pcn_track.sv : common phase and slope tracking loop
// =============================================================================

module pcn_track
  import pcn_pkg::*;
#(
    parameter type pilot_t = pcn_pilot_t,
    parameter type nco_t   = pcn_nco_upd_t,
    parameter type pred_t  = pcn_pred_upd_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   pilot_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // A symbol ends on its 55th pilot, so the pilot's first and final flags are not read
    input  pilot_t pilot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic   nco_valid_o,
    output nco_t   nco_o,
    output logic   pred_valid_o,
    output pred_t  pred_o
);

  localparam int CountWidth = $clog2(NumPilots + 1);
  localparam int CpeWidth = SampleWidth + CountWidth;
  localparam int ProductWidth = 2 * SampleWidth + 1;
  localparam int PairWidth = ProductWidth + CountWidth;
  localparam int ShiftWidth = $clog2(PairWidth);
  localparam int CordicWidth = 20;
  localparam int CordicIterations = 16;
  localparam int FitBits = CordicWidth - 2;
  localparam int PilotSpan = PilotSpacing;
  localparam logic [CountWidth-1:0] LastPilot = CountWidth'(NumPilots - 1);

  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Stage 1: pilot times its polarity
  // ---------------------------------------------------------------------------
  logic                           p1_valid_q;
  logic                           p1_first_q;
  logic                           p1_last_q;
  pcn_iq_t                        p1_value_q;
  logic signed   [ FreqWidth-1:0] p1_freq_q;
  logic          [CountWidth-1:0] count_q;
  pcn_sym_desc_t                  p1_desc_q;

  function automatic logic signed [SampleWidth-1:0] negate(logic signed [SampleWidth-1:0] value);
    return (value == SampleMin) ? SampleMax : -value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_first_q <= 1'b0;
      p1_last_q  <= 1'b0;
      count_q    <= '0;
    end else begin
      p1_valid_q <= pilot_valid_i;
      if (pilot_valid_i) begin
        p1_first_q <= (count_q == '0);
        p1_last_q  <= (count_q == LastPilot);
        count_q    <= (count_q == LastPilot) ? '0 : count_q + 1'b1;
      end
    end
  end

  // Inner pilots also build the inner channel estimate, so their equalized
  // error is close to zero and would only dilute the measurement.
  localparam logic signed [FreqWidth-1:0] OuterLow = FreqWidth'(TrainLow);
  logic p1_outer_q;

  always_ff @(posedge clk_i) begin
    if (pilot_valid_i) begin
      p1_outer_q <= (pilot_i.freq >= OuterLow) || (pilot_i.freq <= -OuterLow);
      p1_freq_q  <= pilot_i.freq;
      p1_desc_q  <= pilot_i.desc;
      if (pilot_i.pilot_sign) begin
        p1_value_q.re <= negate(pilot_i.value.re);
        p1_value_q.im <= negate(pilot_i.value.im);
      end else begin
        p1_value_q <= pilot_i.value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products with the pilot one spacing below
  // ---------------------------------------------------------------------------
  // Outer pilots arrive in ascending frequency from some start, cyclically,
  // so every pair is adjacent in arrival but the one across the start: the
  // first outer pilot and its lower neighbour, which arrives later. That
  // pair takes a second product step in the cycle after its lower pilot,
  // which is free because pilots come at least four cycles apart.
  logic                             prev_valid_q;
  logic                             prev_outer_q;
  logic                             p2_outer_q;
  pcn_iq_t                          prev_value_q;
  logic signed   [   FreqWidth-1:0] prev_freq_q;
  logic                             start_seen_q;
  pcn_iq_t                          start_value_q;
  logic signed   [   FreqWidth-1:0] start_freq_q;
  logic                             wrap_hit;
  logic                             wrap_step_q;
  logic                             wrap_last_q;
  pcn_iq_t                          upper_value;

  logic                             p2_valid_q;
  logic                             p2_last_q;
  logic                             p2_first_q;
  logic                             p2_pair_q;
  pcn_iq_t                          p2_value_q;
  logic signed   [ProductWidth-1:0] p2_rr_q;
  logic signed   [ProductWidth-1:0] p2_ii_q;
  logic signed   [ProductWidth-1:0] p2_ir_q;
  logic signed   [ProductWidth-1:0] p2_ri_q;
  pcn_sym_desc_t                    p2_desc_q;

  assign wrap_hit = start_seen_q && !p1_first_q && p1_outer_q &&
                    (start_freq_q == p1_freq_q + FreqWidth'(PilotSpan));

  // In the wrap step the lower pilot already sits in the previous-pilot
  // registers, so only the upper operand changes.
  assign upper_value = wrap_step_q ? start_value_q : p1_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      start_seen_q <= 1'b0;
      wrap_step_q  <= 1'b0;
      wrap_last_q  <= 1'b0;
      p2_valid_q   <= 1'b0;
      p2_last_q    <= 1'b0;
      p2_first_q   <= 1'b0;
      p2_pair_q    <= 1'b0;
      p2_outer_q   <= 1'b0;
    end else begin
      p2_valid_q  <= p1_valid_q || wrap_step_q;
      wrap_step_q <= p1_valid_q && wrap_hit;
      wrap_last_q <= p1_last_q;
      if (p1_valid_q) begin
        p2_last_q <= p1_last_q && !wrap_hit;
        p2_first_q <= p1_first_q;
        p2_outer_q <= p1_outer_q;
        p2_pair_q    <= !p1_first_q && prev_valid_q && p1_outer_q && prev_outer_q
                     && (p1_freq_q == prev_freq_q + FreqWidth'(PilotSpan));
        prev_valid_q <= !p1_last_q;
        if (p1_first_q) begin
          start_seen_q <= p1_outer_q;
        end else if (p1_outer_q && !start_seen_q) begin
          start_seen_q <= 1'b1;
        end
      end else if (wrap_step_q) begin
        p2_last_q  <= wrap_last_q;
        p2_first_q <= 1'b0;
        p2_outer_q <= 1'b0;
        p2_pair_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q && p1_outer_q && (p1_first_q || !start_seen_q)) begin
      start_value_q <= p1_value_q;
      start_freq_q  <= p1_freq_q;
    end
    if (p1_valid_q) begin
      prev_value_q <= p1_value_q;
      prev_freq_q  <= p1_freq_q;
      prev_outer_q <= p1_outer_q;
      p2_value_q   <= p1_value_q;
      p2_desc_q    <= p1_desc_q;
    end
    if (p1_valid_q || wrap_step_q) begin
      p2_rr_q <= ProductWidth'(upper_value.re * prev_value_q.re);
      p2_ii_q <= ProductWidth'(upper_value.im * prev_value_q.im);
      p2_ir_q <= ProductWidth'(upper_value.im * prev_value_q.re);
      p2_ri_q <= ProductWidth'(upper_value.re * prev_value_q.im);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sums over the symbol
  // ---------------------------------------------------------------------------
  logic signed [ CpeWidth-1:0] cpe_re_q;
  logic signed [ CpeWidth-1:0] cpe_im_q;
  logic signed [PairWidth-1:0] pair_re_q;
  logic signed [PairWidth-1:0] pair_im_q;

  logic signed [ CpeWidth-1:0] cpe_re_next;
  logic signed [ CpeWidth-1:0] cpe_im_next;
  logic signed [PairWidth-1:0] pair_re_next;
  logic signed [PairWidth-1:0] pair_im_next;

  always_comb begin
    cpe_re_next  = (p2_first_q ? '0 : cpe_re_q) + (p2_outer_q ? CpeWidth'(p2_value_q.re) : '0);
    cpe_im_next  = (p2_first_q ? '0 : cpe_im_q) + (p2_outer_q ? CpeWidth'(p2_value_q.im) : '0);
    pair_re_next = p2_first_q ? '0 : pair_re_q;
    pair_im_next = p2_first_q ? '0 : pair_im_q;
    if (p2_pair_q) begin
      pair_re_next = pair_re_next + PairWidth'(p2_rr_q) + PairWidth'(p2_ii_q);
      pair_im_next = pair_im_next + PairWidth'(p2_ir_q) - PairWidth'(p2_ri_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      cpe_re_q  <= cpe_re_next;
      cpe_im_q  <= cpe_im_next;
      pair_re_q <= pair_re_next;
      pair_im_q <= pair_im_next;
    end
  end

  // Symbol done, sums kept while the next symbol accumulates
  logic          done_q;
  pcn_sym_desc_t done_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= p2_valid_q && p2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q && p2_last_q) begin
      done_desc_q <= p2_desc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization for the CORDIC
  // ---------------------------------------------------------------------------
  function automatic int top_bit(logic [PairWidth-1:0] value);
    int position;
    position = 0;
    for (int bit_index = 0; bit_index < PairWidth; bit_index++) begin
      if (value[bit_index]) begin
        position = bit_index;
      end
    end
    return position;
  endfunction

  function automatic logic [PairWidth-1:0] magnitude(logic signed [PairWidth-1:0] value);
    return value[PairWidth-1] ? PairWidth'(-value) : PairWidth'(value);
  endfunction

  logic                         norm_valid_q;
  logic signed [ PairWidth-1:0] norm_cpe_re_q;
  logic signed [ PairWidth-1:0] norm_cpe_im_q;
  logic signed [ PairWidth-1:0] norm_pair_re_q;
  logic signed [ PairWidth-1:0] norm_pair_im_q;
  logic        [ShiftWidth-1:0] cpe_shift_q;
  logic        [ShiftWidth-1:0] pair_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_q) begin
      int cpe_top;
      int pair_top;
      cpe_top  = top_bit(magnitude(PairWidth'(cpe_re_q)) | magnitude(PairWidth'(cpe_im_q)));
      pair_top = top_bit(magnitude(pair_re_q) | magnitude(pair_im_q));
      cpe_shift_q    <= (cpe_top > FitBits - 1) ? ShiftWidth'(cpe_top - (FitBits - 1)) : '0;
      pair_shift_q   <= (pair_top > FitBits - 1) ? ShiftWidth'(pair_top - (FitBits - 1)) : '0;
      norm_cpe_re_q  <= PairWidth'(cpe_re_q);
      norm_cpe_im_q  <= PairWidth'(cpe_im_q);
      norm_pair_re_q <= pair_re_q;
      norm_pair_im_q <= pair_im_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Angles, common phase first and slope second
  // ---------------------------------------------------------------------------
  logic                          cordic_in_valid;
  logic signed [CordicWidth-1:0] cordic_in_x;
  logic signed [CordicWidth-1:0] cordic_in_y;
  logic                          second_q;
  logic                          cordic_out_valid;
  logic        [ AngleWidth-1:0] cordic_angle;
  logic                          angle_second_q;
  logic signed [ AngleWidth-1:0] theta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= norm_valid_q;
    end
  end

  assign cordic_in_valid = norm_valid_q || second_q;
  assign cordic_in_x = norm_valid_q ? CordicWidth'(norm_cpe_re_q >>> cpe_shift_q)
                                    : CordicWidth'(norm_pair_re_q >>> pair_shift_q);
  assign cordic_in_y = norm_valid_q ? CordicWidth'(norm_cpe_im_q >>> cpe_shift_q)
                                    : CordicWidth'(norm_pair_im_q >>> pair_shift_q);

  // verilator lint_off PINCONNECTEMPTY
  // Vectoring mode, only the angle is used
  pcn_cordic #(
      .Width     (CordicWidth),
      .Iterations(CordicIterations),
      .Vectoring (1'b1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cordic_in_valid),
      .in_x_i     (cordic_in_x),
      .in_y_i     (cordic_in_y),
      .in_angle_i ('0),
      .out_valid_o(cordic_out_valid),
      .out_x_o    (),
      .out_y_o    (),
      .out_angle_o(cordic_angle)
  );
  // verilator lint_on PINCONNECTEMPTY

  logic angle_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_second_q <= 1'b0;
    end else if (cordic_out_valid) begin
      angle_second_q <= !angle_second_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cordic_out_valid && !angle_second_q) begin
      theta_q <= $signed(cordic_angle);
    end
  end

  assign angle_ready = cordic_out_valid && angle_second_q;

  // ---------------------------------------------------------------------------
  // Loop state and updates
  // ---------------------------------------------------------------------------
  logic signed [AngleWidth-1:0] alpha;

  assign alpha = $signed(cordic_angle);

  pcn_track_loop #(
      .nco_t (nco_t),
      .pred_t(pred_t)
  ) u_loop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .meas_valid_i(angle_ready),
      .meas_theta_i(theta_q),
      .meas_alpha_i(alpha),
      .meas_desc_i (done_desc_q),
      .nco_valid_o (nco_valid_o),
      .nco_o       (nco_o),
      .pred_valid_o(pred_valid_o),
      .pred_o      (pred_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  one_symbol_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_valid_i && (count_q != '0) |-> pilot_i.desc.index == p1_desc_q.index);

  finish_before_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !norm_valid_q && !second_q);

  wrap_step_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrap_step_q |-> !p1_valid_q);
`endif

endmodule
