// =============================================================================
// pcn_fft_mult.sv : twiddle multiplier ahead of a radix-2^2 stage pair
// =============================================================================

module pcn_fft_mult #(
    parameter int Stage = 3,
    parameter int InWidth = 18,
    parameter int OutWidth = 19,
    parameter int Offset = 15,
    localparam int PosWidth = 12
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       step_i,
    input  logic                       restart_i,
    input  logic signed [ InWidth-1:0] in_re_i,
    input  logic signed [ InWidth-1:0] in_im_i,
    output logic signed [OutWidth-1:0] out_re_o,
    output logic signed [OutWidth-1:0] out_im_o
);

  localparam int TwiddleWidth = 16;
  localparam int Fraction = 14;
  localparam int ExponentWidth = 10;
  localparam int IndexWidth = 8;
  localparam int LocalWidth = Stage + 1;
  localparam int ProductWidth = InWidth + TwiddleWidth;
  localparam int SumWidth = ProductWidth + 1;
  localparam int ShiftedWidth = SumWidth - Fraction;
  localparam int BlockSize = 1 << PosWidth;

  // The twiddle takes three steps, so its counter runs three samples ahead
  // of the data at the multiplier input.
  localparam int Lookahead = 3;
  localparam logic [PosWidth-1:0] StartPos =
      PosWidth'((((Lookahead - Offset) % BlockSize) + BlockSize) % BlockSize);

  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (Fraction - 1);

  // ---------------------------------------------------------------------------
  // Twiddle position
  // ---------------------------------------------------------------------------
  logic [PosWidth-1:0] pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= StartPos;
    end else if (restart_i) begin
      pos_q <= StartPos;
    end else if (step_i) begin
      pos_q <= pos_q + PosWidth'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Exponent
  // ---------------------------------------------------------------------------
  // Sample p gets W_(2^(Stage+1))^(i (2 b0 + b1)) with i = p mod 2^(Stage-1),
  // b0 = bit Stage-1 and b1 = bit Stage of p, scaled to 1/1024 turns.
  logic [     PosWidth-3:0] sample;
  logic [        Stage-2:0] low;
  logic [   LocalWidth-1:0] low_twice;
  logic [   LocalWidth-1:0] low_once;
  logic [   LocalWidth-1:0] exponent_local;
  logic [ExponentWidth-1:0] exponent_q;

  assign sample         = pos_q[PosWidth-1:2];
  assign low            = sample[Stage-2:0];
  assign low_twice      = sample[Stage-1] ? {1'b0, low, 1'b0} : '0;
  assign low_once       = sample[Stage] ? LocalWidth'(low) : '0;
  assign exponent_local = low_twice + low_once;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      exponent_q <= ExponentWidth'(exponent_local) << (ExponentWidth - 1 - Stage);
    end
  end

  // ---------------------------------------------------------------------------
  // Quarter-wave table and quadrant
  // ---------------------------------------------------------------------------
  logic signed [TwiddleWidth-1:0] table_cos;
  logic signed [TwiddleWidth-1:0] table_sin;
  logic signed [TwiddleWidth-1:0] cos_q;
  logic signed [TwiddleWidth-1:0] sin_q;
  logic        [             1:0] quadrant_q;
  logic signed [TwiddleWidth-1:0] twiddle_re_q;
  logic signed [TwiddleWidth-1:0] twiddle_im_q;

  pcn_fft_twiddle u_twiddle (
      .index_i(exponent_q[IndexWidth-1:0]),
      .cos_o  (table_cos),
      .sin_o  (table_sin)
  );

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      cos_q      <= table_cos;
      sin_q      <= table_sin;
      quadrant_q <= exponent_q[ExponentWidth-1:IndexWidth];
    end
  end

  // exp(-j 2 pi (256 q + r) / 1024) = (-j)^q (cos - j sin)
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      unique case (quadrant_q)
        2'd0: begin
          twiddle_re_q <= cos_q;
          twiddle_im_q <= -sin_q;
        end
        2'd1: begin
          twiddle_re_q <= -sin_q;
          twiddle_im_q <= -cos_q;
        end
        2'd2: begin
          twiddle_re_q <= -cos_q;
          twiddle_im_q <= sin_q;
        end
        default: begin
          twiddle_re_q <= sin_q;
          twiddle_im_q <= cos_q;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic signed [ProductWidth-1:0] product_rr_q;
  logic signed [ProductWidth-1:0] product_ii_q;
  logic signed [ProductWidth-1:0] product_ri_q;
  logic signed [ProductWidth-1:0] product_ir_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      product_rr_q <= in_re_i * twiddle_re_q;
      product_ii_q <= in_im_i * twiddle_im_q;
      product_ri_q <= in_re_i * twiddle_im_q;
      product_ir_q <= in_im_i * twiddle_re_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sum and rounding
  // ---------------------------------------------------------------------------
  logic signed [    SumWidth-1:0] sum_re;
  logic signed [    SumWidth-1:0] sum_im;
  logic signed [ShiftedWidth-1:0] shifted_re;
  logic signed [ShiftedWidth-1:0] shifted_im;

  assign sum_re     = SumWidth'(product_rr_q) - SumWidth'(product_ii_q) + Half;
  assign sum_im     = SumWidth'(product_ri_q) + SumWidth'(product_ir_q) + Half;
  assign shifted_re = ShiftedWidth'(sum_re >>> Fraction);
  assign shifted_im = ShiftedWidth'(sum_im >>> Fraction);

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      out_re_o <= OutWidth'(shifted_re);
      out_im_o <= OutWidth'(shifted_im);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only
  // Lines start with arbitrary contents, so the check waits until every
  // sample at the multiplier descends from inputs taken after reset.
  localparam int SettleSteps = Offset + BlockSize;

  int   settle_count;
  logic rotated_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count <= 0;
    end else if (step_i && settle_count < SettleSteps) begin
      settle_count <= settle_count + 1;
    end
  end

  assign rotated_fits = shifted_re == ShiftedWidth'(OutWidth'(shifted_re)) &&
                        shifted_im == ShiftedWidth'(OutWidth'(shifted_im));

  // The word-growth plan keeps every rotated sample inside OutWidth bits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_i && settle_count == SettleSteps |-> rotated_fits)
  else $error("twiddle product exceeds %0d bits", OutWidth);
`endif

endmodule
