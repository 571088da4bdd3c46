// =============================================================================
// pcn_fe_lane.sv : DC estimate, block power and clips of one antenna
// =============================================================================

module pcn_fe_lane
  import pcn_pkg::*;
#(
    localparam int ClipCountWidth = 7
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          sample_valid_i,
    input  pcn_raw_t                      sample_i,
    input  logic                          measure_i,
    input  logic                          restart_i,
    input  logic                          gain_step_i,
    input  logic                          dc_run_i,
    input  logic                          dc_restart_i,
    output pcn_iq_t                       dc_o,
    output logic                          block_valid_o,
    output logic     [    PowerWidth-1:0] power_o,
    output logic     [ClipCountWidth-1:0] clips_o,
    output logic                          current_o,
    output logic                          busy_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int BlockSamples = 64;
  localparam int BlockShift = $clog2(BlockSamples);
  localparam int CountWidth = BlockShift;
  localparam int SquareWidth = 2 * RawWidth - 1;
  localparam int EnergyWidth = SquareWidth + 1 + BlockShift;
  localparam int ExponentWidth = $clog2(EnergyWidth);
  localparam int MantWidth = 8;
  localparam int DcMaxShift = 10;
  localparam int DcAccWidth = SampleWidth + DcMaxShift + 2;
  localparam int DcCountWidth = DcMaxShift + 1;
  localparam int DcShiftWidth = $clog2(DcMaxShift + 1);

  // 128 x 2^(k/8) rounded up, k = 1..7: a mantissa at or above entry k has a
  // fraction of at least k/8
  localparam logic [6:0][MantWidth-1:0] FracThreshold = {
    8'd235, 8'd216, 8'd198, 8'd182, 8'd166, 8'd153, 8'd140
  };

  // ---------------------------------------------------------------------------
  // Input gate
  // ---------------------------------------------------------------------------
  // The samples of all four antennas change at every strobe. A lane that
  // neither measures nor runs its DC estimator sees zero instead, so its
  // arithmetic stays still while its clock is stopped.
  logic     lane_enable;
  pcn_raw_t sample;

  assign lane_enable = measure_i || dc_run_i;
  assign sample.re   = sample_i.re & {RawWidth{lane_enable}};
  assign sample.im   = sample_i.im & {RawWidth{lane_enable}};

  // ---------------------------------------------------------------------------
  // DC estimator, growing average
  // ---------------------------------------------------------------------------
  // After a restart the gain of sample n is 2^-floor(log2 n), down to 2^-10,
  // so the estimate follows the mean of the samples seen so far and then
  // becomes a 1,024-sample leaky average. A short window of noise gives the
  // best estimate it can, and a burst in a later window pulls it only slowly.
  logic signed [  DcAccWidth-1:0] dc_acc_re_q;
  logic signed [  DcAccWidth-1:0] dc_acc_im_q;
  logic        [DcCountWidth-1:0] dc_count_q;
  logic        [DcCountWidth-1:0] dc_ordinal;
  logic        [DcShiftWidth-1:0] dc_shift;
  logic signed [   SampleWidth:0] dc_diff_re;
  logic signed [   SampleWidth:0] dc_diff_im;
  logic                           dc_take;

  assign dc_ordinal = dc_count_q + 1'b1;

  // A clipped sample stays out of the estimate, so that an antenna held at
  // full scale cannot hand a false DC to a later burst through the kept
  // estimates.
  assign dc_take = sample_valid_i && dc_run_i && !is_clipped(sample.re) && !is_clipped(sample.im);

  always_comb begin
    dc_shift = '0;
    for (int position = 1; position <= DcMaxShift; position++) begin
      if (dc_ordinal >= DcCountWidth'(1 << position)) begin
        dc_shift = DcShiftWidth'(position);
      end
    end
  end

  assign dc_diff_re = $signed({sample.re, 4'b0000}) - (SampleWidth + 1)'(dc_o.re);
  assign dc_diff_im = $signed({sample.im, 4'b0000}) - (SampleWidth + 1)'(dc_o.im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_acc_re_q <= '0;
      dc_acc_im_q <= '0;
      dc_count_q  <= '0;
    end else if (dc_restart_i) begin
      dc_count_q <= '0;
    end else if (dc_take) begin
      dc_acc_re_q <= dc_acc_re_q + (DcAccWidth'(dc_diff_re) <<< (DcMaxShift - int'(dc_shift)));
      dc_acc_im_q <= dc_acc_im_q + (DcAccWidth'(dc_diff_im) <<< (DcMaxShift - int'(dc_shift)));
      if (dc_count_q != DcCountWidth'(1 << DcMaxShift)) begin
        dc_count_q <= dc_count_q + 1'b1;
      end
    end
  end

  assign dc_o.re = dc_acc_re_q[DcMaxShift+:SampleWidth];
  assign dc_o.im = dc_acc_im_q[DcMaxShift+:SampleWidth];

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic                   square_valid_q;
  logic [SquareWidth-1:0] square_re_q;
  logic [SquareWidth-1:0] square_im_q;
  logic                   square_clip_q;

  always_ff @(posedge clk_i) begin
    if (sample_valid_i && measure_i) begin
      square_re_q   <= SquareWidth'(sample.re * sample.re);
      square_im_q   <= SquareWidth'(sample.im * sample.im);
      square_clip_q <= is_clipped(sample.re) || is_clipped(sample.im);
    end
  end

  // ---------------------------------------------------------------------------
  // Block accumulation
  // ---------------------------------------------------------------------------
  logic [    CountWidth-1:0] count_q;
  logic [   EnergyWidth-1:0] energy_q;
  logic [ClipCountWidth-1:0] clip_acc_q;
  logic [   EnergyWidth-1:0] energy_next;
  logic [ClipCountWidth-1:0] clip_next;
  logic                      block_end;
  logic                      norm_valid_q;
  logic [   EnergyWidth-1:0] block_energy_q;
  logic [ClipCountWidth-1:0] block_clips_q;

  assign energy_next = energy_q + EnergyWidth'(square_re_q) + EnergyWidth'(square_im_q);
  assign clip_next   = clip_acc_q + ClipCountWidth'(square_clip_q);
  assign block_end   = square_valid_q && !restart_i && (count_q == CountWidth'(BlockSamples - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      count_q        <= '0;
      energy_q       <= '0;
      clip_acc_q     <= '0;
      norm_valid_q   <= 1'b0;
    end else begin
      square_valid_q <= sample_valid_i && measure_i;
      norm_valid_q   <= block_end;
      if (restart_i || block_end) begin
        count_q    <= '0;
        energy_q   <= '0;
        clip_acc_q <= '0;
      end else if (square_valid_q) begin
        count_q    <= count_q + 1'b1;
        energy_q   <= energy_next;
        clip_acc_q <= clip_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_end) begin
      block_energy_q <= energy_next;
      block_clips_q  <= clip_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization: exponent and 8-bit mantissa of the block energy
  // ---------------------------------------------------------------------------
  logic [ ExponentWidth-1:0] exponent;
  logic [     MantWidth-1:0] mantissa;
  logic                      power_valid_q;
  logic [ ExponentWidth-1:0] exponent_q;
  logic [     MantWidth-1:0] mantissa_q;
  logic                      small_q;
  logic [ClipCountWidth-1:0] clips_q;

  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < EnergyWidth; bit_index++) begin
      if (block_energy_q[bit_index]) exponent = ExponentWidth'(bit_index);
    end
  end

  assign mantissa = MantWidth'(EnergyWidth'(block_energy_q << (ExponentWidth'(EnergyWidth - 1) - exponent))
                              >> (EnergyWidth - MantWidth));

  always_ff @(posedge clk_i) begin
    if (norm_valid_q) begin
      exponent_q <= exponent;
      mantissa_q <= mantissa;
      small_q    <= exponent < ExponentWidth'(BlockShift);
      clips_q    <= block_clips_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Power in 2^-3 log2 units of the mean, zero below a mean of one
  // ---------------------------------------------------------------------------
  logic [2:0] fraction;

  always_comb begin
    fraction = '0;
    for (int step = 0; step < 7; step++) begin
      if (mantissa_q >= FracThreshold[step]) fraction = 3'(step + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      block_valid_o <= 1'b0;
      power_o       <= '0;
      clips_o       <= '0;
    end else begin
      power_valid_q <= norm_valid_q;
      block_valid_o <= power_valid_q;
      if (power_valid_q) begin
        power_o <= small_q ? '0 : PowerWidth'({exponent_q - ExponentWidth'(BlockShift), fraction});
        clips_o <= clips_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block taken at the current gain
  // ---------------------------------------------------------------------------
  // A gain step restarts the block, so every block that ends after a step was
  // measured at the new gain. A step that comes while a block is still in the
  // normalization pipeline leaves that block stale.
  logic stepped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_q <= 1'b0;
      current_o <= 1'b0;
    end else begin
      if (gain_step_i) begin
        stepped_q <= 1'b1;
      end else if (block_end) begin
        stepped_q <= 1'b0;
      end

      if (gain_step_i) begin
        current_o <= 1'b0;
      end else if (power_valid_q) begin
        current_o <= !stepped_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline stages still to run, for the lane's clock gate
  // ---------------------------------------------------------------------------
  assign busy_o = square_valid_q || norm_valid_q || power_valid_q || block_valid_o;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic is_clipped(logic signed [RawWidth-1:0] value);
    return (value == {1'b1, {(RawWidth - 1) {1'b0}}}) || (value == {1'b0, {(RawWidth - 1) {1'b1}}});
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  block_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) norm_valid_q |=> !norm_valid_q [* 3]);

  step_restarts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gain_step_i |-> restart_i);
`endif

endmodule
