// =============================================================================
// pcn_chest_inner.sv : inner-region interpolator and its point store
// =============================================================================

module pcn_chest_inner
  import pcn_pkg::*;
  import pcn_chest_pkg::*;
(
    input  logic                      clk_i,
    // verilator lint_off UNUSEDSIGNAL
    // Datapath only, the reset qualifies the assertions
    input  logic                      rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      write_i,
    input  logic    [ PointWidth-1:0] write_point_i,
    input  logic    [            1:0] write_antenna_i,
    input  pcn_iq_t                   write_value_i,
    input  logic                      read_valid_i,
    input  logic    [TargetWidth-1:0] read_target_i,
    input  logic    [            1:0] read_antenna_i,
    output pcn_iq_t                   read_value_o
);

  localparam int NumPoints = pcn_chest_tables::InnerPoints;
  localparam int NumTaps = pcn_chest_tables::InnerTaps;
  localparam int Fraction = pcn_chest_tables::CoefFrac;
  localparam int ProductWidth = 2 * SampleWidth;
  localparam int SumWidth = ProductWidth + 2;

  // ---------------------------------------------------------------------------
  // Point store
  // ---------------------------------------------------------------------------
  pcn_iq_t points_q[NumPoints][NumAnt];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      points_q[write_point_i][write_antenna_i] <= write_value_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Taps of the target
  // ---------------------------------------------------------------------------
  pcn_chest_tables::inner_taps_t       taps_q;
  logic                          [1:0] antenna_q;

  always_ff @(posedge clk_i) begin
    taps_q    <= pcn_chest_tables::inner_taps(read_target_i);
    antenna_q <= read_antenna_i;
  end

  // The last target's window ends on the last point, so the clamp never acts
  function automatic logic [PointWidth-1:0] point_index(logic [PointWidth-1:0] base,
                                                        logic [PointWidth-1:0] tap);
    logic [PointWidth-1:0] index;
    index = base + tap;
    return (index < PointWidth'(NumPoints)) ? index : PointWidth'(NumPoints - 1);
  endfunction

  pcn_iq_t                       chosen_q     [NumTaps];
  logic signed [SampleWidth-1:0] coefficient_q[NumTaps];

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      chosen_q[tap] <= points_q[point_index(taps_q.base, PointWidth'(tap))][antenna_q];
      coefficient_q[tap] <= taps_q.coef[tap];
    end
  end

  // ---------------------------------------------------------------------------
  // Products and sum
  // ---------------------------------------------------------------------------
  logic signed [ProductWidth-1:0] re_prod_q[NumTaps];
  logic signed [ProductWidth-1:0] im_prod_q[NumTaps];

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      re_prod_q[tap] <= chosen_q[tap].re * coefficient_q[tap];
      im_prod_q[tap] <= chosen_q[tap].im * coefficient_q[tap];
    end
  end

  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (Fraction - 1);

  function automatic logic signed [SampleWidth-1:0] saturate(logic signed [SumWidth-1:0] sum);
    logic signed [SumWidth-1:0] scaled;
    scaled = (sum + Half) >>> Fraction;
    if (scaled > SumWidth'(SampleMax)) begin
      return SampleMax;
    end else if (scaled < SumWidth'(SampleMin)) begin
      return SampleMin;
    end
    return SampleWidth'(scaled);
  endfunction

  logic signed [SumWidth-1:0] re_pair_q[2];
  logic signed [SumWidth-1:0] im_pair_q[2];

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < 2; pair++) begin
      re_pair_q[pair] <= SumWidth'(re_prod_q[2*pair]) + SumWidth'(re_prod_q[2*pair+1]);
      im_pair_q[pair] <= SumWidth'(im_prod_q[2*pair]) + SumWidth'(im_prod_q[2*pair+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    read_value_o.re <= saturate(re_pair_q[0] + re_pair_q[1]);
    read_value_o.im <= saturate(im_pair_q[0] + im_pair_q[1]);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  write_point_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i |-> write_point_i < PointWidth'(NumPoints));

  read_target_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i |-> read_target_i < TargetWidth'(NumInner));
`endif

endmodule
