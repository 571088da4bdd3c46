// =============================================================================
// pcn_fft_stage.sv : radix-2 delay-feedback butterfly stage
// =============================================================================

module pcn_fft_stage #(
    parameter int Delay = 4,
    parameter int InWidth = 16,
    parameter bit Rotate = 1'b0,
    parameter int Offset = 1,
    localparam int OutWidth = InWidth + 1,
    localparam int PosWidth = 12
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

  localparam int HalfBit = $clog2(Delay);
  localparam int BlockSize = 1 << PosWidth;
  localparam logic [PosWidth-1:0] StartPos = PosWidth'((BlockSize - (Offset % BlockSize)) % BlockSize);

  // ---------------------------------------------------------------------------
  // Position of the input sample
  // ---------------------------------------------------------------------------
  logic [PosWidth-1:0] pos_q;
  logic [PosWidth-1:0] pos_next;

  // The delay line registers its SRAM address from the next position
  assign pos_next = restart_i ? StartPos : (step_i ? pos_q + PosWidth'(1) : pos_q);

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
  // Butterfly
  // ---------------------------------------------------------------------------
  // The second half of each group of 2 x Delay samples meets the first half
  // from the line. A - B goes back into the line and leaves Delay steps later.
  // With Rotate the lower input is multiplied by -j, done by swapping the
  // operands and exchanging the sum and difference of the imaginary part.
  logic                         second;
  logic                         rotate;
  logic signed [  OutWidth-1:0] b_re;
  logic signed [  OutWidth-1:0] b_im;
  logic signed [  OutWidth-1:0] a_re;
  logic signed [  OutWidth-1:0] a_im;
  logic signed [  OutWidth-1:0] operand_re;
  logic signed [  OutWidth-1:0] operand_im;
  logic signed [  OutWidth-1:0] sum_re;
  logic signed [  OutWidth-1:0] diff_re;
  logic signed [  OutWidth-1:0] plus_im;
  logic signed [  OutWidth-1:0] minus_im;
  logic signed [  OutWidth-1:0] upper_im;
  logic signed [  OutWidth-1:0] lower_im;
  logic        [2*OutWidth-1:0] line_in;
  logic        [2*OutWidth-1:0] line_out;

  assign second = pos_q[HalfBit];

  if (Rotate) begin : g_rotate
    assign rotate = pos_q[HalfBit-1];
  end else begin : g_plain
    assign rotate = 1'b0;
  end

  assign b_re       = OutWidth'(in_re_i);
  assign b_im       = OutWidth'(in_im_i);
  assign a_re       = line_out[OutWidth+:OutWidth];
  assign a_im       = line_out[0+:OutWidth];

  assign operand_re = rotate ? b_im : b_re;
  assign operand_im = rotate ? b_re : b_im;
  assign sum_re     = a_re + operand_re;
  assign diff_re    = a_re - operand_re;
  assign plus_im    = a_im + operand_im;
  assign minus_im   = a_im - operand_im;
  assign upper_im   = rotate ? minus_im : plus_im;
  assign lower_im   = rotate ? plus_im : minus_im;

  assign line_in    = second ? {diff_re, lower_im} : {b_re, b_im};

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  pcn_fft_delay #(
      .Depth(Delay),
      .Width(2 * OutWidth)
  ) u_delay (
      .clk_i  (clk_i),
      .sleep_i(sleep_i),
      .step_i    (step_i),
      .pos_i     (pos_q),
      .pos_next_i(pos_next),
      .data_i (line_in),
      .data_o (line_out)
  );

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      if (second) begin
        out_re_o <= sum_re;
        out_im_o <= upper_im;
      end else begin
        out_re_o <= a_re;
        out_im_o <= a_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only
  initial begin
    assert (Delay >= 4 && (Delay & (Delay - 1)) == 0)
    else $error("stage delay must be a power of two of at least 4");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |-> !step_i)
  else $error("restart and step in one cycle");
`endif

endmodule
