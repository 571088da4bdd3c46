// =============================================================================
// pcn_fine_argmax.sv : timing metric and arg max by cross-multiplication
// =============================================================================

module pcn_fine_argmax #(
    localparam int NumAnt      = pcn_pkg::NumAnt,
    localparam int AccWidth    = 41,
    localparam int EnergyWidth = 40,
    localparam int DeltaWidth  = 38,
    localparam int IndexWidth  = 6,
    localparam int NumWidth    = 2 * AccWidth + 1,
    localparam int DenWidth    = 2 * EnergyWidth + 2,
    localparam int CrossWidth  = 84,
    localparam int ProdWidth   = 2 * CrossWidth
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  logic        [    NumAnt-1:0]                  ant_mask_i,
    // candidates
    input  logic                                          cand_valid_i,
    input  logic        [IndexWidth-1:0]                  cand_index_i,
    input  logic signed [    NumAnt-1:0][   AccWidth-1:0] p1_re_i,
    input  logic signed [    NumAnt-1:0][   AccWidth-1:0] p1_im_i,
    input  logic        [    NumAnt-1:0][EnergyWidth-1:0] r_base_i,
    input  logic signed [    NumAnt-1:0][ DeltaWidth-1:0] r_delta_i,
    // merge of the interleaved bests after the last candidate
    input  logic                                          merge_i,
    output logic                                          idle_o,
    output logic                                          done_o,
    output logic        [IndexWidth-1:0]                  win_index_o,
    output logic signed [    NumAnt-1:0][   AccWidth-1:0] win_p1_re_o,
    output logic signed [    NumAnt-1:0][   AccWidth-1:0] win_p1_im_o,
    output logic        [    NumAnt-1:0][EnergyWidth-1:0] win_r_o,
    output logic        [  NumWidth-1:0]                  win_num_o,
    output logic        [  DenWidth-1:0]                  win_den_o,
    // squares of the winner per antenna, after one more trip through the
    // squares
    input  logic                                          replay_i,
    output logic                                          parts_valid_o,
    output logic        [    NumAnt-1:0][   NumWidth-1:0] win_num_part_o,
    output logic        [    NumAnt-1:0][   DenWidth-1:0] win_den_part_o,
    // numerator and denominator of every candidate
    output logic                                          metric_valid_o,
    output logic        [  NumWidth-1:0]                  metric_num_o,
    output logic        [  DenWidth-1:0]                  metric_den_o,
    // contrast products of the winner once the fold is done
    input  logic                                          contrast_issue_i,
    input  logic        [CrossWidth-1:0]                  contrast_num_i,
    input  logic        [CrossWidth-1:0]                  contrast_den_i,
    output logic                                          contrast_valid_o,
    output logic        [ ProdWidth-1:0]                  contrast_lhs_o,
    output logic        [ ProdWidth-1:0]                  contrast_rhs_o
);

  import pcn_pkg::*;

  localparam int SquareWidth = 2 * AccWidth;
  localparam int MultLatency = 3;
  localparam int CmpStages = MultLatency + 1;
  localparam int Slots = CmpStages + 1;
  localparam int SlotWidth = $clog2(Slots);
  localparam int WaitWidth = $clog2(CmpStages + 1);
  // Registered inputs, energy sum, squares, per-antenna sums, totals
  localparam int MetricStages = 3 + MultLatency;

  typedef struct packed {
    logic [IndexWidth-1:0]                  index;
    logic signed [NumAnt-1:0][AccWidth-1:0] p1_re;
    logic signed [NumAnt-1:0][AccWidth-1:0] p1_im;
    logic [NumAnt-1:0][EnergyWidth-1:0]     r;
  } payload_t;

  typedef struct packed {
    payload_t            payload;
    logic [NumWidth-1:0] num;
    logic [DenWidth-1:0] den;
  } best_t;

  // ---------------------------------------------------------------------------
  // Input registers and energies
  // ---------------------------------------------------------------------------
  logic        [MetricStages:0]                  metric_valid_q;
  logic signed [    NumAnt-1:0][   AccWidth-1:0] p1_re_q;
  logic signed [    NumAnt-1:0][   AccWidth-1:0] p1_im_q;
  logic        [    NumAnt-1:0][EnergyWidth-1:0] r_base_q;
  logic signed [    NumAnt-1:0][ DeltaWidth-1:0] r_delta_q;
  logic        [IndexWidth-1:0]                  index_q;
  payload_t                                      payload_q;
  best_t                                         best_q         [Slots];

  // The winner goes through the squares once more after the fold, so that
  // its per-antenna squares are there for the masks without a register per
  // best. The inputs then hold, and so do the squares.
  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      p1_re_q   <= p1_re_i;
      p1_im_q   <= p1_im_i;
      r_base_q  <= r_base_i;
      r_delta_q <= r_delta_i;
      index_q   <= cand_index_i;
    end else if (replay_i) begin
      p1_re_q   <= best_q[0].payload.p1_re;
      p1_im_q   <= best_q[0].payload.p1_im;
      r_base_q  <= best_q[0].payload.r;
      r_delta_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q.index <= index_q;
    payload_q.p1_re <= p1_re_q;
    payload_q.p1_im <= p1_im_q;
    for (int ant = 0; ant < NumAnt; ant++) begin
      payload_q.r[ant] <= r_base_q[ant] + EnergyWidth'($signed(r_delta_q[ant]));
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic [NumAnt-1:0][SquareWidth-1:0] re_sq;
  logic [NumAnt-1:0][SquareWidth-1:0] im_sq;
  logic [NumAnt-1:0][SquareWidth-1:0] r_sq;

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_square
    pcn_fine_mult #(
        .WidthA(AccWidth),
        .WidthB(AccWidth),
        .Parts (2),
        .Signed(1'b1)
    ) u_re_sq (
        .clk_i(clk_i),
        .a_i  (payload_q.p1_re[ant]),
        .b_i  (payload_q.p1_re[ant]),
        .p_o  (re_sq[ant])
    );

    pcn_fine_mult #(
        .WidthA(AccWidth),
        .WidthB(AccWidth),
        .Parts (2),
        .Signed(1'b1)
    ) u_im_sq (
        .clk_i(clk_i),
        .a_i  (payload_q.p1_im[ant]),
        .b_i  (payload_q.p1_im[ant]),
        .p_o  (im_sq[ant])
    );

    pcn_fine_mult #(
        .WidthA(EnergyWidth),
        .WidthB(EnergyWidth),
        .Parts (2),
        .Signed(1'b0)
    ) u_r_sq (
        .clk_i(clk_i),
        .a_i  (payload_q.r[ant]),
        .b_i  (payload_q.r[ant]),
        .p_o  (r_sq[ant][2*EnergyWidth-1:0])
    );
    assign r_sq[ant][SquareWidth-1:2*EnergyWidth] = '0;
  end

  // ---------------------------------------------------------------------------
  // Numerator and denominator
  // ---------------------------------------------------------------------------
  logic [  NumAnt-1:0][NumWidth-1:0] num_part_q;
  logic [  NumAnt-1:0][DenWidth-1:0] den_part_q;
  logic [NumWidth-1:0]               num_q;
  logic [DenWidth-1:0]               den_q;
  logic                              den_zero_q;

  always_ff @(posedge clk_i) begin
    for (int ant = 0; ant < NumAnt; ant++) begin
      num_part_q[ant] <= ant_mask_i[ant] ? NumWidth'(re_sq[ant]) + NumWidth'(im_sq[ant]) : '0;
      den_part_q[ant] <= ant_mask_i[ant] ? DenWidth'(r_sq[ant]) : '0;
    end
  end

  // A zero denominator only comes with a zero numerator, and it is taken as
  // 0 / 1 so that the comparison stays a total order.
  always_ff @(posedge clk_i) begin
    logic [DenWidth-1:0] den;
    num_q <= num_part_q[0] + num_part_q[1] + num_part_q[2] + num_part_q[3];
    den = den_part_q[0] + den_part_q[1] + den_part_q[2] + den_part_q[3];
    den_q <= (den == '0) ? DenWidth'(1) : den;
    den_zero_q <= den == '0;
  end

  assign metric_valid_o = metric_valid_q[MetricStages];

  // Replay of the winner
  logic [MetricStages-1:0] replay_q;
  logic                    parts_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q      <= '0;
      parts_valid_q <= 1'b0;
    end else if (clear_i) begin
      replay_q      <= '0;
      parts_valid_q <= 1'b0;
    end else begin
      replay_q <= {replay_q[MetricStages-2:0], replay_i};
      if (replay_q[MetricStages-1]) begin
        parts_valid_q <= 1'b1;
      end
    end
  end

  assign parts_valid_o  = parts_valid_q;
  assign win_num_part_o = num_part_q;
  assign win_den_part_o = den_part_q;
  assign metric_num_o   = num_q;
  assign metric_den_o   = den_zero_q ? '0 : den_q;

  // ---------------------------------------------------------------------------
  // Payload delay
  // ---------------------------------------------------------------------------
  payload_t payload_pipe_q[2:MetricStages];

  always_ff @(posedge clk_i) begin
    payload_pipe_q[2] <= payload_q;
    for (int stage = 3; stage <= MetricStages; stage++) begin
      payload_pipe_q[stage] <= payload_pipe_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison against the interleaved bests
  // ---------------------------------------------------------------------------
  // A candidate reads its best into registers, multiplies for three cycles
  // and writes the best back in the fifth cycle. Five bests taken in turn
  // keep every read behind the previous write of the same best.
  logic [    Slots-1:0] best_valid_q;
  logic [SlotWidth-1:0] turn_q;

  typedef enum logic [1:0] {
    MergeIdle,
    MergeRun,
    MergeDone
  } merge_e;

  merge_e                 merge_state_q;
  logic   [SlotWidth-1:0] merge_slot_q;
  logic   [WaitWidth-1:0] merge_wait_q;

  logic                   cmp_valid;
  best_t                  cmp_cand;
  logic   [SlotWidth-1:0] cmp_slot;
  logic                   merge_issue;

  logic                   merge_slot_valid;
  best_t                  merge_best;

  // The fold index is decoded over the existing bests only
  always_comb begin
    merge_slot_valid = 1'b0;
    merge_best       = best_q[0];
    for (int slot = 0; slot < Slots; slot++) begin
      if (merge_slot_q == SlotWidth'(slot)) begin
        merge_slot_valid = best_valid_q[slot];
        merge_best       = best_q[slot];
      end
    end
  end

  assign merge_issue = (merge_state_q == MergeRun) && (merge_wait_q == '0) && merge_slot_valid;

  always_comb begin
    cmp_valid = metric_valid_q[MetricStages];
    cmp_cand  = '{payload: payload_pipe_q[MetricStages], num: num_q, den: den_q};
    cmp_slot  = turn_q;
    if (merge_issue) begin
      cmp_valid = 1'b1;
      cmp_cand  = merge_best;
      cmp_slot  = '0;
    end
    if (contrast_issue_i) begin
      cmp_cand.num = best_q[0].num;
      cmp_cand.den = best_q[0].den;
    end
  end

  // Slot reads decode the existing bests only
  logic                cmp_slot_valid;
  logic [NumWidth-1:0] cmp_slot_num;
  logic [DenWidth-1:0] cmp_slot_den;

  always_comb begin
    cmp_slot_valid = 1'b0;
    cmp_slot_num   = best_q[0].num;
    cmp_slot_den   = best_q[0].den;
    for (int slot = 0; slot < Slots; slot++) begin
      if (cmp_slot == SlotWidth'(slot)) begin
        cmp_slot_valid = best_valid_q[slot];
        cmp_slot_num   = best_q[slot].num;
        cmp_slot_den   = best_q[slot].den;
      end
    end
  end

  // Compare pipeline
  logic  [ CmpStages-1:0] cmp_valid_q;
  logic  [ CmpStages-1:0] cmp_fresh_q;
  logic  [ CmpStages-1:0] cmp_contrast_q;
  logic  [ SlotWidth-1:0] cmp_slot_q       [CmpStages];
  best_t                  cmp_cand_q       [CmpStages];
  logic  [CrossWidth-1:0] best_num_q;
  logic  [CrossWidth-1:0] best_den_q;
  logic  [ ProdWidth-1:0] cand_side;
  logic  [ ProdWidth-1:0] best_side;
  logic                   cmp_wins;
  logic  [IndexWidth-1:0] cmp_target_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q    <= '0;
      cmp_fresh_q    <= '0;
      cmp_contrast_q <= '0;
    end else if (clear_i) begin
      cmp_valid_q    <= '0;
      cmp_fresh_q    <= '0;
      cmp_contrast_q <= '0;
    end else begin
      cmp_valid_q    <= {cmp_valid_q[CmpStages-2:0], cmp_valid};
      cmp_fresh_q    <= {cmp_fresh_q[CmpStages-2:0], !cmp_slot_valid};
      cmp_contrast_q <= {cmp_contrast_q[CmpStages-2:0], contrast_issue_i};
    end
  end

  // The contrast operands take the place of a best for one pass
  always_ff @(posedge clk_i) begin
    best_num_q    <= contrast_issue_i ? contrast_num_i : CrossWidth'(cmp_slot_num);
    best_den_q    <= contrast_issue_i ? contrast_den_i : CrossWidth'(cmp_slot_den);
    cmp_slot_q[0] <= cmp_slot;
    cmp_cand_q[0] <= cmp_cand;
    for (int stage = 1; stage < CmpStages; stage++) begin
      cmp_slot_q[stage] <= cmp_slot_q[stage-1];
      cmp_cand_q[stage] <= cmp_cand_q[stage-1];
    end
  end

  pcn_fine_mult #(
      .WidthA(CrossWidth),
      .WidthB(CrossWidth),
      .Parts (4),
      .Signed(1'b0)
  ) u_cand_side (
      .clk_i(clk_i),
      .a_i  (CrossWidth'(cmp_cand_q[0].num)),
      .b_i  (best_den_q),
      .p_o  (cand_side)
  );

  pcn_fine_mult #(
      .WidthA(CrossWidth),
      .WidthB(CrossWidth),
      .Parts (4),
      .Signed(1'b0)
  ) u_best_side (
      .clk_i(clk_i),
      .a_i  (best_num_q),
      .b_i  (CrossWidth'(cmp_cand_q[0].den)),
      .p_o  (best_side)
  );

  always_comb begin
    cmp_target_index = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (cmp_slot_q[CmpStages-1] == SlotWidth'(slot)) begin
        cmp_target_index = best_q[slot].payload.index;
      end
    end
  end
  assign cmp_wins = cmp_fresh_q[CmpStages-1] || (cand_side > best_side)
      || ((cand_side == best_side)
          && (cmp_cand_q[CmpStages-1].payload.index < cmp_target_index));

  // ---------------------------------------------------------------------------
  // Bests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q   <= '0;
      turn_q         <= '0;
      metric_valid_q <= '0;
    end else if (clear_i) begin
      best_valid_q   <= '0;
      turn_q         <= '0;
      metric_valid_q <= '0;
    end else begin
      metric_valid_q <= {metric_valid_q[MetricStages-1:0], cand_valid_i};
      if (metric_valid_q[MetricStages]) begin
        turn_q <= (turn_q == SlotWidth'(Slots - 1)) ? '0 : turn_q + 1'b1;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (cmp_valid_q[CmpStages-1] && cmp_wins && cmp_slot_q[CmpStages-1] == SlotWidth'(slot)) begin
          best_valid_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (cmp_valid_q[CmpStages-1] && cmp_wins && cmp_slot_q[CmpStages-1] == SlotWidth'(slot)) begin
        best_q[slot] <= cmp_cand_q[CmpStages-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  // The other bests are folded into best 0 one at a time, each after the
  // previous write to best 0 has landed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_state_q <= MergeIdle;
      merge_slot_q  <= '0;
      merge_wait_q  <= '0;
    end else if (clear_i) begin
      merge_state_q <= MergeIdle;
      merge_slot_q  <= '0;
      merge_wait_q  <= '0;
    end else begin
      unique case (merge_state_q)
        MergeIdle: begin
          if (merge_i) begin
            merge_state_q <= MergeRun;
            merge_slot_q  <= SlotWidth'(1);
            merge_wait_q  <= '0;
          end
        end
        MergeRun: begin
          if (merge_wait_q != '0) begin
            merge_wait_q <= merge_wait_q - 1'b1;
          end else begin
            if (merge_slot_valid) begin
              merge_wait_q <= WaitWidth'(CmpStages);
            end
            if (merge_slot_q == SlotWidth'(Slots - 1)) begin
              merge_state_q <= MergeDone;
            end else begin
              merge_slot_q <= merge_slot_q + 1'b1;
            end
          end
        end
        default: begin
          if (merge_wait_q != '0) begin
            merge_wait_q <= merge_wait_q - 1'b1;
          end
        end
      endcase
    end
  end

  assign done_o           = (merge_state_q == MergeDone) && (merge_wait_q == '0) && !(|cmp_valid_q);
  assign idle_o           = !(|metric_valid_q) && !(|cmp_valid_q) && !cand_valid_i;

  assign win_index_o      = best_q[0].payload.index;
  assign win_p1_re_o      = best_q[0].payload.p1_re;
  assign win_p1_im_o      = best_q[0].payload.p1_im;
  assign win_r_o          = best_q[0].payload.r;
  assign win_num_o        = best_q[0].num;
  assign win_den_o        = best_q[0].den;

  assign contrast_valid_o = cmp_contrast_q[CmpStages-1];
  assign contrast_lhs_o   = cand_side;
  assign contrast_rhs_o   = best_side;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  merge_after_candidates_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_i |-> idle_o);

  no_candidate_in_merge_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    merge_state_q != MergeIdle |-> !cand_valid_i);

  contrast_after_fold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    contrast_issue_i |-> done_o && !cand_valid_i && !(|cmp_contrast_q));

  slot_zero_filled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) done_o |-> best_valid_q[0]);

  replay_after_fold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    replay_i |-> done_o && !cand_valid_i && !(|metric_valid_q) && !parts_valid_q);

  // Once valid, the winner's squares hold until the next search
  no_candidate_after_replay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (|replay_q || parts_valid_q) |-> !cand_valid_i);

  parts_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) parts_valid_q |=> $stable(
      num_part_q
  ) && $stable(
      den_part_q
  ));

  parts_of_winner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) $rose(
      parts_valid_q
  ) |-> num_part_q[0] + num_part_q[1] + num_part_q[2] + num_part_q[3] == best_q[0].num);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
