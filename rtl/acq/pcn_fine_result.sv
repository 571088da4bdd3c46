// =============================================================================
// pcn_fine_result.sv : metric peak, energies and antenna masks
// =============================================================================

module pcn_fine_result #(
    localparam int NumAnt      = pcn_pkg::NumAnt,
    localparam int EnergyWidth = 40,
    localparam int NumWidth    = 83,
    localparam int DenWidth    = 82,
    localparam int PowerWidth  = pcn_pkg::PowerWidth,
    localparam int ExpWidth    = pcn_pkg::ExpWidth,
    localparam int ClipWidth   = pcn_pkg::ClipWidth
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    abort_i,
    input  logic                                    start_i,
    input  logic [     NumAnt-1:0]                  ant_mask_i,
    input  logic [     NumAnt-1:0]                  job_ant_mask_i,
    input  logic [            3:0]                  dead_shift_i,
    input  logic [   NumWidth-1:0]                  num_i,
    input  logic [   DenWidth-1:0]                  den_i,
    input  logic [     NumAnt-1:0][EnergyWidth-1:0] r_i,
    // clip counts at the winner, after start_i
    input  logic                                    clip_valid_i,
    input  logic [     NumAnt-1:0][  ClipWidth-1:0] clip_count_i,
    input  logic [2*ClipWidth-1:0]                  clip_limit_i,
    input  logic [     NumAnt-1:0]                  clip_early_i,
    // squares of the winner per antenna, after start_i
    input  logic                                    parts_valid_i,
    input  logic [     NumAnt-1:0][   NumWidth-1:0] num_part_i,
    input  logic [     NumAnt-1:0][   DenWidth-1:0] den_part_i,
    output logic                                    done_o,
    output logic [           15:0]                  metric_peak_o,
    output logic [     NumAnt-1:0][ PowerWidth-1:0] power_o,
    output logic [     NumAnt-1:0]                  dead_mask_o,
    output logic [     NumAnt-1:0]                  sat_mask_o,
    output logic                                    mask_cleared_o,
    output logic [   ExpWidth-1:0]                  fft_exp_o
);

  localparam int QuotientBits = 16;
  localparam int RemWidth = DenWidth + 2;
  localparam int PowerShift = 20;
  localparam int ShiftedWidth = EnergyWidth + 15;
  localparam int BitWidth = $clog2(EnergyWidth);
  localparam int ExpLowBit = 22;
  localparam int ExpOffset = 21;
  localparam int ExpMax = 10;
  localparam int RateWidth = 2 * ClipWidth;
  localparam int SpanShift = 10;
  localparam int KeptWidth = NumWidth + 2;

  // ---------------------------------------------------------------------------
  // Metric peak by restoring division
  // ---------------------------------------------------------------------------
  // A numerator at or above the denominator gives M >= 1, which saturates.
  typedef enum logic [1:0] {
    DivIdle,
    DivRun,
    DivDone
  } div_e;

  div_e                    div_state_q;
  logic [             4:0] div_count_q;
  logic [    RemWidth-1:0] rem_q;
  logic [    RemWidth-1:0] den_q;
  logic [QuotientBits-1:0] quotient_q;
  logic [    RemWidth-1:0] rem_shifted;
  logic                    rem_fits;

  assign rem_shifted = rem_q << 1;
  assign rem_fits    = rem_shifted >= den_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_state_q <= DivIdle;
      div_count_q <= '0;
    end else if (abort_i) begin
      div_state_q <= DivIdle;
    end else begin
      unique case (div_state_q)
        DivIdle: begin
          if (start_i) begin
            div_state_q <= (RemWidth'(num_i) >= RemWidth'(den_i)) ? DivDone : DivRun;
            div_count_q <= 5'(QuotientBits - 1);
          end
        end
        DivRun: begin
          div_count_q <= div_count_q - 1'b1;
          if (div_count_q == '0) begin
            div_state_q <= DivDone;
          end
        end
        default: begin
          if (start_i) begin
            div_state_q <= (RemWidth'(num_i) >= RemWidth'(den_i)) ? DivDone : DivRun;
            div_count_q <= 5'(QuotientBits - 1);
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q      <= RemWidth'(num_i);
      den_q      <= RemWidth'(den_i);
      quotient_q <= (RemWidth'(num_i) >= RemWidth'(den_i)) ? '1 : '0;
    end else if (div_state_q == DivRun) begin
      rem_q      <= rem_fits ? rem_shifted - den_q : rem_shifted;
      quotient_q <= {quotient_q[QuotientBits-2:0], rem_fits};
    end
  end

  // ---------------------------------------------------------------------------
  // Energies and antenna masks
  // ---------------------------------------------------------------------------
  // Saturation comes first, because only antennas that are not saturated
  // set the reference of the dead test. That reference is also the largest
  // energy of the burst mask, since its own antenna is never dead.
  logic [     NumAnt-1:0][EnergyWidth-1:0] r_q;
  logic [     NumAnt-1:0][  RateWidth-1:0] clip_rate;
  logic                                    sat_valid_q;
  logic [     NumAnt-1:0]                  sat_q;
  logic                                    reference_valid_q;
  logic [EnergyWidth-1:0]                  reference_q;
  logic                                    dead_valid_q;
  logic [     NumAnt-1:0]                  dead_q;
  logic [     NumAnt-1:0][ PowerWidth-1:0] power_q;
  logic [   ExpWidth-1:0]                  fft_exp_q;

  function automatic logic [BitWidth-1:0] top_bit(logic [EnergyWidth-1:0] value);
    logic [BitWidth-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < EnergyWidth; bit_index++) begin
      if (value[bit_index]) begin
        position = BitWidth'(bit_index);
      end
    end
    return position;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_valid_q       <= 1'b0;
      reference_valid_q <= 1'b0;
      dead_valid_q      <= 1'b0;
    end else if (abort_i || start_i) begin
      sat_valid_q       <= 1'b0;
      reference_valid_q <= 1'b0;
      dead_valid_q      <= 1'b0;
    end else begin
      sat_valid_q       <= clip_valid_i;
      reference_valid_q <= sat_valid_q;
      if (reference_valid_q) begin
        dead_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int ant = 0; ant < NumAnt; ant++) begin
        r_q[ant] <= ant_mask_i[ant] ? r_i[ant] : '0;
      end
    end
  end

  // Saturated above SAT_LIMIT clips per 1,023 samples at the final gain, or
  // by a clip before it
  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_rate
    assign clip_rate[ant] = (RateWidth'(clip_count_i[ant]) << SpanShift)
        - RateWidth'(clip_count_i[ant]);
  end

  always_ff @(posedge clk_i) begin
    if (clip_valid_i) begin
      for (int ant = 0; ant < NumAnt; ant++) begin
        sat_q[ant] <= ant_mask_i[ant] && ((clip_rate[ant] > clip_limit_i) || clip_early_i[ant]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic [EnergyWidth-1:0] reference;
    if (sat_valid_q) begin
      reference = '0;
      for (int ant = 0; ant < NumAnt; ant++) begin
        if (!sat_q[ant] && r_q[ant] > reference) begin
          reference = r_q[ant];
        end
      end
      reference_q <= reference;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [BitWidth-1:0] position;
    if (reference_valid_q) begin
      for (int ant = 0; ant < NumAnt; ant++) begin
        dead_q[ant] <= ant_mask_i[ant]
            && ((ShiftedWidth'(r_q[ant]) << dead_shift_i) < ShiftedWidth'(reference_q));
        power_q[ant] <= (r_q[ant] >> PowerShift) > EnergyWidth'(16'hFFFF) ? 16'hFFFF
            : PowerWidth'(r_q[ant] >> PowerShift);
      end
      position = top_bit(reference_q);
      if (reference_q == '0 || position <= BitWidth'(ExpLowBit)) begin
        fft_exp_q <= '0;
      end else if (((position - BitWidth'(ExpOffset)) >> 1) > BitWidth'(ExpMax)) begin
        fft_exp_q <= ExpWidth'(ExpMax);
      end else begin
        fft_exp_q <= ExpWidth'((position - BitWidth'(ExpOffset)) >> 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Burst mask tests
  // ---------------------------------------------------------------------------
  // Both tests act only once an antenna of the job is lost to the burst. The
  // metric over the burst mask is 4 x sum |P1_a|^2 against 3 x sum R_a^2 at
  // the winner, with the squares of the arg max, one adder stage each.
  logic [   NumAnt-1:0] burst;
  logic                 kept_go;
  logic                 kept_started_q;
  logic                 kept_sum_valid_q;
  logic                 kept_scale_valid_q;
  logic                 masks_done_q;
  logic [   NumAnt-1:0] burst_q;
  logic                 saturated_q;
  logic                 single_q;
  logic [KeptWidth-1:0] kept_num_q;
  logic [KeptWidth-1:0] kept_den_q;
  logic [KeptWidth-1:0] kept_num4_q;
  logic [KeptWidth-1:0] kept_den3_q;
  logic                 cleared_q;

  assign burst   = ant_mask_i & ~dead_q & ~sat_q;
  assign kept_go = dead_valid_q && parts_valid_i && !kept_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_started_q     <= 1'b0;
      kept_sum_valid_q   <= 1'b0;
      kept_scale_valid_q <= 1'b0;
      masks_done_q       <= 1'b0;
    end else if (abort_i || start_i) begin
      kept_started_q     <= 1'b0;
      kept_sum_valid_q   <= 1'b0;
      kept_scale_valid_q <= 1'b0;
      masks_done_q       <= 1'b0;
    end else begin
      if (kept_go) begin
        kept_started_q <= 1'b1;
      end
      kept_sum_valid_q   <= kept_go;
      kept_scale_valid_q <= kept_sum_valid_q;
      if (kept_scale_valid_q) begin
        masks_done_q <= 1'b1;
      end
    end
  end

  // Sums over the burst mask and the one-antenna test
  always_ff @(posedge clk_i) begin
    logic [KeptWidth-1:0] num;
    logic [KeptWidth-1:0] den;
    if (kept_go) begin
      num = '0;
      den = '0;
      for (int ant = 0; ant < NumAnt; ant++) begin
        if (burst[ant]) begin
          num = num + KeptWidth'(num_part_i[ant]);
          den = den + KeptWidth'(den_part_i[ant]);
        end
      end
      kept_num_q  <= num;
      kept_den_q  <= den;
      burst_q     <= burst;
      saturated_q <= sat_q != '0;
      single_q    <= $onehot(burst) && ((sat_q != '0) || ((job_ant_mask_i & ~ant_mask_i) != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (kept_sum_valid_q) begin
      kept_num4_q <= kept_num_q << 2;
      kept_den3_q <= kept_den_q + (kept_den_q << 1);
    end
    if (kept_scale_valid_q) begin
      cleared_q <= (burst_q != '0) && (single_q || (saturated_q && kept_num4_q < kept_den3_q));
    end
  end

  assign done_o         = (div_state_q == DivDone) && masks_done_q && !start_i;
  assign metric_peak_o  = quotient_q;
  assign power_o        = power_q;
  assign dead_mask_o    = dead_q;
  assign sat_mask_o     = sat_q;
  assign mask_cleared_o = cleared_q;
  assign fft_exp_o      = fft_exp_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  clips_after_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clip_valid_i |-> div_state_q != DivIdle && !start_i);

  one_clip_result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clip_valid_i |-> !masks_done_q && !sat_valid_q && !reference_valid_q && !dead_valid_q);

  // An emptied burst mask needs a lost antenna of the job
  cleared_needs_loss_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      masks_done_q
  ) && mask_cleared_o |-> (sat_mask_o != '0) || ((job_ant_mask_i & ~ant_mask_i) != '0));

  // The metric test acts only with a saturated antenna of the search mask
  metric_test_needs_saturation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      masks_done_q
  ) && mask_cleared_o && !single_q |-> (sat_mask_o & ant_mask_i) != '0);

  // The one-antenna test leaves a mask of two or more antennas alone
  single_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      masks_done_q
  ) && single_q |-> $onehot(
      burst_q
  ));

  cleared_mask_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      masks_done_q
  ) && mask_cleared_o |-> burst_q != '0 && burst_q == (ant_mask_i & ~dead_mask_o & ~sat_mask_o));

  search_mask_in_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (ant_mask_i & ~job_ant_mask_i) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
