// =============================================================================
// pcn_fft_core.sv : FFT stages and twiddle multipliers
// =============================================================================

module pcn_fft_core
  import pcn_pkg::*;
#(
    parameter  int Latency  = 4111,
    localparam int InWidth  = SampleWidth,
    localparam int OutWidth = SampleWidth + $clog2(FftSize) + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sleep_i,
    input  logic                       step_i,
    input  logic                       restart_i,
    input  logic signed [ InWidth-1:0] in_re_i,
    input  logic signed [ InWidth-1:0] in_im_i,
    output logic signed [OutWidth-1:0] out_re_o,
    output logic signed [OutWidth-1:0] out_im_o
);

  // ---------------------------------------------------------------------------
  // Word widths
  // ---------------------------------------------------------------------------
  // One bit per radix-2 stage, and one more at the first rotation, where the
  // component bound turns into a magnitude bound.
  localparam int Width0 = SampleWidth;
  localparam int Width1 = Width0 + 1;
  localparam int Width2 = Width1 + 1;
  localparam int WidthM3 = Width2 + 1;
  localparam int Width3 = WidthM3 + 1;
  localparam int Width4 = Width3 + 1;
  localparam int Width5 = Width4 + 1;
  localparam int Width6 = Width5 + 1;
  localparam int Width7 = Width6 + 1;
  localparam int Width8 = Width7 + 1;
  localparam int Width9 = Width8 + 1;
  localparam int Width10 = Width9 + 1;

  // ---------------------------------------------------------------------------
  // Pipeline offsets
  // ---------------------------------------------------------------------------
  // A unit whose input sees sample position p in step t has Offset t - p.
  // Stage s with line length D adds D + 1, a multiplier adds 2.
  localparam int MultLatency = 2;
  localparam int OffsetStage1 = 1;
  localparam int OffsetStage2 = OffsetStage1 + 4 + 1;
  localparam int OffsetMult3 = OffsetStage2 + 8 + 1;
  localparam int OffsetStage3 = OffsetMult3 + MultLatency;
  localparam int OffsetStage4 = OffsetStage3 + 16 + 1;
  localparam int OffsetMult5 = OffsetStage4 + 32 + 1;
  localparam int OffsetStage5 = OffsetMult5 + MultLatency;
  localparam int OffsetStage6 = OffsetStage5 + 64 + 1;
  localparam int OffsetMult7 = OffsetStage6 + 128 + 1;
  localparam int OffsetStage7 = OffsetMult7 + MultLatency;
  localparam int OffsetStage8 = OffsetStage7 + 256 + 1;
  localparam int OffsetMult9 = OffsetStage8 + 512 + 1;
  localparam int OffsetStage9 = OffsetMult9 + MultLatency;
  localparam int OffsetStage10 = OffsetStage9 + 1024 + 1;
  localparam int OffsetOutput = OffsetStage10 + 2048 + 1;

  // The control around the core counts on this latency
  if (Latency != OffsetOutput || OutWidth != Width10) begin : g_mismatch
    $error("core latency %0d or width %0d does not match", OffsetOutput, Width10);
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic signed [Width0-1:0] x_re_q;
  logic signed [Width0-1:0] x_im_q;

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      x_re_q <= in_re_i;
      x_im_q <= in_im_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 and 2
  // ---------------------------------------------------------------------------
  logic signed [Width1-1:0] s1_re;
  logic signed [Width1-1:0] s1_im;
  logic signed [Width2-1:0] s2_re;
  logic signed [Width2-1:0] s2_im;

  pcn_fft_stage #(
      .Delay  (4),
      .InWidth(Width0),
      .Rotate (1'b0),
      .Offset (OffsetStage1)
  ) u_stage1 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (x_re_q),
      .in_im_i  (x_im_q),
      .out_re_o (s1_re),
      .out_im_o (s1_im)
  );

  pcn_fft_stage #(
      .Delay  (8),
      .InWidth(Width1),
      .Rotate (1'b1),
      .Offset (OffsetStage2)
  ) u_stage2 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s1_re),
      .in_im_i  (s1_im),
      .out_re_o (s2_re),
      .out_im_o (s2_im)
  );

  // ---------------------------------------------------------------------------
  // Stages 3 and 4
  // ---------------------------------------------------------------------------
  logic signed [WidthM3-1:0] m3_re;
  logic signed [WidthM3-1:0] m3_im;
  logic signed [ Width3-1:0] s3_re;
  logic signed [ Width3-1:0] s3_im;
  logic signed [ Width4-1:0] s4_re;
  logic signed [ Width4-1:0] s4_im;

  pcn_fft_mult #(
      .Stage   (3),
      .InWidth (Width2),
      .OutWidth(WidthM3),
      .Offset  (OffsetMult3)
  ) u_mult3 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s2_re),
      .in_im_i  (s2_im),
      .out_re_o (m3_re),
      .out_im_o (m3_im)
  );

  pcn_fft_stage #(
      .Delay  (16),
      .InWidth(WidthM3),
      .Rotate (1'b0),
      .Offset (OffsetStage3)
  ) u_stage3 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (m3_re),
      .in_im_i  (m3_im),
      .out_re_o (s3_re),
      .out_im_o (s3_im)
  );

  pcn_fft_stage #(
      .Delay  (32),
      .InWidth(Width3),
      .Rotate (1'b1),
      .Offset (OffsetStage4)
  ) u_stage4 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s3_re),
      .in_im_i  (s3_im),
      .out_re_o (s4_re),
      .out_im_o (s4_im)
  );

  // ---------------------------------------------------------------------------
  // Stages 5 and 6
  // ---------------------------------------------------------------------------
  logic signed [Width4-1:0] m5_re;
  logic signed [Width4-1:0] m5_im;
  logic signed [Width5-1:0] s5_re;
  logic signed [Width5-1:0] s5_im;
  logic signed [Width6-1:0] s6_re;
  logic signed [Width6-1:0] s6_im;

  pcn_fft_mult #(
      .Stage   (5),
      .InWidth (Width4),
      .OutWidth(Width4),
      .Offset  (OffsetMult5)
  ) u_mult5 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s4_re),
      .in_im_i  (s4_im),
      .out_re_o (m5_re),
      .out_im_o (m5_im)
  );

  pcn_fft_stage #(
      .Delay  (64),
      .InWidth(Width4),
      .Rotate (1'b0),
      .Offset (OffsetStage5)
  ) u_stage5 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (m5_re),
      .in_im_i  (m5_im),
      .out_re_o (s5_re),
      .out_im_o (s5_im)
  );

  pcn_fft_stage #(
      .Delay  (128),
      .InWidth(Width5),
      .Rotate (1'b1),
      .Offset (OffsetStage6)
  ) u_stage6 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s5_re),
      .in_im_i  (s5_im),
      .out_re_o (s6_re),
      .out_im_o (s6_im)
  );

  // ---------------------------------------------------------------------------
  // Stages 7 and 8
  // ---------------------------------------------------------------------------
  logic signed [Width6-1:0] m7_re;
  logic signed [Width6-1:0] m7_im;
  logic signed [Width7-1:0] s7_re;
  logic signed [Width7-1:0] s7_im;
  logic signed [Width8-1:0] s8_re;
  logic signed [Width8-1:0] s8_im;

  pcn_fft_mult #(
      .Stage   (7),
      .InWidth (Width6),
      .OutWidth(Width6),
      .Offset  (OffsetMult7)
  ) u_mult7 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s6_re),
      .in_im_i  (s6_im),
      .out_re_o (m7_re),
      .out_im_o (m7_im)
  );

  pcn_fft_stage #(
      .Delay  (256),
      .InWidth(Width6),
      .Rotate (1'b0),
      .Offset (OffsetStage7)
  ) u_stage7 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (m7_re),
      .in_im_i  (m7_im),
      .out_re_o (s7_re),
      .out_im_o (s7_im)
  );

  pcn_fft_stage #(
      .Delay  (512),
      .InWidth(Width7),
      .Rotate (1'b1),
      .Offset (OffsetStage8)
  ) u_stage8 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s7_re),
      .in_im_i  (s7_im),
      .out_re_o (s8_re),
      .out_im_o (s8_im)
  );

  // ---------------------------------------------------------------------------
  // Stages 9 and 10
  // ---------------------------------------------------------------------------
  logic signed [ Width8-1:0] m9_re;
  logic signed [ Width8-1:0] m9_im;
  logic signed [ Width9-1:0] s9_re;
  logic signed [ Width9-1:0] s9_im;
  logic signed [Width10-1:0] s10_re;
  logic signed [Width10-1:0] s10_im;

  pcn_fft_mult #(
      .Stage   (9),
      .InWidth (Width8),
      .OutWidth(Width8),
      .Offset  (OffsetMult9)
  ) u_mult9 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s8_re),
      .in_im_i  (s8_im),
      .out_re_o (m9_re),
      .out_im_o (m9_im)
  );

  pcn_fft_stage #(
      .Delay  (1024),
      .InWidth(Width8),
      .Rotate (1'b0),
      .Offset (OffsetStage9)
  ) u_stage9 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (m9_re),
      .in_im_i  (m9_im),
      .out_re_o (s9_re),
      .out_im_o (s9_im)
  );

  pcn_fft_stage #(
      .Delay  (2048),
      .InWidth(Width9),
      .Rotate (1'b1),
      .Offset (OffsetStage10)
  ) u_stage10 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step_i),
      .restart_i(restart_i),
      .in_re_i  (s9_re),
      .in_im_i  (s9_im),
      .out_re_o (s10_re),
      .out_im_o (s10_im)
  );

  assign out_re_o = s10_re;
  assign out_im_o = s10_im;

endmodule
