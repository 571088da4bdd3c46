// =============================================================================
// pcn_condition.sv : DC, I/Q and gain-step correction of capture reads
// =============================================================================

module pcn_condition
  import pcn_pkg::*;
#(
    parameter type in_t   = pcn_cap_rsp_t,
    parameter type out_t  = pcn_cond_rsp_t,
    // Cycles spent on one input. Inputs must then be at least this far apart.
    parameter int  Passes = 1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  pcn_cond_t cond_i,
    input  logic      in_valid_i,
    input  in_t       in_i,
    output logic      out_valid_o,
    output out_t      out_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int RawVecBits = NumAnt * 2 * RawWidth;
  localparam int IqVecBits = NumAnt * 2 * SampleWidth;
  localparam int InBits = $bits(in_t);
  localparam int OutBits = $bits(out_t);
  localparam int Samples = (InBits - TimeWidth - 1) / RawVecBits;
  localparam int Lanes = Samples * NumAnt;
  localparam int PassLanes = Lanes / Passes;
  localparam int PassSamples = PassLanes >= NumAnt ? PassLanes / NumAnt : 1;
  localparam int PassWidth = Passes > 1 ? $clog2(Passes) : 1;
  localparam int LaneWidth = Lanes > 1 ? $clog2(Lanes) : 1;
  localparam int AntWidth = $clog2(NumAnt);
  localparam int Latency = 4 + Passes;
  localparam int Earlier = GainLogDepth - 1;

  localparam int FracBits = 14;
  localparam int DiffWidth = SampleWidth + 1;
  localparam int ProdWidth = $bits(pcn_iq_corr_t) / 2 + DiffWidth;
  localparam int Im1Width = 20;
  localparam int StepWidth = 20;
  localparam int HalfWidth = StepWidth / 2;
  localparam int ReLoWidth = DiffWidth + HalfWidth + 1;
  localparam int ImLoWidth = Im1Width + HalfWidth + 1;
  localparam int ReSumWidth = DiffWidth + StepWidth + 2;
  localparam int ImSumWidth = Im1Width + StepWidth + 2;

  localparam int Half = 1 << (FracBits - 1);

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [Im1Width-1:0] im1_t;
  typedef logic signed [ReLoWidth-1:0] re_part_t;
  typedef logic signed [ImLoWidth-1:0] im_part_t;

  // ---------------------------------------------------------------------------
  // Input fields
  // ---------------------------------------------------------------------------
  logic        [   InBits-1:0]                  in_bits;
  logic        [TimeWidth-1:0]                  in_index;
  logic                                         in_lost;
  pcn_raw_t    [    Lanes-1:0]                  in_raw;
  pcn_iq_vec_t [  Samples-1:0]                  in_dc;
  logic        [  Samples-1:0][GainDbWidth-1:0] in_gain_db;
  logic        [  Samples-1:0][  StepWidth-1:0] in_step_gain;

  assign in_bits  = in_i;
  assign in_index = in_bits[InBits-1-:TimeWidth];
  assign in_lost  = in_bits[0];
  assign in_raw   = in_bits[1+:Lanes*2*RawWidth];

  // ---------------------------------------------------------------------------
  // Gain period of each sample
  // ---------------------------------------------------------------------------
  // The log is ordered newest first and its valid entries come first, so the
  // steps that a sample precedes form a prefix and the last of them names
  // its period. Every entry is compared at once and the period is picked by
  // an AND-OR of the one-hot result. Sample index + s shares the subtraction
  // of the input's index and adds s to the difference.
  logic signed [TimeWidth-1:0]                  newest_distance;
  logic signed [TimeWidth-1:0]                  earlier_distance[Earlier];
  logic        [  Samples-1:0]                  before_newest;
  logic        [  Samples-1:0][    Earlier-1:0] before_earlier;
  logic        [  Samples-1:0][    Earlier-1:0] pick_earlier;
  pcn_iq_vec_t [  Samples-1:0]                  earlier_dc;
  logic        [  Samples-1:0][GainDbWidth-1:0] earlier_gain_db;

  assign newest_distance = $signed(in_index - cond_i.step_index);

  always_comb begin
    for (int entry = 0; entry < Earlier; entry++) begin
      earlier_distance[entry] = $signed(in_index - cond_i.earlier[entry].index);
    end
  end

  always_comb begin
    for (int s = 0; s < Samples; s++) begin
      before_newest[s] = cond_i.step_valid && $signed(newest_distance + TimeWidth'(s)) < 0;
      for (int entry = 0; entry < Earlier; entry++) begin
        before_earlier[s][entry] = cond_i.earlier[entry].valid &&
            $signed(earlier_distance[entry] + TimeWidth'(s)) < 0;
      end
      for (int entry = 0; entry < Earlier; entry++) begin
        pick_earlier[s][entry] = before_earlier[s][entry] &&
            ((entry == Earlier - 1) || !before_earlier[s][(entry+1)%Earlier]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Samples; s++) begin
      earlier_dc[s]      = '0;
      earlier_gain_db[s] = '0;
      for (int entry = 0; entry < Earlier; entry++) begin
        earlier_dc[s] = earlier_dc[s] |
            ({$bits(pcn_iq_vec_t) {pick_earlier[s][entry]}} & cond_i.earlier[entry].dc);
        earlier_gain_db[s] = earlier_gain_db[s] |
            ({GainDbWidth{pick_earlier[s][entry]}} & cond_i.earlier[entry].gain_db);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Samples; s++) begin
      if (!before_newest[s]) begin
        in_dc[s]      = cond_i.dc;
        in_gain_db[s] = '0;
      end else if (pick_earlier[s] != '0) begin
        in_dc[s]      = earlier_dc[s];
        in_gain_db[s] = earlier_gain_db[s];
      end else begin
        in_dc[s]      = cond_i.dc_pre;
        in_gain_db[s] = cond_i.step_db;
      end
    end
  end

  for (genvar s = 0; s < Samples; s++) begin : g_gain
    pcn_gain_table u_gain_table (
        .step_db_i($signed(in_gain_db[s])),
        .gain_o   (in_step_gain[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Passes: the first straight from the input, the rest from a held copy
  // ---------------------------------------------------------------------------
  // A pass covers whole samples, or part of one, so it needs one step gain
  // for each sample it covers.
  logic                                          feed_valid;
  logic         [  PassWidth-1:0]                feed_pass;
  logic         [  TimeWidth-1:0]                feed_index;
  logic                                          feed_lost;
  pcn_raw_t     [  PassLanes-1:0]                feed_raw;
  pcn_iq_t      [  PassLanes-1:0]                feed_dc;
  pcn_iq_corr_t [  PassLanes-1:0]                feed_corr;
  logic         [PassSamples-1:0][StepWidth-1:0] feed_step_gain;

  if (Passes == 1) begin : g_direct
    assign feed_valid     = in_valid_i;
    assign feed_pass      = '0;
    assign feed_index     = in_index;
    assign feed_lost      = in_lost;
    assign feed_step_gain = in_step_gain;
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign feed_raw[lane]  = in_raw[lane];
      assign feed_dc[lane]   = in_dc[lane/NumAnt][lane%NumAnt];
      assign feed_corr[lane] = cond_i.iq_corr[lane%NumAnt];
    end
  end else begin : g_shared
    logic                                        busy_q;
    logic         [PassWidth-1:0]                pass_q;
    logic         [TimeWidth-1:0]                held_index_q;
    logic                                        held_lost_q;
    pcn_raw_t     [    Lanes-1:0]                held_raw_q;
    pcn_iq_vec_t  [  Samples-1:0]                held_dc_q;
    pcn_iq_corr_t [   NumAnt-1:0]                held_corr_q;
    logic         [  Samples-1:0][StepWidth-1:0] held_step_gain_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= 1'b0;
        pass_q <= '0;
      end else if (in_valid_i) begin
        busy_q <= 1'b1;
        pass_q <= PassWidth'(1);
      end else if (busy_q) begin
        busy_q <= pass_q != PassWidth'(Passes - 1);
        pass_q <= pass_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        held_index_q     <= in_index;
        held_lost_q      <= in_lost;
        held_raw_q       <= in_raw;
        held_dc_q        <= in_dc;
        held_corr_q      <= cond_i.iq_corr;
        held_step_gain_q <= in_step_gain;
      end
    end

    assign feed_valid = in_valid_i || busy_q;
    assign feed_pass  = in_valid_i ? '0 : pass_q;
    assign feed_index = in_valid_i ? in_index : held_index_q;
    assign feed_lost  = in_valid_i ? in_lost : held_lost_q;

    always_comb begin
      for (int slot = 0; slot < PassSamples; slot++) begin
        int source;
        source = ((int'(pass_q) * PassLanes) >> AntWidth) + slot;
        if (in_valid_i) begin
          feed_step_gain[slot] = in_step_gain[slot];
        end else begin
          feed_step_gain[slot] = held_step_gain_q[source];
        end
      end
    end

    always_comb begin
      for (int lane = 0; lane < PassLanes; lane++) begin
        logic [LaneWidth-1:0] source;
        logic [ AntWidth-1:0] antenna;
        source  = LaneWidth'(int'(pass_q) * PassLanes + lane);
        antenna = AntWidth'(source % NumAnt);
        if (in_valid_i) begin
          feed_raw[lane]  = in_raw[lane];
          feed_dc[lane]   = in_dc[lane/NumAnt][lane%NumAnt];
          feed_corr[lane] = cond_i.iq_corr[lane%NumAnt];
        end else begin
          feed_raw[lane]  = held_raw_q[source];
          feed_dc[lane]   = held_dc_q[int'(source)>>AntWidth][antenna];
          feed_corr[lane] = held_corr_q[antenna];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: DC removal, coefficients
  // ---------------------------------------------------------------------------
  logic                                          valid_1;
  logic         [  PassWidth-1:0]                pass_1;
  logic         [  TimeWidth-1:0]                index_1;
  logic                                          lost_1;
  diff_t        [  PassLanes-1:0]                re_1;
  diff_t        [  PassLanes-1:0]                im_1;
  logic         [  PassLanes-1:0]                clip_1;
  pcn_iq_corr_t [  PassLanes-1:0]                corr_1;
  logic         [PassSamples-1:0][StepWidth-1:0] step_gain_1;

  always_ff @(posedge clk_i) begin
    if (feed_valid) begin
      pass_1      <= feed_pass;
      index_1     <= feed_index;
      lost_1      <= feed_lost;
      corr_1      <= feed_corr;
      step_gain_1 <= feed_step_gain;
      for (int lane = 0; lane < PassLanes; lane++) begin
        re_1[lane]   <= diff_t'($signed({feed_raw[lane].re, 4'b0000})) - diff_t'(feed_dc[lane].re);
        im_1[lane]   <= diff_t'($signed({feed_raw[lane].im, 4'b0000})) - diff_t'(feed_dc[lane].im);
        clip_1[lane] <= is_clipped(feed_raw[lane].re) || is_clipped(feed_raw[lane].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: quadrature products
  // ---------------------------------------------------------------------------
  logic                                   valid_2;
  logic  [  PassWidth-1:0]                pass_2;
  logic  [  TimeWidth-1:0]                index_2;
  logic                                   lost_2;
  diff_t [  PassLanes-1:0]                re_2;
  prod_t [  PassLanes-1:0]                gain_prod_2;
  prod_t [  PassLanes-1:0]                phase_prod_2;
  logic  [  PassLanes-1:0]                clip_2;
  logic  [PassSamples-1:0][StepWidth-1:0] step_gain_2;

  always_ff @(posedge clk_i) begin
    if (valid_1) begin
      pass_2      <= pass_1;
      index_2     <= index_1;
      lost_2      <= lost_1;
      clip_2      <= clip_1;
      step_gain_2 <= step_gain_1;
      for (int lane = 0; lane < PassLanes; lane++) begin
        re_2[lane]         <= re_1[lane];
        gain_prod_2[lane]  <= corr_1[lane].gain * im_1[lane];
        phase_prod_2[lane] <= corr_1[lane].phase * re_1[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: quadrature sum and rounding
  // ---------------------------------------------------------------------------
  logic                                   valid_3;
  logic  [  PassWidth-1:0]                pass_3;
  logic  [  TimeWidth-1:0]                index_3;
  logic                                   lost_3;
  diff_t [  PassLanes-1:0]                re_3;
  im1_t  [  PassLanes-1:0]                im_3;
  logic  [  PassLanes-1:0]                clip_3;
  logic  [PassSamples-1:0][StepWidth-1:0] step_gain_3;

  always_ff @(posedge clk_i) begin
    if (valid_2) begin
      pass_3      <= pass_2;
      index_3     <= index_2;
      lost_3      <= lost_2;
      clip_3      <= clip_2;
      step_gain_3 <= step_gain_2;
      for (int lane = 0; lane < PassLanes; lane++) begin
        re_3[lane] <= re_2[lane];
        im_3[lane] <= im1_t'(((ProdWidth + 1)'(gain_prod_2[lane]) +
                              (ProdWidth + 1)'(phase_prod_2[lane]) + (ProdWidth + 1)'(Half)) >>> FracBits);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: gain-step partial products, step gain split in halves
  // ---------------------------------------------------------------------------
  logic                        valid_4;
  logic        [PassWidth-1:0] pass_4;
  logic        [TimeWidth-1:0] index_4;
  logic                        lost_4;
  re_part_t    [PassLanes-1:0] re_low_4;
  re_part_t    [PassLanes-1:0] re_high_4;
  im_part_t    [PassLanes-1:0] im_low_4;
  im_part_t    [PassLanes-1:0] im_high_4;
  logic        [PassLanes-1:0] clip_4;
  logic signed [  HalfWidth:0] gain_low  [PassSamples];
  logic signed [  HalfWidth:0] gain_high [PassSamples];

  always_comb begin
    for (int slot = 0; slot < PassSamples; slot++) begin
      gain_low[slot]  = {1'b0, step_gain_3[slot][HalfWidth-1:0]};
      gain_high[slot] = {1'b0, step_gain_3[slot][StepWidth-1:HalfWidth]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_3) begin
      pass_4  <= pass_3;
      index_4 <= index_3;
      lost_4  <= lost_3;
      clip_4  <= clip_3;
      for (int lane = 0; lane < PassLanes; lane++) begin
        re_low_4[lane]  <= re_3[lane] * gain_low[lane/NumAnt];
        re_high_4[lane] <= re_3[lane] * gain_high[lane/NumAnt];
        im_low_4[lane]  <= im_3[lane] * gain_low[lane/NumAnt];
        im_high_4[lane] <= im_3[lane] * gain_high[lane/NumAnt];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: step rounding, saturation, output lanes of the pass
  // ---------------------------------------------------------------------------
  logic signed [ReSumWidth-1:0] re_sum     [PassLanes];
  logic signed [ImSumWidth-1:0] im_sum     [PassLanes];
  pcn_iq_t     [     Lanes-1:0] out_sample;
  logic        [     Lanes-1:0] out_clip;
  logic        [ TimeWidth-1:0] out_index;
  logic                         out_lost;

  always_comb begin
    for (int lane = 0; lane < PassLanes; lane++) begin
      re_sum[lane] = ((ReSumWidth'(re_high_4[lane]) <<< HalfWidth) +
                      ReSumWidth'(re_low_4[lane]) + ReSumWidth'(Half)) >>> FracBits;
      im_sum[lane] = ((ImSumWidth'(im_high_4[lane]) <<< HalfWidth) +
                      ImSumWidth'(im_low_4[lane]) + ImSumWidth'(Half)) >>> FracBits;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_4) begin
      out_index <= index_4;
      out_lost  <= lost_4;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane / PassLanes == int'(pass_4)) begin
          out_clip[lane]      <= clip_4[lane%PassLanes];
          out_sample[lane].re <= saturate_re(re_sum[lane%PassLanes]);
          out_sample[lane].im <= saturate_im(im_sum[lane%PassLanes]);
        end
      end
    end
  end

  assign out_o = out_t'({out_index, out_sample, out_clip, out_lost});

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1     <= 1'b0;
      valid_2     <= 1'b0;
      valid_3     <= 1'b0;
      valid_4     <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      valid_1     <= feed_valid;
      valid_2     <= valid_1;
      valid_3     <= valid_2;
      valid_4     <= valid_3;
      out_valid_o <= valid_4 && (pass_4 == PassWidth'(Passes - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic is_clipped(logic signed [RawWidth-1:0] value);
    return (value == {1'b1, {(RawWidth - 1) {1'b0}}}) || (value == {1'b0, {(RawWidth - 1) {1'b1}}});
  endfunction

  function automatic logic signed [SampleWidth-1:0] saturate_re(
      logic signed [ReSumWidth-1:0] value);
    if (value > ReSumWidth'(2 ** (SampleWidth - 1) - 1))
      return SampleWidth'(2 ** (SampleWidth - 1) - 1);
    if (value < -ReSumWidth'(2 ** (SampleWidth - 1)))
      return SampleWidth'(-(2 ** (SampleWidth - 1)));
    return value[SampleWidth-1:0];
  endfunction

  function automatic logic signed [SampleWidth-1:0] saturate_im(
      logic signed [ImSumWidth-1:0] value);
    if (value > ImSumWidth'(2 ** (SampleWidth - 1) - 1))
      return SampleWidth'(2 ** (SampleWidth - 1) - 1);
    if (value < -ImSumWidth'(2 ** (SampleWidth - 1)))
      return SampleWidth'(-(2 ** (SampleWidth - 1)));
    return value[SampleWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (InBits != TimeWidth + Samples * RawVecBits + 1 || Samples < 1) begin : g_bad_in
    $error("pcn_condition: in_t is not a capture response");
  end
  if (OutBits != TimeWidth + Samples * (IqVecBits + NumAnt) + 1) begin : g_bad_out
    $error("pcn_condition: out_t does not match in_t");
  end
  if (Passes < 1 || Lanes % Passes != 0) begin : g_bad_passes
    $error("pcn_condition: Passes must divide the lane count");
  end
  if (PassLanes % NumAnt != 0 && NumAnt % PassLanes != 0) begin : g_bad_pass_lanes
    $error("pcn_condition: a pass must cover whole samples or part of one");
  end

`ifndef SYNTHESIS
  logic [3:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 4'(in_valid_i) - 4'(out_valid_o);
    end
  end

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o);

  no_extra_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> in_flight_q != '0);

  for (genvar s = 0; s < Samples; s++) begin : g_period
    period_pick_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> $onehot0(
        pick_earlier[s]
    ));
  end

  if (Passes > 1) begin : g_spacing
    input_spacing_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i |=> !in_valid_i [* Passes - 1]);
  end
`endif

endmodule
