// =============================================================================
// pcn_cordic.sv : pipelined CORDIC, rotation or vectoring
// =============================================================================

module pcn_cordic #(
    parameter  int Width      = 16,
    parameter  int Iterations = 16,
    parameter  bit Vectoring  = 1'b0,
    parameter  int OutShift   = 0,
    localparam int AngleWidth = pcn_pkg::AngleWidth,
    localparam int Latency    = Iterations + 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic signed [     Width-1:0] in_x_i,
    input  logic signed [     Width-1:0] in_y_i,
    input  logic        [AngleWidth-1:0] in_angle_i,
    output logic                         out_valid_o,
    output logic signed [     Width-1:0] out_x_o,
    output logic signed [     Width-1:0] out_y_o,
    output logic        [AngleWidth-1:0] out_angle_o
);

  // ---------------------------------------------------------------------------
  // Word widths
  // ---------------------------------------------------------------------------
  // Short vectors would lose angle accuracy to the truncated shifts
  localparam int VectorGuard = Vectoring ? 6 : 0;
  localparam int GuardBits = $clog2(Iterations) + 2 + VectorGuard;
  localparam int DataWidth = Width + 2 + GuardBits;
  localparam int AngleGuard = $clog2(Iterations) + 2;
  localparam int ZWidth = AngleWidth + AngleGuard;
  localparam int GainFrac = Width + 2;
  localparam int GainLowBits = GainFrac / 2;
  localparam int GainHighBits = GainFrac - GainLowBits;
  localparam int ProductWidth = DataWidth + GainFrac + 1;
  localparam int RoundShift = GuardBits + GainFrac + OutShift;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam real Pi = 3.14159265358979323846;

  function automatic logic [ZWidth-1:0] atan_step(int step);
    real turns;
    turns = $atan(2.0 ** (-step)) / (2.0 * Pi);
    return ZWidth'(longint'($floor(turns * (2.0 ** ZWidth) + 0.5)));
  endfunction

  function automatic longint gain_scaled();
    real gain;
    gain = 1.0;
    for (int step = 0; step < Iterations; step++) begin
      gain = gain / $sqrt(1.0 + 2.0 ** (-2 * step));
    end
    return longint'($floor(gain * (2.0 ** GainFrac) + 0.5));
  endfunction

  localparam longint GainScaled = gain_scaled();
  localparam logic [GainLowBits-1:0] GainLow = GainLowBits'(GainScaled);
  localparam logic [GainHighBits-1:0] GainHigh = GainHighBits'(GainScaled >>> GainLowBits);
  localparam logic [ZWidth-1:0] QuarterTurn = ZWidth'(1) << (ZWidth - 2);

  typedef logic signed [DataWidth-1:0] data_t;
  typedef logic [ZWidth-1:0] zangle_t;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[Latency-1];

  // ---------------------------------------------------------------------------
  // Quadrant fold
  // ---------------------------------------------------------------------------
  data_t   x_in;
  data_t   y_in;
  data_t   x_fold;
  data_t   y_fold;
  zangle_t z_fold;

  assign x_in = data_t'(in_x_i) <<< GuardBits;
  assign y_in = data_t'(in_y_i) <<< GuardBits;

  if (Vectoring) begin : g_fold_vector
    // verilator lint_off UNUSEDSIGNAL
    // The rotation angle has no use when vectoring.
    logic unused_angle;
    assign unused_angle = ^in_angle_i;
    // verilator lint_on UNUSEDSIGNAL

    // Left half-plane inputs turn by a quarter so the residual angle stays
    // within the convergence range of the micro-rotations.
    always_comb begin
      x_fold = x_in;
      y_fold = y_in;
      z_fold = '0;
      if (in_x_i < 0) begin
        if (in_y_i >= 0) begin
          x_fold = y_in;
          y_fold = -x_in;
          z_fold = QuarterTurn;
        end else begin
          x_fold = -y_in;
          y_fold = x_in;
          z_fold = -QuarterTurn;
        end
      end
    end
  end else begin : g_fold_rotate
    logic [1:0] quadrant;

    // Nearest quarter turn
    assign quadrant = in_angle_i[AngleWidth-1-:2] + 2'(in_angle_i[AngleWidth-3]);

    always_comb begin
      z_fold = zangle_t'(in_angle_i) << AngleGuard;
      z_fold[ZWidth-1-:2] = z_fold[ZWidth-1-:2] - quadrant;
      unique case (quadrant)
        2'd0: begin
          x_fold = x_in;
          y_fold = y_in;
        end
        2'd1: begin
          x_fold = -y_in;
          y_fold = x_in;
        end
        2'd2: begin
          x_fold = -x_in;
          y_fold = -y_in;
        end
        default: begin
          x_fold = y_in;
          y_fold = -x_in;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  data_t   x_q[Iterations+1];
  data_t   y_q[Iterations+1];
  zangle_t z_q[Iterations+1];

  // Stages load only behind a valid input, which keeps idle lanes quiet
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      x_q[0] <= x_fold;
      y_q[0] <= y_fold;
      z_q[0] <= z_fold;
    end
  end

  for (genvar step = 0; step < Iterations; step++) begin : g_step
    localparam zangle_t Atan = atan_step(step);
    logic turn_down;

    if (Vectoring) begin : g_vector
      assign turn_down = !y_q[step][DataWidth-1];
    end else begin : g_rotate
      assign turn_down = z_q[step][ZWidth-1];
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[step]) begin
        if (turn_down) begin
          x_q[step+1] <= x_q[step] + (y_q[step] >>> step);
          y_q[step+1] <= y_q[step] - (x_q[step] >>> step);
          z_q[step+1] <= z_q[step] + Atan;
        end else begin
          x_q[step+1] <= x_q[step] - (y_q[step] >>> step);
          y_q[step+1] <= y_q[step] + (x_q[step] >>> step);
          z_q[step+1] <= z_q[step] - Atan;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain compensation
  // ---------------------------------------------------------------------------
  // The gain constant is split in two halves so that each partial product
  // stays near a 16 x 16 multiply and has its own register stage. OutShift
  // joins the final rounding, so a scaled output is rounded only once.
  logic signed [ProductWidth-1:0] x_high_q;
  logic signed [ProductWidth-1:0] x_low_q;
  logic signed [ProductWidth-1:0] y_high_q;
  logic signed [ProductWidth-1:0] y_low_q;
  zangle_t                        z_gain_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[Iterations]) begin
      x_high_q <= ProductWidth'(x_q[Iterations]) * $signed({1'b0, GainHigh});
      x_low_q  <= ProductWidth'(x_q[Iterations]) * $signed({1'b0, GainLow});
      y_high_q <= ProductWidth'(y_q[Iterations]) * $signed({1'b0, GainHigh});
      y_low_q  <= ProductWidth'(y_q[Iterations]) * $signed({1'b0, GainLow});
      z_gain_q <= z_q[Iterations];
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [ProductWidth-1:0] RoundHalf = ProductWidth'(1) <<< (RoundShift - 1);
  localparam logic signed [ProductWidth-1:0] OutMax = (ProductWidth'(1) <<< (Width - 1)) - ProductWidth'(1);
  localparam logic signed [ProductWidth-1:0] OutMin = -(ProductWidth'(1) <<< (Width - 1));

  logic signed [ProductWidth-1:0] x_sum;
  logic signed [ProductWidth-1:0] y_sum;
  logic signed [ProductWidth-1:0] x_scaled;
  logic signed [ProductWidth-1:0] y_scaled;
  logic        [  AngleWidth-1:0] z_rounded;

  assign x_sum     = (x_high_q <<< GainLowBits) + x_low_q + RoundHalf;
  assign y_sum     = (y_high_q <<< GainLowBits) + y_low_q + RoundHalf;
  assign x_scaled  = x_sum >>> RoundShift;
  assign y_scaled  = y_sum >>> RoundShift;
  assign z_rounded = z_gain_q[ZWidth-1-:AngleWidth] + AngleWidth'(z_gain_q[AngleGuard-1]);

  function automatic logic signed [Width-1:0] saturate(logic signed [ProductWidth-1:0] value);
    if (value > OutMax) begin
      return Width'(OutMax);
    end else if (value < OutMin) begin
      return Width'(OutMin);
    end
    return Width'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[Iterations+1]) begin
      out_x_o     <= saturate(x_scaled);
      out_y_o     <= saturate(y_scaled);
      out_angle_o <= z_rounded;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  initial begin
    assert (Iterations >= 2 && Iterations <= 30)
    else $fatal(1, "pcn_cordic: Iterations out of range");
    assert (Width >= 4 && Width + 2 + GainFrac <= 62)
    else $fatal(1, "pcn_cordic: Width out of range");
    assert (OutShift >= 0 && OutShift <= 2)
    else $fatal(1, "pcn_cordic: OutShift out of range");
  end

  valid_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);

  output_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_x_o, out_y_o, out_angle_o}
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
