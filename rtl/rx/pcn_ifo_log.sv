// =============================================================================
// pcn_ifo_log.sv : log2 of the bin energy over the burst antennas
// =============================================================================

module pcn_ifo_log
  import pcn_pkg::*;
#(
    localparam int LogWidth = 12
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic                   use_i,
    input  logic    [         1:0] ant_i,
    input  logic    [BinWidth-1:0] bin_i,
    input  pcn_iq_t                sample_i,
    output logic                   valid_o,
    output logic    [BinWidth-1:0] bin_o,
    output logic    [LogWidth-1:0] log_o
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int SquareWidth = 2 * SampleWidth;
  localparam int EnergyWidth = SquareWidth + 2;
  localparam int ExponentWidth = 6;
  localparam int FractionWidth = LogWidth - ExponentWidth;
  localparam logic [1:0] LastAntenna = 2'(NumAnt - 1);

  // ---------------------------------------------------------------------------
  // Bin energy
  // ---------------------------------------------------------------------------
  logic                          s1_valid_q;
  logic                          s1_use_q;
  logic                          s1_done_q;
  logic                          s1_lead_q;
  logic        [   BinWidth-1:0] s1_bin_q;
  logic signed [SampleWidth-1:0] s1_re_q;
  logic signed [SampleWidth-1:0] s1_im_q;
  logic                          s2_valid_q;
  logic                          s2_use_q;
  logic                          s2_done_q;
  logic                          s2_lead_q;
  logic        [   BinWidth-1:0] s2_bin_q;
  logic        [SquareWidth-1:0] s2_re_sq_q;
  logic        [SquareWidth-1:0] s2_im_sq_q;
  logic                          s3_valid_q;
  logic                          s3_done_q;
  logic                          s3_lead_q;
  logic        [   BinWidth-1:0] s3_bin_q;
  logic        [SquareWidth-1:0] s3_power_q;
  logic        [EnergyWidth-1:0] sum_q;
  logic        [EnergyWidth-1:0] sum_next;
  logic                          s4_valid_q;
  logic        [   BinWidth-1:0] s4_bin_q;
  logic        [EnergyWidth-1:0] s4_energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q && s3_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_use_q  <= use_i;
      s1_done_q <= (ant_i == LastAntenna);
      s1_lead_q <= (ant_i == '0);
      s1_bin_q  <= bin_i;
      s1_re_q   <= sample_i.re;
      s1_im_q   <= sample_i.im;
    end

    s2_use_q   <= s1_use_q;
    s2_done_q  <= s1_done_q;
    s2_lead_q  <= s1_lead_q;
    s2_bin_q   <= s1_bin_q;
    s2_re_sq_q <= SquareWidth'(SquareWidth'(s1_re_q) * SquareWidth'(s1_re_q));
    s2_im_sq_q <= SquareWidth'(SquareWidth'(s1_im_q) * SquareWidth'(s1_im_q));

    s3_done_q  <= s2_done_q;
    s3_lead_q  <= s2_lead_q;
    s3_bin_q   <= s2_bin_q;
    s3_power_q <= s2_use_q ? s2_re_sq_q + s2_im_sq_q : '0;

    if (s3_valid_q) begin
      sum_q <= sum_next;
    end

    s4_bin_q    <= s3_bin_q;
    s4_energy_q <= sum_next;
  end

  // Antennas of one bin arrive in order 0..3
  assign sum_next = (s3_lead_q ? '0 : sum_q) + EnergyWidth'(s3_power_q);

  // ---------------------------------------------------------------------------
  // Leading one, mantissa and table
  // ---------------------------------------------------------------------------
  logic                     s5_valid_q;
  logic [     BinWidth-1:0] s5_bin_q;
  logic [  EnergyWidth-1:0] s5_energy_q;
  logic [ExponentWidth-1:0] s5_exponent_q;
  logic                     s5_zero_q;
  logic [ExponentWidth-1:0] leading_one;
  logic                     s6_valid_q;
  logic [     BinWidth-1:0] s6_bin_q;
  logic [ExponentWidth-1:0] s6_exponent_q;
  logic                     s6_zero_q;
  logic [FractionWidth-1:0] s6_mantissa_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bits below the leading one form the table index.
  logic [  EnergyWidth-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [FractionWidth-1:0] fraction;
  logic                     s7_valid_q;
  logic [     BinWidth-1:0] s7_bin_q;
  logic [     LogWidth-1:0] s7_log_q;

  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < EnergyWidth; bit_index++) begin
      if (s4_energy_q[bit_index]) begin
        leading_one = ExponentWidth'(bit_index);
      end
    end
  end

  assign normalized = s5_energy_q << (ExponentWidth'(EnergyWidth - 1) - s5_exponent_q);

  pcn_log2_table u_log2_table (
      .index_i   (s6_mantissa_q),
      .fraction_o(fraction)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s7_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_bin_q      <= s4_bin_q;
    s5_energy_q   <= s4_energy_q;
    s5_exponent_q <= leading_one;
    s5_zero_q     <= (s4_energy_q == '0);

    s6_bin_q      <= s5_bin_q;
    s6_exponent_q <= s5_exponent_q;
    s6_zero_q     <= s5_zero_q;
    s6_mantissa_q <= normalized[EnergyWidth-2-:FractionWidth];

    s7_bin_q      <= s6_bin_q;
    s7_log_q      <= s6_zero_q ? '0 : {s6_exponent_q, fraction};
  end

  assign valid_o = s7_valid_q;
  assign bin_o   = s7_bin_q;
  assign log_o   = s7_log_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  output_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown({bin_o, log_o}));
`endif

endmodule
