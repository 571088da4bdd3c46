// =============================================================================
// pcn_fine_angle.sv : angles of the P1, P2 sums and of Gamma
// =============================================================================

module pcn_fine_angle #(
    localparam int NumAnt     = pcn_pkg::NumAnt,
    localparam int AccWidth   = 41,
    localparam int AngleWidth = pcn_pkg::AngleWidth,
    localparam int GammaWidth = pcn_pkg::GammaWidth
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       abort_i,
    input  logic                                       start_i,
    input  logic        [    NumAnt-1:0]               ant_mask_i,
    input  logic signed [    NumAnt-1:0][AccWidth-1:0] p1_re_i,
    input  logic signed [    NumAnt-1:0][AccWidth-1:0] p1_im_i,
    input  logic signed [    NumAnt-1:0][AccWidth-1:0] p2_re_i,
    input  logic signed [    NumAnt-1:0][AccWidth-1:0] p2_im_i,
    output logic                                       done_o,
    output logic signed [AngleWidth-1:0]               eps_o,
    input  logic                                       cp_start_i,
    input  logic signed [GammaWidth-1:0]               gamma_re_i,
    input  logic signed [GammaWidth-1:0]               gamma_im_i,
    output logic                                       cp_done_o,
    output logic signed [AngleWidth-1:0]               cp_angle_o
);

  localparam int ProductWidth = 2 * AccWidth;
  localparam int SumWidth = ProductWidth + 3;
  localparam int MultLatency = 3;
  localparam int CordicWidth = 24;
  localparam int CordicSteps = 20;
  localparam int KeepBits = CordicWidth - 2;
  localparam int ShiftWidth = $clog2(SumWidth);
  localparam int CordicLatency = CordicSteps + 3;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // One antenna per cycle
  // ---------------------------------------------------------------------------
  logic                       feed_q;
  logic        [         1:0] feed_ant_q;
  logic signed [AccWidth-1:0] a_re;
  logic signed [AccWidth-1:0] a_im;
  logic signed [AccWidth-1:0] b_re;
  logic signed [AccWidth-1:0] b_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q     <= 1'b0;
      feed_ant_q <= '0;
    end else if (abort_i) begin
      feed_q <= 1'b0;
    end else if (start_i) begin
      feed_q     <= 1'b1;
      feed_ant_q <= '0;
    end else if (feed_q) begin
      feed_ant_q <= feed_ant_q + 1'b1;
      if (feed_ant_q == 2'(NumAnt - 1)) begin
        feed_q <= 1'b0;
      end
    end
  end

  // The antenna select gets its own register stage ahead of the multipliers
  logic       operand_valid_q;
  logic [1:0] operand_ant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else if (abort_i) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= feed_q;
    end
  end

  always_ff @(posedge clk_i) begin
    operand_ant_q <= feed_ant_q;
    a_re          <= p1_re_i[feed_ant_q];
    a_im          <= p1_im_i[feed_ant_q];
    b_re          <= p2_re_i[feed_ant_q];
    b_im          <= p2_im_i[feed_ant_q];
  end

  // conj(P1) P2
  product_t re_re;
  product_t im_im;
  product_t re_im;
  product_t im_re;

  pcn_fine_mult #(
      .WidthA(AccWidth),
      .WidthB(AccWidth),
      .Parts (2),
      .Signed(1'b1)
  ) u_re_re (
      .clk_i(clk_i),
      .a_i  (a_re),
      .b_i  (b_re),
      .p_o  (re_re)
  );

  pcn_fine_mult #(
      .WidthA(AccWidth),
      .WidthB(AccWidth),
      .Parts (2),
      .Signed(1'b1)
  ) u_im_im (
      .clk_i(clk_i),
      .a_i  (a_im),
      .b_i  (b_im),
      .p_o  (im_im)
  );

  pcn_fine_mult #(
      .WidthA(AccWidth),
      .WidthB(AccWidth),
      .Parts (2),
      .Signed(1'b1)
  ) u_re_im (
      .clk_i(clk_i),
      .a_i  (a_re),
      .b_i  (b_im),
      .p_o  (re_im)
  );

  pcn_fine_mult #(
      .WidthA(AccWidth),
      .WidthB(AccWidth),
      .Parts (2),
      .Signed(1'b1)
  ) u_im_re (
      .clk_i(clk_i),
      .a_i  (a_im),
      .b_i  (b_re),
      .p_o  (im_re)
  );

  // ---------------------------------------------------------------------------
  // Sum over the antennas
  // ---------------------------------------------------------------------------
  logic [MultLatency-1:0] prod_valid_q;
  logic [            1:0] prod_ant_q   [MultLatency];
  logic                   prod_last_q  [MultLatency];
  logic                   sum_done_q;
  sum_t                   sum_re_q;
  sum_t                   sum_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= '0;
      sum_done_q   <= 1'b0;
    end else if (abort_i) begin
      prod_valid_q <= '0;
      sum_done_q   <= 1'b0;
    end else begin
      prod_valid_q <= {prod_valid_q[MultLatency-2:0], operand_valid_q};
      sum_done_q   <= prod_valid_q[MultLatency-1] && prod_last_q[MultLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    prod_ant_q[0]  <= operand_ant_q;
    prod_last_q[0] <= operand_ant_q == 2'(NumAnt - 1);
    for (int stage = 1; stage < MultLatency; stage++) begin
      prod_ant_q[stage]  <= prod_ant_q[stage-1];
      prod_last_q[stage] <= prod_last_q[stage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q[MultLatency-1]) begin
      sum_t term_re;
      sum_t term_im;
      logic first;
      first   = prod_ant_q[MultLatency-1] == '0;
      term_re = ant_mask_i[prod_ant_q[MultLatency-1]] ? sum_t'(re_re) + sum_t'(im_im) : '0;
      term_im = ant_mask_i[prod_ant_q[MultLatency-1]] ? sum_t'(re_im) - sum_t'(im_re) : '0;
      sum_re_q <= (first ? '0 : sum_re_q) + term_re;
      sum_im_q <= (first ? '0 : sum_im_q) + term_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // The CORDIC sees the sum shifted down until its larger part fits in
  // KeepBits, which keeps the vector long enough for full angle accuracy.
  logic                          norm_valid_q;
  logic        [   SumWidth-1:0] magnitude_q;
  sum_t                          norm_re_q;
  sum_t                          norm_im_q;
  logic                          shift_valid_q;
  logic        [ ShiftWidth-1:0] shift_q;
  sum_t                          shift_re_q;
  sum_t                          shift_im_q;
  logic                          cordic_in_valid;
  logic                          cordic_in_cp_q;
  logic signed [CordicWidth-1:0] cordic_x_q;
  logic signed [CordicWidth-1:0] cordic_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      cordic_in_valid <= 1'b0;
    end else if (abort_i) begin
      norm_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      cordic_in_valid <= 1'b0;
    end else begin
      norm_valid_q <= sum_done_q;
      shift_valid_q <= norm_valid_q;
      cordic_in_valid <= shift_valid_q || cp_start_i;
    end
  end

  function automatic logic [SumWidth-1:0] magnitude(sum_t value);
    return value[SumWidth-1] ? SumWidth'(-value) : SumWidth'(value);
  endfunction

  function automatic logic [ShiftWidth-1:0] top_bit(logic [SumWidth-1:0] value);
    logic [ShiftWidth-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < SumWidth; bit_index++) begin
      if (value[bit_index]) begin
        position = ShiftWidth'(bit_index);
      end
    end
    return position;
  endfunction

  always_ff @(posedge clk_i) begin
    magnitude_q <= magnitude(sum_re_q) | magnitude(sum_im_q);
    norm_re_q   <= sum_re_q;
    norm_im_q   <= sum_im_q;
  end

  always_ff @(posedge clk_i) begin
    logic [ShiftWidth-1:0] position;
    position = top_bit(magnitude_q);
    shift_q <= (position > ShiftWidth'(KeepBits - 1)) ? position - ShiftWidth'(KeepBits - 1) : '0;
    shift_re_q <= norm_re_q;
    shift_im_q <= norm_im_q;
  end

  // Gamma has 17 bits, below KeepBits, so its normalization shift is zero
  // and it enters the CORDIC as it is. It takes the CORDIC at the start of a
  // search, long before the P2 sums are drained.
  always_ff @(posedge clk_i) begin
    cordic_in_cp_q <= cp_start_i;
    if (cp_start_i) begin
      cordic_x_q <= CordicWidth'(gamma_re_i);
      cordic_y_q <= CordicWidth'(gamma_im_i);
    end else begin
      cordic_x_q <= CordicWidth'(shift_re_q >>> shift_q);
      cordic_y_q <= CordicWidth'(shift_im_q >>> shift_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------
  logic                          cordic_out_valid;
  logic signed [CordicWidth-1:0] cordic_magnitude;
  logic signed [CordicWidth-1:0] cordic_residual;
  logic        [ AngleWidth-1:0] cordic_angle;

  pcn_cordic #(
      .Width     (CordicWidth),
      .Iterations(CordicSteps),
      .Vectoring (1'b1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cordic_in_valid),
      .in_x_i     (cordic_x_q),
      .in_y_i     (cordic_y_q),
      .in_angle_i ('0),
      .out_valid_o(cordic_out_valid),
      .out_x_o    (cordic_magnitude),
      .out_y_o    (cordic_residual),
      .out_angle_o(cordic_angle)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Only the angle of the vector is used.
  logic unused_cordic;
  assign unused_cordic = ^{cordic_magnitude, cordic_residual};
  // verilator lint_on UNUSEDSIGNAL

  // An abort in flight leaves a stale CORDIC output, which is masked here.
  logic [CordicLatency-1:0] live_q;
  logic [CordicLatency-1:0] cp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      cp_q   <= '0;
    end else if (abort_i) begin
      live_q <= '0;
      cp_q   <= '0;
    end else begin
      live_q <= {live_q[CordicLatency-2:0], cordic_in_valid};
      cp_q   <= {cp_q[CordicLatency-2:0], cordic_in_valid && cordic_in_cp_q};
    end
  end

  assign done_o     = cordic_out_valid && live_q[CordicLatency-1] && !cp_q[CordicLatency-1];
  assign eps_o      = $signed(cordic_angle);
  assign cp_done_o  = cordic_out_valid && live_q[CordicLatency-1] && cp_q[CordicLatency-1];
  assign cp_angle_o = $signed(cordic_angle);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  initial begin
    assert (u_cordic.Latency == CordicLatency)
    else $fatal(1, "pcn_fine_angle: CORDIC latency changed");
  end

  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !feed_q && !(|prod_valid_q));

  // Gamma never meets the P1 and P2 sums at the CORDIC input
  cp_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_start_i |-> !shift_valid_q && !norm_valid_q && !sum_done_q && !(|prod_valid_q) && !feed_q);

  // Each pipeline valid follows the one before it
  shift_follows_norm_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_valid_q |-> $past(norm_valid_q));

  cordic_follows_shift_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_in_valid |-> $past(
      shift_valid_q || cp_start_i
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
