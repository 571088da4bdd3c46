// =============================================================================
// pcn_fine_lanes.sv : sample windows, MAC lanes and sliding energy
// =============================================================================

module pcn_fine_lanes #(
    parameter  int Lanes       = pcn_pkg::NumLanes,
    localparam int NumAnt      = pcn_pkg::NumAnt,
    localparam int StepWidth   = 9,
    localparam int AccWidth    = 41,
    localparam int EnergyWidth = 40,
    localparam int DeltaWidth  = 38
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // window shifts
    input  logic                                                  fwd_shift_i,
    input  pcn_pkg::pcn_iq_vec_t                                  fwd_sample_i,
    input  logic                                                  bwd_shift_i,
    input  pcn_pkg::pcn_iq_vec_t                                  bwd_sample_i,
    // one antenna of one step in every lane, or one P2 term per antenna
    input  logic                                                  op_valid_i,
    input  logic                 [          1:0]                  op_ant_i,
    input  logic                 [StepWidth-1:0]                  op_step_i,
    input  logic                                                  op_first_i,
    input  logic                                                  op_p2_i,
    // move every lane one place towards lane 0
    input  logic                                                  unload_i,
    output logic                                                  idle_o,
    // lane 0 results
    output logic signed          [   NumAnt-1:0][   AccWidth-1:0] p1_re_o,
    output logic signed          [   NumAnt-1:0][   AccWidth-1:0] p1_im_o,
    output logic                 [   NumAnt-1:0][EnergyWidth-1:0] r_base_o,
    output logic signed          [   NumAnt-1:0][ DeltaWidth-1:0] r_delta_o,
    // P2 of antenna a in lane a
    output logic signed          [   NumAnt-1:0][   AccWidth-1:0] p2_re_o,
    output logic signed          [   NumAnt-1:0][   AccWidth-1:0] p2_im_o
);

  import pcn_pkg::*;

  localparam int ProductWidth = 2 * SampleWidth;
  localparam int TermWidth = ProductWidth + 1;
  localparam int SumWidth = 37;
  localparam int HeadSteps = Lanes - 1;
  localparam int TailFirst = P1Terms - Lanes + 2;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  // Forward window element l holds y[base + n + l] at step n, backward
  // element l holds y[base + 768 - n + l].
  pcn_iq_t fwd_window_q[NumAnt][Lanes];
  pcn_iq_t bwd_window_q[NumAnt][Lanes];

  always_ff @(posedge clk_i) begin
    for (int ant = 0; ant < NumAnt; ant++) begin
      if (fwd_shift_i) begin
        for (int lane = 0; lane < Lanes - 1; lane++) begin
          fwd_window_q[ant][lane] <= fwd_window_q[ant][lane+1];
        end
        fwd_window_q[ant][Lanes-1] <= fwd_sample_i[ant];
      end
      if (bwd_shift_i) begin
        for (int lane = 1; lane < Lanes; lane++) begin
          bwd_window_q[ant][lane] <= bwd_window_q[ant][lane-1];
        end
        bwd_window_q[ant][0] <= bwd_sample_i[ant];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [1:0]           ant;
    logic [StepWidth-1:0] step;
    logic                 first;
    logic                 p2;
  } op_t;

  op_t op_in;
  op_t op_q  [1:4];

  assign op_in = '{
          valid: op_valid_i,
          ant: op_ant_i,
          step: op_step_i,
          first: op_first_i,
          p2: op_p2_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= 4; stage++) begin
        op_q[stage] <= '0;
      end
    end else begin
      op_q[1] <= op_in;
      for (int stage = 2; stage <= 4; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
  end

  assign idle_o = !(op_q[1].valid || op_q[2].valid || op_q[3].valid || op_q[4].valid);

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  acc_t acc_re_q[Lanes][NumAnt];
  acc_t acc_im_q[Lanes][NumAnt];
  pcn_iq_t fwd_operand_q[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    pcn_iq_t  bwd_operand_q;
    product_t rr_q;
    product_t ii_q;
    product_t ri_q;
    product_t ir_q;
    term_t    term_re_q;
    term_t    term_im_q;

    // Operands
    always_ff @(posedge clk_i) begin
      if (op_valid_i) begin
        if (op_p2_i && lane < NumAnt) begin
          fwd_operand_q[lane] <= fwd_sample_i[lane%NumAnt];
          bwd_operand_q       <= bwd_sample_i[lane%NumAnt];
        end else begin
          fwd_operand_q[lane] <= fwd_window_q[op_ant_i][lane];
          bwd_operand_q       <= bwd_window_q[op_ant_i][lane];
        end
      end
    end

    // Products
    always_ff @(posedge clk_i) begin
      if (op_q[1].valid) begin
        rr_q <= fwd_operand_q[lane].re * bwd_operand_q.re;
        ii_q <= fwd_operand_q[lane].im * bwd_operand_q.im;
        ri_q <= fwd_operand_q[lane].re * bwd_operand_q.im;
        ir_q <= fwd_operand_q[lane].im * bwd_operand_q.re;
      end
    end

    // y[d + n] y[d + 768 - n] has no conjugate
    always_ff @(posedge clk_i) begin
      if (op_q[2].valid) begin
        term_re_q <= term_t'(rr_q) - term_t'(ii_q);
        term_im_q <= term_t'(ri_q) + term_t'(ir_q);
      end
    end

    // The four accumulators of a lane form a ring that turns once per
    // antenna, so the current antenna is always at the head and needs no
    // select. Four turns per step leave antenna 0 at the head again. P2
    // keeps one antenna per lane and does not turn.
    logic acc_valid_q;
    logic acc_first_q;
    logic acc_p2_q;
    acc_t acc_re_sum;
    acc_t acc_im_sum;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_valid_q <= 1'b0;
      end else begin
        acc_valid_q <= op_q[2].valid && (!op_q[2].p2 || lane < NumAnt);
      end
    end

    always_ff @(posedge clk_i) begin
      if (op_q[2].valid) begin
        acc_first_q <= op_q[2].first;
        acc_p2_q    <= op_q[2].p2;
      end
    end

    assign acc_re_sum = (acc_first_q ? '0 : acc_re_q[lane][0]) + acc_t'(term_re_q);
    assign acc_im_sum = (acc_first_q ? '0 : acc_im_q[lane][0]) + acc_t'(term_im_q);

    always_ff @(posedge clk_i) begin
      if (unload_i) begin
        if (lane < Lanes - 1) begin
          acc_re_q[lane] <= acc_re_q[(lane+1)%Lanes];
          acc_im_q[lane] <= acc_im_q[(lane+1)%Lanes];
        end
      end else if (acc_valid_q && acc_p2_q) begin
        acc_re_q[lane][0] <= acc_re_sum;
        acc_im_q[lane][0] <= acc_im_sum;
      end else if (acc_valid_q) begin
        for (int ant = 0; ant < NumAnt - 1; ant++) begin
          acc_re_q[lane][ant] <= acc_re_q[lane][ant+1];
          acc_im_q[lane][ant] <= acc_im_q[lane][ant+1];
        end
        acc_re_q[lane][NumAnt-1] <= acc_re_sum;
        acc_im_q[lane][NumAnt-1] <= acc_im_sum;
      end
    end
  end

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_out
    assign p1_re_o[ant] = acc_re_q[0][ant];
    assign p1_im_o[ant] = acc_im_q[0][ant];
    assign p2_re_o[ant] = acc_re_q[ant][0];
    assign p2_im_o[ant] = acc_im_q[ant][0];
  end

  // ---------------------------------------------------------------------------
  // Sliding energy
  // ---------------------------------------------------------------------------
  // R of the first candidate of a pass accumulates the lane 0 forward sample.
  // Lane l differs from it by the tail energies y[base + 383 + k] less the
  // head energies y[base + k], k = 1..l. Heads pass lane 0 in steps 1..31 and
  // tails pass lane 31 in steps 353..383.
  typedef logic [ProductWidth-1:0] energy_t;
  typedef logic [SumWidth-1:0] partial_sum_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;

  product_t                       head_re_sq_q;
  product_t                       head_im_sq_q;
  product_t                       tail_re_sq_q;
  product_t                       tail_im_sq_q;
  energy_t                        head_energy_q;
  energy_t                        tail_energy_q;
  logic         [EnergyWidth-1:0] r_base_q      [NumAnt];
  partial_sum_t                   head_sum_q    [NumAnt];
  partial_sum_t                   tail_sum_q    [NumAnt];
  delta_t                         delta_q       [NumAnt] [Lanes];

  logic                           head_step3;
  logic                           tail_step3;
  partial_sum_t                   head_new;
  partial_sum_t                   tail_new;

  always_ff @(posedge clk_i) begin
    if (op_q[1].valid && !op_q[1].p2) begin
      head_re_sq_q <= fwd_operand_q[0].re * fwd_operand_q[0].re;
      head_im_sq_q <= fwd_operand_q[0].im * fwd_operand_q[0].im;
      tail_re_sq_q <= fwd_operand_q[Lanes-1].re * fwd_operand_q[Lanes-1].re;
      tail_im_sq_q <= fwd_operand_q[Lanes-1].im * fwd_operand_q[Lanes-1].im;
    end
    if (op_q[2].valid && !op_q[2].p2) begin
      head_energy_q <= energy_t'(head_re_sq_q) + energy_t'(head_im_sq_q);
      tail_energy_q <= energy_t'(tail_re_sq_q) + energy_t'(tail_im_sq_q);
    end
  end

  assign head_step3 = op_q[3].step <= StepWidth'(HeadSteps);
  assign tail_step3 = op_q[3].step >= StepWidth'(TailFirst);
  assign head_new = (op_q[3].first ? '0 : head_sum_q[op_q[3].ant]) + SumWidth'(head_energy_q);
  assign tail_new   = (op_q[3].step == StepWidth'(TailFirst) ? '0 : tail_sum_q[op_q[3].ant])
      + SumWidth'(tail_energy_q);

  always_ff @(posedge clk_i) begin
    if (op_q[3].valid && !op_q[3].p2) begin
      if (op_q[3].first) begin
        r_base_q[op_q[3].ant] <= EnergyWidth'(head_energy_q);
      end else begin
        r_base_q[op_q[3].ant] <= r_base_q[op_q[3].ant] + EnergyWidth'(head_energy_q);
      end
      if (head_step3) begin
        head_sum_q[op_q[3].ant] <= head_new;
      end
      if (tail_step3) begin
        tail_sum_q[op_q[3].ant] <= tail_new;
      end
    end
  end

  // The difference writes of the next stage are decoded here, so that the
  // write stage holds only an enable and one add.
  logic   [NumAnt-1:0] delta_ant_q;
  logic   [ Lanes-1:0] delta_clear_q;
  logic   [ Lanes-1:0] delta_head_q;
  logic   [ Lanes-1:0] delta_tail_q;
  delta_t              head_value_q;
  delta_t              tail_value_q;
  delta_t              tail_old_q;
  delta_t              tail_old;
  delta_t              tail_result;
  logic   [       4:0] tail_lane3;

  assign tail_lane3 = 5'(op_q[3].step - StepWidth'(TailFirst - 1));

  // One read of the entry to update, so that a single adder serves them all
  always_comb begin
    tail_old = '0;
    for (int ant = 0; ant < NumAnt; ant++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (op_q[3].ant == 2'(ant) && tail_lane3 == 5'(lane)) begin
          tail_old = delta_q[ant][lane];
        end
      end
    end
  end

  assign tail_result = tail_old_q + tail_value_q;

  always_ff @(posedge clk_i) begin
    if (op_q[3].valid) begin
      for (int ant = 0; ant < NumAnt; ant++) begin
        delta_ant_q[ant] <= !op_q[3].p2 && (op_q[3].ant == 2'(ant));
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        delta_clear_q[lane] <= (lane == 0) && op_q[3].first;
        delta_head_q[lane]  <= head_step3 && (op_q[3].step[4:0] == 5'(lane));
        delta_tail_q[lane]  <= tail_step3 && (tail_lane3 == 5'(lane));
      end
      head_value_q <= -delta_t'(head_new);
      tail_value_q <= delta_t'(tail_new);
      tail_old_q   <= tail_old;
    end
  end

  // Every entry decodes its own write so that the array stays in registers,
  // since the unload shifts all of it at once.
  always_ff @(posedge clk_i) begin
    for (int ant = 0; ant < NumAnt; ant++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic write;
        write = op_q[4].valid && delta_ant_q[ant];
        if (unload_i) begin
          if (lane < Lanes - 1) begin
            delta_q[ant][lane] <= delta_q[ant][(lane+1)%Lanes];
          end
        end else if (write && delta_clear_q[lane]) begin
          delta_q[ant][lane] <= '0;
        end else if (write && delta_head_q[lane]) begin
          delta_q[ant][lane] <= head_value_q;
        end else if (write && delta_tail_q[lane]) begin
          delta_q[ant][lane] <= tail_result;
        end
      end
    end
  end

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_energy_out
    assign r_base_o[ant]  = r_base_q[ant];
    assign r_delta_o[ant] = delta_q[ant][0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  unload_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unload_i |-> idle_o && !op_valid_i);

  // The accumulator ring needs the antennas of every step in order 0..3. An
  // abort may cut a step short, and the next pass starts with a first step.
  logic [1:0] ring_ant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_ant_q <= 2'd3;
    end else if (op_valid_i && !op_p2_i) begin
      ring_ant_q <= op_ant_i;
    end
  end

  ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i && !op_p2_i && !(op_first_i && op_ant_i == 2'd0)
    |-> op_ant_i == ring_ant_q + 2'd1);

  step_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i && !op_p2_i |-> op_step_i >= 1 && op_step_i <= StepWidth'(P1Terms));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
