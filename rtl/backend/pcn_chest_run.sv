// =============================================================================
// pcn_chest_run.sv : running phase of a data symbol from its outer pilots
// =============================================================================

module pcn_chest_run
  import pcn_pkg::*;
  import pcn_chest_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         beat_valid_i,
    input  logic        [           1:0] beat_antenna_i,
    input  logic                         beat_restart_i,
    input  logic                         beat_sign_i,
    input  logic                         beat_weighted_i,
    input  logic signed [ FreqWidth-1:0] beat_freq_i,
    input  pcn_iq_t                      beat_h_i,
    input  pcn_iq_t                      beat_y_i,
    input  logic        [           1:0] leak_i,
    input  logic        [           3:0] weight_i,
    input  logic        [  CsiWidth-1:0] csi_ref_i,
    output logic                         phase_valid_o,
    output logic        [AngleWidth-1:0] phase_o,
    output logic                         anchor_o,
    output logic        [           1:0] anchor_slot_o,
    output logic                         busy_o
);

  localparam int PredWeightWidth = 4;
  localparam int WeightProductWidth = CsiWidth + PredWeightWidth;
  localparam int ProductWidth = 2 * SampleWidth;
  localparam int TermWidth = ProductWidth + 1;
  localparam int PilotWidth = TermWidth + 2;
  localparam int SumWidth = 24;
  localparam int LeakWidth = SumWidth + 2;
  localparam int ShiftWidth = 5;
  localparam int RefBits = 13;
  localparam int WeightWidth = 16;
  localparam int VectorWidth = SumWidth + 1;
  localparam int MagnitudeWidth = $clog2(VectorWidth + 1);
  localparam int NormBits = 18;
  localparam int CordicWidth = 20;
  localparam int CordicIterations = 16;
  localparam int CordicLatency = CordicIterations + 3;

  typedef logic signed [SumWidth-1:0] sum_t;

  // Fields of the pilot, carried with it
  typedef struct packed {
    logic                        restart;
    logic                        sign;
    logic                        weighted;
    logic [1:0]                  leak;
    logic signed [FreqWidth-1:0] freq;
  } info_t;

  // ---------------------------------------------------------------------------
  // Scale and prediction weight of the burst
  // ---------------------------------------------------------------------------
  // Both follow CSI_ref, which holds still while a symbol runs
  logic [ShiftWidth-1:0] scale_q;
  logic [WeightProductWidth-1:0] weight_product_q;
  logic [WeightWidth-1:0] weight_q;
  logic [ShiftWidth+1-1:0] ref_length;

  always_comb begin
    ref_length = '0;
    for (int bit_index = 0; bit_index < CsiWidth; bit_index++) begin
      if (csi_ref_i[bit_index]) begin
        ref_length = (ShiftWidth + 1)'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q          <= '0;
      weight_product_q <= '0;
      weight_q         <= '0;
    end else begin
      scale_q          <= (ref_length > (ShiftWidth + 1)'(RefBits))
                        ? ShiftWidth'(ref_length - (ShiftWidth + 1)'(RefBits)) : '0;
      weight_product_q <= WeightProductWidth'(weight_i) * WeightProductWidth'(csi_ref_i);
      weight_q <= WeightWidth'(weight_product_q >> (scale_q + 1'b1));
    end
  end

  // ---------------------------------------------------------------------------
  // Products, one antenna per beat
  // ---------------------------------------------------------------------------
  logic                           product_valid_q;
  logic        [             1:0] product_antenna_q;
  logic signed [ProductWidth-1:0] re_re_q;
  logic signed [ProductWidth-1:0] im_im_q;
  logic signed [ProductWidth-1:0] re_im_q;
  logic signed [ProductWidth-1:0] im_re_q;
  info_t                          product_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      product_antenna_q <= beat_antenna_i;
      re_re_q <= beat_h_i.re * beat_y_i.re;
      im_im_q <= beat_h_i.im * beat_y_i.im;
      re_im_q <= beat_h_i.re * beat_y_i.im;
      im_re_q <= beat_h_i.im * beat_y_i.re;
      product_info_q <= '{
          restart: beat_restart_i,
          sign: beat_sign_i,
          weighted: beat_weighted_i,
          leak: leak_i,
          freq: beat_freq_i
      };
    end
  end

  // ---------------------------------------------------------------------------
  // conj(h) y summed over the antennas
  // ---------------------------------------------------------------------------
  logic                         term_valid_q;
  logic        [           1:0] term_antenna_q;
  logic signed [ TermWidth-1:0] term_re_q;
  logic signed [ TermWidth-1:0] term_im_q;
  logic                         pilot_valid_q;
  logic signed [PilotWidth-1:0] pilot_re_q;
  logic signed [PilotWidth-1:0] pilot_im_q;
  info_t                        term_info_q;
  info_t                        pilot_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q  <= 1'b0;
      pilot_valid_q <= 1'b0;
    end else begin
      term_valid_q  <= product_valid_q;
      pilot_valid_q <= term_valid_q && (term_antenna_q == 2'd3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      term_antenna_q <= product_antenna_q;
      term_re_q      <= TermWidth'(re_re_q) + TermWidth'(im_im_q);
      term_im_q      <= TermWidth'(re_im_q) - TermWidth'(im_re_q);
      term_info_q    <= product_info_q;
    end
    if (term_valid_q && (term_antenna_q == 2'd3)) begin
      pilot_info_q <= term_info_q;
    end
    if (term_valid_q) begin
      pilot_re_q <= ((term_antenna_q == 2'd0) ? '0 : pilot_re_q) + PilotWidth'(term_re_q);
      pilot_im_q <= ((term_antenna_q == 2'd0) ? '0 : pilot_im_q) + PilotWidth'(term_im_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Polarity, scale and saturation
  // ---------------------------------------------------------------------------
  localparam logic signed [PilotWidth-1:0] SumMax = PilotWidth'((1 << (SumWidth - 1)) - 1);
  localparam logic signed [PilotWidth-1:0] SumMin = -PilotWidth'(1 << (SumWidth - 1));

  function automatic sum_t saturate(logic signed [PilotWidth-1:0] value);
    if (value > SumMax) begin
      return SumWidth'(SumMax);
    end else if (value < SumMin) begin
      return SumWidth'(SumMin);
    end
    return SumWidth'(value);
  endfunction

  logic                         signed_valid_q;
  logic signed [PilotWidth-1:0] signed_re_q;
  logic signed [PilotWidth-1:0] signed_im_q;
  logic                         scaled_valid_q;
  sum_t                         scaled_re_q;
  sum_t                         scaled_im_q;
  logic                         scaled_restart_q;
  logic                         scaled_weighted_q;
  logic        [           1:0] scaled_leak_q;
  logic signed [ FreqWidth-1:0] scaled_freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signed_valid_q <= 1'b0;
      scaled_valid_q <= 1'b0;
    end else begin
      signed_valid_q <= pilot_valid_q;
      scaled_valid_q <= signed_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pilot_valid_q) begin
      signed_re_q <= pilot_info_q.sign ? -pilot_re_q : pilot_re_q;
      signed_im_q <= pilot_info_q.sign ? -pilot_im_q : pilot_im_q;
    end
    // The pilot fields are still held here, as pilots come four cycles apart
    if (signed_valid_q) begin
      scaled_restart_q  <= pilot_info_q.restart;
      scaled_weighted_q <= pilot_info_q.weighted;
      scaled_leak_q     <= pilot_info_q.leak;
      scaled_freq_q     <= pilot_info_q.freq;
      scaled_re_q       <= saturate(signed_re_q >>> scale_q);
      scaled_im_q       <= saturate(signed_im_q >>> scale_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Leaky sum
  // ---------------------------------------------------------------------------
  localparam logic signed [LeakWidth-1:0] LeakMax = LeakWidth'((1 << (SumWidth - 1)) - 1);
  localparam logic signed [LeakWidth-1:0] LeakMin = -LeakWidth'(1 << (SumWidth - 1));

  function automatic sum_t leak(sum_t sum, sum_t value, logic [1:0] shift);
    logic signed [LeakWidth-1:0] next;
    next = LeakWidth'(sum) - LeakWidth'(sum >>> shift) + LeakWidth'(value);
    if (next > LeakMax) begin
      return SumWidth'(LeakMax);
    end else if (next < LeakMin) begin
      return SumWidth'(LeakMin);
    end
    return SumWidth'(next);
  endfunction

  logic                        sum_valid_q;
  sum_t                        sum_re_q;
  sum_t                        sum_im_q;
  sum_t                        base_re;
  sum_t                        base_im;

  logic                        sum_weighted_q;
  logic signed [FreqWidth-1:0] sum_freq_q;

  // The sum starts again at the first pilot of the symbol and after each
  // jump of the walk
  assign base_re = scaled_restart_q ? '0 : sum_re_q;
  assign base_im = scaled_restart_q ? '0 : sum_im_q;

  always_ff @(posedge clk_i) begin
    if (scaled_valid_q) begin
      sum_weighted_q <= scaled_weighted_q;
      sum_freq_q     <= scaled_freq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_re_q    <= '0;
      sum_im_q    <= '0;
    end else begin
      sum_valid_q <= scaled_valid_q;
      if (scaled_valid_q) begin
        sum_re_q <= leak(base_re, scaled_re_q, scaled_leak_q);
        sum_im_q <= leak(base_im, scaled_im_q, scaled_leak_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prediction weight and normalization
  // ---------------------------------------------------------------------------
  typedef logic signed [VectorWidth-1:0] vector_t;

  function automatic logic [VectorWidth-1:0] magnitude(vector_t value);
    return value[VectorWidth-1] ? VectorWidth'(-value) : VectorWidth'(value);
  endfunction

  logic                             vector_valid_q;
  vector_t                          vector_re_q;
  vector_t                          vector_im_q;
  logic                             norm_valid_q;
  vector_t                          norm_re_q;
  vector_t                          norm_im_q;
  logic        [MagnitudeWidth-1:0] norm_shift_q;
  logic signed [     FreqWidth-1:0] vector_freq_q;
  logic signed [     FreqWidth-1:0] norm_freq_q;
  logic        [   VectorWidth-1:0] magnitude_or;
  logic        [MagnitudeWidth-1:0] vector_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_valid_q <= 1'b0;
      norm_valid_q   <= 1'b0;
    end else begin
      vector_valid_q <= sum_valid_q;
      norm_valid_q   <= vector_valid_q;
    end
  end

  assign magnitude_or = magnitude(vector_re_q) | magnitude(vector_im_q);

  always_comb begin
    vector_length = '0;
    for (int bit_index = 0; bit_index < VectorWidth; bit_index++) begin
      if (magnitude_or[bit_index]) begin
        vector_length = MagnitudeWidth'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      vector_re_q   <= VectorWidth'(sum_re_q) + (sum_weighted_q ? VectorWidth'(weight_q) : '0);
      vector_im_q   <= VectorWidth'(sum_im_q);
      vector_freq_q <= sum_freq_q;
    end
    if (vector_valid_q) begin
      norm_freq_q <= vector_freq_q;
      norm_re_q <= vector_re_q;
      norm_im_q <= vector_im_q;
      norm_shift_q <= (vector_length > MagnitudeWidth'(NormBits))
                    ? vector_length - MagnitudeWidth'(NormBits) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------
  logic                          cordic_in_valid;
  logic signed [CordicWidth-1:0] cordic_in_x;
  logic signed [CordicWidth-1:0] cordic_in_y;
  logic                          cordic_out_valid;
  logic        [ AngleWidth-1:0] cordic_angle;
  logic                          zero;

  assign cordic_in_valid = norm_valid_q;
  assign cordic_in_x     = CordicWidth'(norm_re_q >>> norm_shift_q);
  assign cordic_in_y     = CordicWidth'(norm_im_q >>> norm_shift_q);
  assign zero            = (norm_re_q == '0) && (norm_im_q == '0);

  // verilator lint_off PINCONNECTEMPTY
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

  // A zero vector has no angle, and anchors keep theirs for the inner region
  typedef struct packed {
    logic       zero;
    logic       anchor;
    logic [1:0] slot;
  } tag_t;

  tag_t tag_q  [CordicLatency];
  tag_t tag_in;

  assign tag_in.zero = zero;
  assign tag_in.anchor = (norm_freq_q == FreqWidth'(pcn_chest_tables::InnerFreq[0]))
                      || (norm_freq_q == FreqWidth'(pcn_chest_tables::InnerFreq[1]))
                      || (norm_freq_q == FreqWidth'(pcn_chest_tables::InnerFreq[11]))
                      || (norm_freq_q == FreqWidth'(pcn_chest_tables::InnerFreq[12]));
  assign tag_in.slot = anchor_slot(norm_freq_q);

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_in;
    for (int stage = 1; stage < CordicLatency; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_o <= 1'b0;
      phase_o       <= '0;
      anchor_o      <= 1'b0;
      anchor_slot_o <= '0;
    end else begin
      phase_valid_o <= cordic_out_valid;
      if (cordic_out_valid) begin
        phase_o       <= tag_q[CordicLatency-1].zero ? '0 : cordic_angle;
        anchor_o      <= tag_q[CordicLatency-1].anchor;
        anchor_slot_o <= tag_q[CordicLatency-1].slot;
      end
    end
  end

  logic [CordicLatency-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[CordicLatency-2:0], cordic_in_valid};
    end
  end

  assign busy_o = product_valid_q || term_valid_q || pilot_valid_q || signed_valid_q
               || scaled_valid_q || sum_valid_q || vector_valid_q || norm_valid_q
               || (flight_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One pilot at most per four cycles, the beat rate
  pilot_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_valid_q |=> !pilot_valid_q ##1 !pilot_valid_q ##1 !pilot_valid_q);

  beats_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && (beat_antenna_i != 2'd0) |-> $past(
      beat_valid_i
  ) && (beat_antenna_i == $past(
      beat_antenna_i
  ) + 2'd1));

  normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cordic_in_valid |-> (cordic_in_x < (CordicWidth'(1) <<< NormBits))
      && (cordic_in_x > -(CordicWidth'(1) <<< NormBits))
      && (cordic_in_y < (CordicWidth'(1) <<< NormBits))
      && (cordic_in_y > -(CordicWidth'(1) <<< NormBits)));
`endif

endmodule
