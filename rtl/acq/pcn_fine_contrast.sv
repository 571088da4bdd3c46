// =============================================================================
// pcn_fine_contrast.sv : peak contrast test of the fine search winner
// =============================================================================

module pcn_fine_contrast #(
    localparam int NumWidth   = 83,
    localparam int DenWidth   = 82,
    localparam int CrossWidth = 84,
    localparam int ProdWidth  = 2 * CrossWidth
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic [           3:0] contrast_i,
    // numerator and denominator of every candidate
    input  logic                  metric_valid_i,
    input  logic [  NumWidth-1:0] metric_num_i,
    input  logic [  DenWidth-1:0] metric_den_i,
    // winner known, arg max idle
    input  logic                  start_i,
    // products of the arg max multipliers
    output logic                  issue_o,
    output logic [CrossWidth-1:0] operand_num_o,
    output logic [CrossWidth-1:0] operand_den_o,
    input  logic                  product_valid_i,
    input  logic [ ProdWidth-1:0] product_lhs_i,
    input  logic [ ProdWidth-1:0] product_rhs_i,
    output logic                  done_o,
    output logic                  pass_o
);

  localparam int SumBits = 6;
  localparam int SumNumWidth = NumWidth + SumBits;
  localparam int SumDenWidth = DenWidth + SumBits;
  localparam int LowWidth = 44;
  localparam int NumHighWidth = SumNumWidth - LowWidth;
  localparam int DenHighWidth = SumDenWidth - LowWidth;
  localparam int ScaledWidth = SumNumWidth + 4;
  localparam int ScaledKeep = CrossWidth - 1;
  localparam int DenKeep = CrossWidth;
  localparam int ScaledShiftWidth = 4;
  localparam int DenShiftWidth = 3;
  localparam int CompareWidth = ProdWidth + (1 << ScaledShiftWidth);
  localparam int PositionWidth = $clog2(ScaledWidth);

  typedef enum logic [2:0] {
    ContrastSum,
    ContrastScale,
    ContrastNormalize,
    ContrastShift,
    ContrastRound,
    ContrastWait,
    ContrastDone
  } contrast_e;

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  // Each sum is split at LowWidth with the low carry added one cycle later,
  // so a sum is exact one cycle after its last candidate.
  logic [    LowWidth-1:0] num_low_q;
  logic [NumHighWidth-1:0] num_high_q;
  logic                    num_carry_q;
  logic [    LowWidth-1:0] den_low_q;
  logic [DenHighWidth-1:0] den_high_q;
  logic                    den_carry_q;
  logic [ SumNumWidth-1:0] num_add;
  logic [ SumDenWidth-1:0] den_add;

  assign num_add = metric_valid_i ? SumNumWidth'(metric_num_i) : '0;
  assign den_add = metric_valid_i ? SumDenWidth'(metric_den_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_low_q   <= '0;
      num_high_q  <= '0;
      num_carry_q <= 1'b0;
      den_low_q   <= '0;
      den_high_q  <= '0;
      den_carry_q <= 1'b0;
    end else if (clear_i) begin
      num_low_q   <= '0;
      num_high_q  <= '0;
      num_carry_q <= 1'b0;
      den_low_q   <= '0;
      den_high_q  <= '0;
      den_carry_q <= 1'b0;
    end else begin
      {num_carry_q, num_low_q} <= (LowWidth + 1)'(num_low_q) + (LowWidth + 1)'(num_add[LowWidth-1:0]);
      num_high_q <= num_high_q + num_add[SumNumWidth-1:LowWidth] + NumHighWidth'(num_carry_q);
      {den_carry_q, den_low_q} <= (LowWidth + 1)'(den_low_q) + (LowWidth + 1)'(den_add[LowWidth-1:0]);
      den_high_q <= den_high_q + den_add[SumDenWidth-1:LowWidth] + DenHighWidth'(den_carry_q);
    end
  end

  logic [SumNumWidth-1:0] sum_num;
  logic [SumDenWidth-1:0] sum_den;

  assign sum_num = {num_high_q, num_low_q};
  assign sum_den = {den_high_q, den_low_q};

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  contrast_e       state_q;
  logic      [1:0] scale_bit_q;
  logic            issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ContrastSum;
      scale_bit_q <= '0;
      issue_q     <= 1'b0;
    end else if (clear_i) begin
      state_q     <= ContrastSum;
      scale_bit_q <= '0;
      issue_q     <= 1'b0;
    end else begin
      issue_q <= 1'b0;
      unique case (state_q)
        ContrastSum: begin
          if (start_i) begin
            state_q     <= ContrastScale;
            scale_bit_q <= 2'd3;
          end
        end
        ContrastScale: begin
          scale_bit_q <= scale_bit_q - 1'b1;
          if (scale_bit_q == '0) begin
            state_q <= ContrastNormalize;
          end
        end
        ContrastNormalize: begin
          state_q <= ContrastShift;
        end
        ContrastShift: begin
          state_q <= ContrastRound;
        end
        ContrastRound: begin
          state_q <= ContrastWait;
          issue_q <= 1'b1;
        end
        ContrastWait: begin
          if (product_valid_i) begin
            state_q <= ContrastDone;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CONTRAST x sum of numerators, one bit per cycle
  // ---------------------------------------------------------------------------
  logic [ScaledWidth-1:0] scaled_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ContrastSum) begin
      scaled_q <= '0;
    end else if (state_q == ContrastScale) begin
      scaled_q <= (scaled_q << 1) + (contrast_i[scale_bit_q] ? ScaledWidth'(sum_num) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reduction to the multiplier width
  // ---------------------------------------------------------------------------
  // The scaled sum keeps one bit of headroom for its rounding up, the
  // denominator sum is rounded down, so the test can only become harder.
  function automatic logic [PositionWidth-1:0] top_bit(logic [ScaledWidth-1:0] value);
    logic [PositionWidth-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < ScaledWidth; bit_index++) begin
      if (value[bit_index]) begin
        position = PositionWidth'(bit_index);
      end
    end
    return position;
  endfunction

  logic [ScaledShiftWidth-1:0] scaled_shift_q;
  logic [   DenShiftWidth-1:0] den_shift_q;
  logic [      CrossWidth-1:0] scaled_kept_q;
  logic                        scaled_rest_q;
  logic [      CrossWidth-1:0] operand_num_q;
  logic [      CrossWidth-1:0] operand_den_q;

  always_ff @(posedge clk_i) begin
    logic [PositionWidth-1:0] scaled_top;
    logic [PositionWidth-1:0] den_top;
    if (state_q == ContrastNormalize) begin
      scaled_top = top_bit(scaled_q);
      den_top    = top_bit(ScaledWidth'(sum_den));
      scaled_shift_q <= (scaled_top >= PositionWidth'(ScaledKeep))
          ? ScaledShiftWidth'(scaled_top - PositionWidth'(ScaledKeep - 1)) : '0;
      den_shift_q <= (den_top >= PositionWidth'(DenKeep))
          ? DenShiftWidth'(den_top - PositionWidth'(DenKeep - 1)) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [ScaledWidth-1:0] rest_mask;
    if (state_q == ContrastShift) begin
      rest_mask = (ScaledWidth'(1) << scaled_shift_q) - ScaledWidth'(1);
      scaled_kept_q <= CrossWidth'(scaled_q >> scaled_shift_q);
      scaled_rest_q <= |(scaled_q & rest_mask);
      operand_den_q <= CrossWidth'(sum_den >> den_shift_q);
    end
    if (state_q == ContrastRound) begin
      operand_num_q <= scaled_kept_q + CrossWidth'(scaled_rest_q);
    end
  end

  assign issue_o       = issue_q;
  assign operand_num_o = operand_num_q;
  assign operand_den_o = operand_den_q;

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  // The left product carries the factor 4 and the denominator shift, the
  // right one the shift of the scaled sum.
  logic [CompareWidth-1:0] lhs;
  logic [CompareWidth-1:0] rhs;
  logic                    pass_q;

  assign lhs = CompareWidth'(product_lhs_i) << (den_shift_q + 3'd2);
  assign rhs = CompareWidth'(product_rhs_i) << scaled_shift_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ContrastWait && product_valid_i) begin
      pass_q <= lhs >= rhs;
    end
  end

  assign done_o = state_q == ContrastDone;
  assign pass_o = pass_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  sums_settled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !metric_valid_i && !num_carry_q && !den_carry_q);

  no_candidate_after_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    state_q != ContrastSum |-> !metric_valid_i);

  product_awaited_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    product_valid_i |-> state_q == ContrastWait);

  operand_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_q |-> operand_num_q <= CrossWidth'(1) << ScaledKeep);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
