// =============================================================================
// pcn_chest_rotate.sv : table rotator for estimates
// =============================================================================

module pcn_chest_rotate
  import pcn_pkg::*;
(
    input  logic                     clk_i,
    // verilator lint_off UNUSEDSIGNAL
    // Datapath only, the reset qualifies the assertion
    input  logic                     rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     valid_i,
    input  pcn_iq_t                  value_i,
    input  logic    [AngleWidth-1:0] angle_i,
    output pcn_iq_t                  value_o
);

  localparam int TableBits = 10;
  localparam int Fraction = 15;
  localparam int ProductWidth = 2 * SampleWidth;
  localparam int SumWidth = ProductWidth + 1;
  localparam int RoundBits = AngleWidth - TableBits;
  localparam logic [TableBits-2:0] QuarterSteps = (TableBits - 1)'(1 << (TableBits - 2));

  // ---------------------------------------------------------------------------
  // Cosine and sine
  // ---------------------------------------------------------------------------
  logic        [  TableBits-1:0] step;
  logic        [            1:0] quadrant;
  logic        [  TableBits-3:0] fine;
  logic signed [SampleWidth-1:0] rise;
  logic signed [SampleWidth-1:0] fall;
  logic signed [SampleWidth-1:0] cosine_d;
  logic signed [SampleWidth-1:0] sine_d;

  assign step     = TableBits'((angle_i + AngleWidth'(1 << (RoundBits - 1))) >> RoundBits);
  assign quadrant = step[TableBits-1-:2];
  assign fine     = step[TableBits-3:0];
  assign rise     = $signed(pcn_chest_tables::quarter_sine({1'b0, fine}));
  assign fall     = $signed(pcn_chest_tables::quarter_sine(QuarterSteps - {1'b0, fine}));

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cosine_d = fall;
        sine_d   = rise;
      end
      2'd1: begin
        cosine_d = -rise;
        sine_d   = fall;
      end
      2'd2: begin
        cosine_d = -fall;
        sine_d   = -rise;
      end
      default: begin
        cosine_d = rise;
        sine_d   = -fall;
      end
    endcase
  end

  logic signed [SampleWidth-1:0] cosine_q;
  logic signed [SampleWidth-1:0] sine_q;
  pcn_iq_t                       value_q;

  always_ff @(posedge clk_i) begin
    cosine_q <= cosine_d;
    sine_q   <= sine_d;
    value_q  <= value_i;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic signed [ProductWidth-1:0] re_cos_q;
  logic signed [ProductWidth-1:0] im_sin_q;
  logic signed [ProductWidth-1:0] re_sin_q;
  logic signed [ProductWidth-1:0] im_cos_q;

  always_ff @(posedge clk_i) begin
    re_cos_q <= value_q.re * cosine_q;
    im_sin_q <= value_q.im * sine_q;
    re_sin_q <= value_q.re * sine_q;
    im_cos_q <= value_q.im * cosine_q;
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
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

  always_ff @(posedge clk_i) begin
    value_o.re <= saturate(SumWidth'(re_cos_q) - SumWidth'(im_sin_q));
    value_o.im <= saturate(SumWidth'(re_sin_q) + SumWidth'(im_cos_q));
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  output_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !$isunknown(
      {value_i, angle_i}
  ) |-> ##3 !$isunknown(
      value_o
  ));
`endif

endmodule
