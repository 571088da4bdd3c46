// =============================================================================
// pcn_recip.sv : pipelined reciprocal, seed table and Newton step
// =============================================================================

module pcn_recip #(
    parameter type user_t = logic,
    localparam int InWidth    = 32,
    localparam int RecipWidth = 18,
    localparam int ShiftWidth = 5
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  logic  [   InWidth-1:0] in_value_i,
    input  user_t                  in_user_i,
    output logic                   out_valid_o,
    output logic  [RecipWidth-1:0] out_recip_o,
    output logic  [ShiftWidth-1:0] out_shift_o,
    output logic                   out_zero_o,
    output user_t                  out_user_o
);

  // ---------------------------------------------------------------------------
  // Widths and seed table
  // ---------------------------------------------------------------------------
  localparam int Stages = 7;
  localparam int IndexWidth = 8;
  localparam int SeedEntries = 2 ** IndexWidth;
  localparam int SeedWidth = 12;
  localparam int SeedScale = 2 ** (SeedWidth + IndexWidth + 2);
  localparam int MantissaFraction = 20;
  localparam int MantissaWidth = MantissaFraction + 1;
  localparam int ProductWidth = MantissaWidth + SeedWidth;
  localparam int ProductFraction = MantissaFraction + SeedWidth;
  localparam int CorrectionFraction = 24;
  localparam int CorrectionWidth = CorrectionFraction + 1;
  localparam int NewtonWidth = SeedWidth + CorrectionWidth;
  localparam int NewtonFraction = SeedWidth + CorrectionFraction;
  localparam int RoundShift = NewtonFraction - RecipWidth;
  typedef logic [SeedEntries-1:0][SeedWidth-1:0] seed_table_t;

  // Entry i is 2^SeedWidth over the interval midpoint 1 + (2i + 1) / 512, rounded
  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    for (int i = 0; i < SeedEntries; i++) begin
      table_value[i] = SeedWidth'((SeedScale / (2 * (i + SeedEntries) + 1) + 1) / 2);
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = build_seed_table();

  // ---------------------------------------------------------------------------
  // Valid and side band
  // ---------------------------------------------------------------------------
  logic  [Stages-1:0] valid_q;
  user_t [Stages-1:0] user_q;
  logic  [Stages-1:0] zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    user_q <= {user_q[Stages-2:0], in_user_i};
    zero_q <= {zero_q[Stages-2:0], in_value_i == '0};
  end

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  logic [ShiftWidth-1:0] lead;
  logic [   InWidth-1:0] value_s1;
  logic [ShiftWidth-1:0] lead_s1;

  always_comb begin
    lead = '0;
    for (int i = 0; i < InWidth; i++) begin
      if (in_value_i[i]) begin
        lead = ShiftWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    value_s1 <= in_value_i;
    lead_s1  <= lead;
  end

  // ---------------------------------------------------------------------------
  // Normalize to [1, 2)
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Bits below the mantissa width are dropped
  logic [      InWidth-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [MantissaWidth-1:0] mantissa_s2;
  logic [   ShiftWidth-1:0] lead_s2;

  assign normalized = value_s1 << (ShiftWidth'(InWidth - 1) - lead_s1);

  always_ff @(posedge clk_i) begin
    mantissa_s2 <= normalized[InWidth-1-:MantissaWidth];
    lead_s2 <= lead_s1;
  end

  // ---------------------------------------------------------------------------
  // Seed lookup
  // ---------------------------------------------------------------------------
  logic [   IndexWidth-1:0] seed_index;
  logic [    SeedWidth-1:0] seed_s3;
  logic [MantissaWidth-1:0] mantissa_s3;
  logic [   ShiftWidth-1:0] lead_s3;

  assign seed_index = mantissa_s2[MantissaFraction-1-:IndexWidth];

  always_ff @(posedge clk_i) begin
    seed_s3 <= SeedTable[seed_index];
    mantissa_s3 <= mantissa_s2;
    lead_s3 <= lead_s2;
  end

  // ---------------------------------------------------------------------------
  // Newton step, m x r0
  // ---------------------------------------------------------------------------
  logic [ProductWidth-1:0] product_s4;
  logic [   SeedWidth-1:0] seed_s4;
  logic [  ShiftWidth-1:0] lead_s4;

  always_ff @(posedge clk_i) begin
    product_s4 <= mantissa_s3 * seed_s3;
    seed_s4    <= seed_s3;
    lead_s4    <= lead_s3;
  end

  // ---------------------------------------------------------------------------
  // Newton step, 2 - m x r0
  // ---------------------------------------------------------------------------
  localparam logic [ProductWidth:0] Two = (ProductWidth + 1)'(2) << ProductFraction;

  // verilator lint_off UNUSEDSIGNAL
  // The correction is within 2^-8 of one, so its top bit and low bits are dropped
  logic [     ProductWidth:0] correction_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [CorrectionWidth-1:0] correction_s5;
  logic [      SeedWidth-1:0] seed_s5;
  logic [     ShiftWidth-1:0] lead_s5;

  assign correction_full = Two - {1'b0, product_s4};

  always_ff @(posedge clk_i) begin
    correction_s5 <= correction_full[ProductFraction-CorrectionFraction+:CorrectionWidth];
    seed_s5       <= seed_s4;
    lead_s5       <= lead_s4;
  end

  // ---------------------------------------------------------------------------
  // Newton step, r0 x (2 - m x r0)
  // ---------------------------------------------------------------------------
  logic [NewtonWidth-1:0] newton_s6;
  logic [ ShiftWidth-1:0] lead_s6;

  always_ff @(posedge clk_i) begin
    newton_s6 <= seed_s5 * correction_s5;
    lead_s6   <= lead_s5;
  end

  // ---------------------------------------------------------------------------
  // Round to the output width
  // ---------------------------------------------------------------------------
  localparam logic [NewtonWidth:0] Half = (NewtonWidth + 1)'(1) << (RoundShift - 1);

  logic [ NewtonWidth:0] rounded;
  logic [RecipWidth-1:0] recip_s7;
  logic [ShiftWidth-1:0] lead_s7;

  assign rounded = ({1'b0, newton_s6} + Half) >> RoundShift;

  always_ff @(posedge clk_i) begin
    recip_s7 <= (rounded >= (NewtonWidth + 1)'(2 ** RecipWidth)) ? '1 : rounded[RecipWidth-1:0];
    lead_s7  <= lead_s6;
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_recip_o = recip_s7;
  assign out_shift_o = lead_s7;
  assign out_zero_o  = zero_q[Stages-1];
  assign out_user_o  = user_q[Stages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The Newton result never exceeds 1 / m, so the mantissa stays below one
  recip_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_zero_o |-> out_recip_o[RecipWidth-1])
  else $error("reciprocal mantissa below one half");
`endif

endmodule
