// =============================================================================
// pcn_fine_sync.sv : fine timing and fractional offset engine
// =============================================================================

module pcn_fine_sync #(
    parameter type req_t = pcn_pkg::pcn_search_req_t,
    parameter type rsp_t = pcn_pkg::pcn_search_rsp_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 req_valid_i,
    input  req_t                                                 req_i,
    output logic                                                 req_ready_o,
    input  logic                                                 abort_i,
    output logic                                                 rsp_valid_o,
    output rsp_t                                                 rsp_o,
    input  logic                        [pcn_pkg::TimeWidth-1:0] written_count_i,
    output logic                        [                   3:0] cap_req_valid_o,
    output pcn_pkg::pcn_cap_req_t       [                   3:0] cap_req_o,
    input  logic                        [                   3:0] cap_req_ready_i,
    input  logic                        [                   3:0] cap_rsp_valid_i,
    input  pcn_pkg::pcn_cond_pair_rsp_t [                   3:0] cap_rsp_i,
    output logic                                                 busy_o
);

  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int StreamDepth = 16;
  localparam int SlotWidth = $clog2(StreamDepth);
  localparam int FreeWidth = $clog2(StreamDepth + 1);
  localparam int AccWidth = 41;
  localparam int EnergyWidth = 40;
  localparam int DeltaWidth = 38;
  localparam int IndexWidth = 6;
  localparam int NumWidth = 2 * AccWidth + 1;
  localparam int DenWidth = 2 * EnergyWidth + 2;
  localparam int CrossWidth = 84;
  localparam int ProdWidth = 2 * CrossWidth;
  localparam int StepWidth = 9;
  localparam int LaneWidth = $clog2(NumLanes);
  localparam int ClipSettleCycles = 3;
  localparam int CpLimitShift = 6;
  localparam int DiffWidth = AngleWidth + 1;
  localparam int WeightShift = 4;
  localparam int WeightWidth = 5;
  localparam int CorrWidth = FracWidth + WeightShift;
  localparam int LargestCorrection = 255 << CpLimitShift;

  // Sequences from the first candidate of a pass
  localparam int P1Mirror = 768;
  localparam int FwdFirst = 1;
  localparam int FwdLast = P1Terms + NumLanes - 1;
  localparam int BwdFirst = P1Mirror + NumLanes - 2;
  localparam int BwdLast = P1Mirror - P1Terms;

  // P2 sequences from the winner
  localparam int P2FwdFirst = P1Mirror + 1;
  localparam int P2FwdLast = P1Mirror + P2Terms;
  localparam int P2BwdFirst = FftSize - 1;
  localparam int P2BwdLast = FftSize - P2Terms;

  // Clip span of candidate 0
  localparam int ClipFirst = 1;
  localparam int ClipSpan = FftSize - 1;

  typedef enum logic [2:0] {
    StateIdle,
    StatePasses,
    StateMerge,
    StateSecond,
    StateFinish
  } state_e;

  // ---------------------------------------------------------------------------
  // Search parameters
  // ---------------------------------------------------------------------------
  state_e                        state_q;
  logic        [  TimeWidth-1:0] first_cand_q;
  logic        [            6:0] search_win_q;
  logic        [     NumAnt-1:0] ant_mask_q;
  logic        [     NumAnt-1:0] job_ant_mask_q;
  logic        [           15:0] fine_thresh_q;
  logic        [            3:0] dead_shift_q;
  logic        [  ClipWidth-1:0] sat_limit_q;
  logic        [            3:0] contrast_q;
  logic                          two_passes_q;

  // Cyclic-prefix estimate of the detection
  logic signed [ GammaWidth-1:0] gamma_re_q;
  logic signed [ GammaWidth-1:0] gamma_im_q;
  logic                          cp_clip_q;
  logic        [            1:0] listen_ant_q;
  logic        [WeightWidth-1:0] cp_weight_q;
  logic        [            7:0] cp_limit_q;

  logic                          req_fire;
  logic                          inflight_any;

  assign req_ready_o = (state_q == StateIdle) && !inflight_any;
  assign req_fire    = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      first_cand_q   <= req_i.centre - TimeWidth'(req_i.search_win >> 1);
      search_win_q   <= req_i.search_win;
      ant_mask_q     <= req_i.ant_mask;
      job_ant_mask_q <= req_i.job_ant_mask;
      fine_thresh_q  <= req_i.fine_thresh;
      dead_shift_q   <= req_i.dead_shift;
      sat_limit_q    <= req_i.sat_clip_limit;
      contrast_q     <= req_i.contrast;
      two_passes_q   <= req_i.search_win > 7'(NumLanes);
      gamma_re_q     <= req_i.gamma_re;
      gamma_im_q     <= req_i.gamma_im;
      cp_clip_q      <= req_i.cp_clip;
      listen_ant_q   <= req_i.listen_ant;
      cp_weight_q    <= req_i.cp_weight;
      cp_limit_q     <= req_i.cp_limit;
    end
  end

  // Sequences of the first request start from the request itself, since the
  // registered copy is not yet valid in that cycle.
  logic [TimeWidth-1:0] req_first_cand;
  assign req_first_cand = req_i.centre - TimeWidth'(req_i.search_win >> 1);

  // ---------------------------------------------------------------------------
  // Sequences and sample streams
  // ---------------------------------------------------------------------------
  logic                 fwd_seq_load;
  logic [TimeWidth-1:0] fwd_seq_first;
  logic [TimeWidth-1:0] fwd_seq_last;
  logic                 fwd_seq_has;
  logic [TimeWidth-1:0] fwd_seq_pair;
  logic [          1:0] fwd_seq_mask;
  logic                 fwd_take;
  logic                 bwd_seq_load;
  logic [TimeWidth-1:0] bwd_seq_first;
  logic [TimeWidth-1:0] bwd_seq_last;
  logic                 bwd_seq_has;
  logic [TimeWidth-1:0] bwd_seq_pair;
  logic [          1:0] bwd_seq_mask;
  logic                 bwd_take;
  logic                 clip_seq_has;
  logic [TimeWidth-1:0] clip_seq_pair;
  logic [          1:0] clip_seq_mask;
  logic                 clip_take;
  logic                 stream_clear;

  assign stream_clear = abort_i || req_fire;

  pcn_fine_seq #(
      .Descending(1'b0)
  ) u_fwd_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(abort_i),
      .load_i (fwd_seq_load),
      .first_i(fwd_seq_first),
      .last_i (fwd_seq_last),
      .has_o  (fwd_seq_has),
      .pair_o (fwd_seq_pair),
      .mask_o (fwd_seq_mask),
      .take_i (fwd_take)
  );

  pcn_fine_seq #(
      .Descending(1'b1)
  ) u_bwd_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(abort_i),
      .load_i (bwd_seq_load),
      .first_i(bwd_seq_first),
      .last_i (bwd_seq_last),
      .has_o  (bwd_seq_has),
      .pair_o (bwd_seq_pair),
      .mask_o (bwd_seq_mask),
      .take_i (bwd_take)
  );

  pcn_fine_seq #(
      .Descending(1'b0)
  ) u_clip_seq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(abort_i),
      .load_i (req_fire),
      .first_i(req_first_cand - TimeWidth'(req_i.backoff)),
      .last_i (req_first_cand + TimeWidth'(req_i.search_win) + TimeWidth'(ClipSpan - 1)),
      .has_o  (clip_seq_has),
      .pair_o (clip_seq_pair),
      .mask_o (clip_seq_mask),
      .take_i (clip_take)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Clip counting sorts samples by index, so the clip pair mask has no use.
  logic unused_clip_mask;
  assign unused_clip_mask = ^clip_seq_mask;
  // verilator lint_on UNUSEDSIGNAL

  logic                        fwd_fill;
  logic        [SlotWidth-1:0] fwd_fill_slot;
  pcn_iq_vec_t [          1:0] fwd_fill_data;
  logic        [SlotWidth-1:0] fwd_alloc_slot;
  logic        [FreeWidth-1:0] fwd_free;
  logic                        fwd_valid;
  pcn_iq_vec_t                 fwd_sample;
  logic                        fwd_pop;
  logic                        bwd_fill;
  logic        [SlotWidth-1:0] bwd_fill_slot;
  pcn_iq_vec_t [          1:0] bwd_fill_data;
  logic        [SlotWidth-1:0] bwd_alloc_slot;
  logic        [FreeWidth-1:0] bwd_free;
  logic                        bwd_valid;
  pcn_iq_vec_t                 bwd_sample;
  logic                        bwd_pop;

  pcn_fine_stream #(
      .Depth     (StreamDepth),
      .Descending(1'b0)
  ) u_fwd_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (stream_clear),
      .alloc_i       (fwd_take),
      .alloc_mask_i  (fwd_seq_mask),
      .alloc_slot_o  (fwd_alloc_slot),
      .free_o        (fwd_free),
      .fill_i        (fwd_fill),
      .fill_slot_i   (fwd_fill_slot),
      .fill_data_i   (fwd_fill_data),
      .sample_valid_o(fwd_valid),
      .sample_o      (fwd_sample),
      .pop_i         (fwd_pop)
  );

  pcn_fine_stream #(
      .Depth     (StreamDepth),
      .Descending(1'b1)
  ) u_bwd_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (stream_clear),
      .alloc_i       (bwd_take),
      .alloc_mask_i  (bwd_seq_mask),
      .alloc_slot_o  (bwd_alloc_slot),
      .free_o        (bwd_free),
      .fill_i        (bwd_fill),
      .fill_slot_i   (bwd_fill_slot),
      .fill_data_i   (bwd_fill_data),
      .sample_valid_o(bwd_valid),
      .sample_o      (bwd_sample),
      .pop_i         (bwd_pop)
  );

  // ---------------------------------------------------------------------------
  // Request ports
  // ---------------------------------------------------------------------------
  logic                             running;
  logic                             rsp_lost;
  logic                             clip_rsp_valid;
  logic [TimeWidth-1:0]             clip_rsp_index;
  logic [          1:0][NumAnt-1:0] clip_rsp_flags;

  assign running = (state_q != StateIdle) && !abort_i;

  pcn_fine_ports #(
      .StreamDepth(StreamDepth)
  ) u_ports (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort_i),
      .running_i       (running),
      .written_count_i (written_count_i),
      .fwd_seq_has_i   (fwd_seq_has),
      .fwd_seq_pair_i  (fwd_seq_pair),
      .fwd_free_i      (fwd_free),
      .fwd_alloc_slot_i(fwd_alloc_slot),
      .fwd_take_o      (fwd_take),
      .fwd_fill_o      (fwd_fill),
      .fwd_fill_slot_o (fwd_fill_slot),
      .fwd_fill_data_o (fwd_fill_data),
      .bwd_seq_has_i   (bwd_seq_has),
      .bwd_seq_pair_i  (bwd_seq_pair),
      .bwd_free_i      (bwd_free),
      .bwd_alloc_slot_i(bwd_alloc_slot),
      .bwd_take_o      (bwd_take),
      .bwd_fill_o      (bwd_fill),
      .bwd_fill_slot_o (bwd_fill_slot),
      .bwd_fill_data_o (bwd_fill_data),
      .clip_seq_has_i  (clip_seq_has),
      .clip_seq_pair_i (clip_seq_pair),
      .clip_take_o     (clip_take),
      .clip_rsp_valid_o(clip_rsp_valid),
      .clip_rsp_index_o(clip_rsp_index),
      .clip_rsp_flags_o(clip_rsp_flags),
      .cap_req_valid_o (cap_req_valid_o),
      .cap_req_o       (cap_req_o),
      .cap_req_ready_i (cap_req_ready_i),
      .cap_rsp_valid_i (cap_rsp_valid_i),
      .cap_rsp_i       (cap_rsp_i),
      .lost_o          (rsp_lost),
      .inflight_o      (inflight_any)
  );

  // A lost response fails the search
  logic lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (req_fire) begin
      lost_q <= 1'b0;
    end else if (rsp_lost) begin
      lost_q <= 1'b1;
    end
  end

  // Open clip requests
  logic [9:0] clip_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_open_q <= '0;
    end else if (abort_i || req_fire) begin
      clip_open_q <= '0;
    end else begin
      clip_open_q <= clip_open_q + 10'(clip_take) - 10'(clip_rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Window loads and steps
  // ---------------------------------------------------------------------------
  logic                 load_fwd;
  logic                 load_bwd;
  logic                 step_shift;
  logic                 step_run;
  logic                 steps_done;
  logic                 unload;
  logic                 second_pass;
  logic [StepWidth-1:0] step_number;
  logic [          1:0] step_ant;
  logic [LaneWidth-1:0] unload_index;
  logic                 lanes_idle;
  logic                 op_valid;
  logic                 op_p2;
  logic                 op_first;
  logic                 p2_issue;
  logic [          6:0] p2_count_q;

  pcn_fine_step u_step (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (req_fire),
      .search_win_i  (search_win_q),
      .two_passes_i  (two_passes_q),
      .fwd_valid_i   (fwd_valid),
      .bwd_valid_i   (bwd_valid),
      .lanes_idle_i  (lanes_idle),
      .load_fwd_o    (load_fwd),
      .load_bwd_o    (load_bwd),
      .step_shift_o  (step_shift),
      .run_o         (step_run),
      .done_o        (steps_done),
      .unload_o      (unload),
      .pass_o        (second_pass),
      .step_o        (step_number),
      .ant_o         (step_ant),
      .unload_index_o(unload_index)
  );

  assign op_valid = step_run || p2_issue;
  assign op_p2    = p2_issue;
  assign op_first = p2_issue ? (p2_count_q == '0) : (step_number == StepWidth'(1));

  assign fwd_pop  = load_fwd || step_shift || p2_issue;
  assign bwd_pop  = load_bwd || step_shift || p2_issue;

  logic signed [NumAnt-1:0][   AccWidth-1:0] lane_p1_re;
  logic signed [NumAnt-1:0][   AccWidth-1:0] lane_p1_im;
  logic        [NumAnt-1:0][EnergyWidth-1:0] lane_r_base;
  logic signed [NumAnt-1:0][ DeltaWidth-1:0] lane_r_delta;
  logic signed [NumAnt-1:0][   AccWidth-1:0] lane_p2_re;
  logic signed [NumAnt-1:0][   AccWidth-1:0] lane_p2_im;

  pcn_fine_lanes #(
      .Lanes(NumLanes)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fwd_shift_i (load_fwd || step_shift),
      .fwd_sample_i(fwd_sample),
      .bwd_shift_i (load_bwd || step_shift),
      .bwd_sample_i(bwd_sample),
      .op_valid_i  (op_valid),
      .op_ant_i    (step_ant),
      .op_step_i   (step_number),
      .op_first_i  (op_first),
      .op_p2_i     (op_p2),
      .unload_i    (unload),
      .idle_o      (lanes_idle),
      .p1_re_o     (lane_p1_re),
      .p1_im_o     (lane_p1_im),
      .r_base_o    (lane_r_base),
      .r_delta_o   (lane_r_delta),
      .p2_re_o     (lane_p2_re),
      .p2_im_o     (lane_p2_im)
  );

  // ---------------------------------------------------------------------------
  // Arg max
  // ---------------------------------------------------------------------------
  logic                                          argmax_idle;
  logic                                          argmax_done;
  logic                                          merge;
  logic        [IndexWidth-1:0]                  win_index;
  logic signed [    NumAnt-1:0][   AccWidth-1:0] win_p1_re;
  logic signed [    NumAnt-1:0][   AccWidth-1:0] win_p1_im;
  logic        [    NumAnt-1:0][EnergyWidth-1:0] win_r;
  logic        [  NumWidth-1:0]                  win_num;
  logic        [  DenWidth-1:0]                  win_den;
  logic                                          metric_valid;
  logic        [  NumWidth-1:0]                  metric_num;
  logic        [  DenWidth-1:0]                  metric_den;
  logic                                          result_start;
  logic                                          parts_valid;
  logic        [    NumAnt-1:0][   NumWidth-1:0] win_num_part;
  logic        [    NumAnt-1:0][   DenWidth-1:0] win_den_part;
  logic                                          contrast_issue;
  logic        [CrossWidth-1:0]                  contrast_num;
  logic        [CrossWidth-1:0]                  contrast_den;
  logic                                          contrast_valid;
  logic        [ ProdWidth-1:0]                  contrast_lhs;
  logic        [ ProdWidth-1:0]                  contrast_rhs;

  pcn_fine_argmax u_argmax (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (stream_clear),
      .ant_mask_i      (ant_mask_q),
      .cand_valid_i    (unload),
      .cand_index_i    ({second_pass, unload_index}),
      .p1_re_i         (lane_p1_re),
      .p1_im_i         (lane_p1_im),
      .r_base_i        (lane_r_base),
      .r_delta_i       (lane_r_delta),
      .merge_i         (merge),
      .idle_o          (argmax_idle),
      .done_o          (argmax_done),
      .win_index_o     (win_index),
      .win_p1_re_o     (win_p1_re),
      .win_p1_im_o     (win_p1_im),
      .win_r_o         (win_r),
      .win_num_o       (win_num),
      .win_den_o       (win_den),
      .replay_i        (result_start),
      .parts_valid_o   (parts_valid),
      .win_num_part_o  (win_num_part),
      .win_den_part_o  (win_den_part),
      .metric_valid_o  (metric_valid),
      .metric_num_o    (metric_num),
      .metric_den_o    (metric_den),
      .contrast_issue_i(contrast_issue),
      .contrast_num_i  (contrast_num),
      .contrast_den_i  (contrast_den),
      .contrast_valid_o(contrast_valid),
      .contrast_lhs_o  (contrast_lhs),
      .contrast_rhs_o  (contrast_rhs)
  );

  // ---------------------------------------------------------------------------
  // Search state
  // ---------------------------------------------------------------------------
  logic                                         merge_sent_q;
  logic        [  TimeWidth-1:0]                winner_q;
  logic                                         angle_done;
  logic signed [ AngleWidth-1:0]                angle_eps;
  logic                                         result_done;
  logic                                         clip_query;
  logic                                         clip_count_valid;
  logic        [     NumAnt-1:0][ClipWidth-1:0] clip_count;
  logic        [2*ClipWidth-1:0]                clip_limit;
  logic        [     NumAnt-1:0]                clip_early;
  logic                                         eps_ready_q;
  logic                                         clip_ready_q;
  logic                                         clip_asked_q;
  logic        [            1:0]                clip_settle_q;
  logic                                         p2_drained;
  logic                                         p2_sums_q;
  logic signed [ AngleWidth-1:0]                eps_q;
  logic        [     NumAnt-1:0][ClipWidth-1:0] clip_count_q;
  logic                                         respond;

  assign merge        = (state_q == StateMerge) && !merge_sent_q && argmax_idle;
  assign p2_issue     = (state_q == StateSecond) && !p2_sums_q && fwd_valid && bwd_valid;
  assign p2_drained   = (state_q == StateSecond) && p2_sums_q && lanes_idle;
  assign result_start = (state_q == StateMerge) && argmax_done;

  // The second pass follows the first as soon as its last pair is taken,
  // and the P2 sequences start from the winner once the arg max settles.
  logic fwd_seq_pass_q;
  logic bwd_seq_pass_q;

  assign fwd_seq_load = req_fire || result_start
      || ((state_q == StatePasses) && !fwd_seq_has && !abort_i && !fwd_seq_pass_q && two_passes_q);
  assign bwd_seq_load = req_fire || result_start
      || ((state_q == StatePasses) && !bwd_seq_has && !abort_i && !bwd_seq_pass_q && two_passes_q);

  logic [TimeWidth-1:0] winner_next;

  assign winner_next = first_cand_q + TimeWidth'(win_index);

  always_comb begin
    if (result_start) begin
      fwd_seq_first = winner_next + TimeWidth'(P2FwdFirst);
      fwd_seq_last  = winner_next + TimeWidth'(P2FwdLast);
      bwd_seq_first = winner_next + TimeWidth'(P2BwdFirst);
      bwd_seq_last  = winner_next + TimeWidth'(P2BwdLast);
    end else if (req_fire) begin
      fwd_seq_first = req_first_cand + TimeWidth'(FwdFirst);
      fwd_seq_last  = req_first_cand + TimeWidth'(FwdLast);
      bwd_seq_first = req_first_cand + TimeWidth'(BwdFirst);
      bwd_seq_last  = req_first_cand + TimeWidth'(BwdLast);
    end else begin
      fwd_seq_first = first_cand_q + TimeWidth'(NumLanes + FwdFirst);
      fwd_seq_last  = first_cand_q + TimeWidth'(NumLanes + FwdLast);
      bwd_seq_first = first_cand_q + TimeWidth'(NumLanes + BwdFirst);
      bwd_seq_last  = first_cand_q + TimeWidth'(NumLanes + BwdLast);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_seq_pass_q <= 1'b0;
      bwd_seq_pass_q <= 1'b0;
    end else if (req_fire) begin
      fwd_seq_pass_q <= 1'b0;
      bwd_seq_pass_q <= 1'b0;
    end else begin
      if (fwd_seq_load) fwd_seq_pass_q <= 1'b1;
      if (bwd_seq_load) bwd_seq_pass_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StateIdle;
      merge_sent_q  <= 1'b0;
      p2_count_q    <= '0;
      p2_sums_q     <= 1'b0;
      eps_ready_q   <= 1'b0;
      clip_ready_q  <= 1'b0;
      clip_asked_q  <= 1'b0;
      clip_settle_q <= '0;
    end else if (abort_i) begin
      state_q <= StateIdle;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (req_fire) begin
            state_q       <= StatePasses;
            merge_sent_q  <= 1'b0;
            p2_count_q    <= '0;
            p2_sums_q     <= 1'b0;
            eps_ready_q   <= 1'b0;
            clip_ready_q  <= 1'b0;
            clip_asked_q  <= 1'b0;
            clip_settle_q <= '0;
          end
        end
        StatePasses: begin
          if (steps_done) begin
            state_q <= StateMerge;
          end
        end
        StateMerge: begin
          if (merge) begin
            merge_sent_q <= 1'b1;
          end
          if (result_start) begin
            state_q <= StateSecond;
          end
        end
        StateSecond: begin
          if (p2_issue) begin
            p2_count_q <= p2_count_q + 1'b1;
            if (p2_count_q == 7'(P2Terms - 1)) begin
              p2_sums_q <= 1'b1;
            end
          end
          if (p2_drained) begin
            state_q <= StateFinish;
          end
        end
        StateFinish: begin
          if (angle_done) begin
            eps_ready_q <= 1'b1;
          end
          if (respond) begin
            state_q <= StateIdle;
          end
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase

      // Clip counts once every response is in
      if (state_q != StateIdle && !clip_seq_has && clip_open_q == '0) begin
        if (clip_settle_q != 2'(ClipSettleCycles)) begin
          clip_settle_q <= clip_settle_q + 1'b1;
        end
      end
      if (clip_query) begin
        clip_asked_q <= 1'b1;
      end
      if (clip_count_valid) begin
        clip_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_start) begin
      winner_q <= winner_next;
    end
    if (angle_done) begin
      eps_q <= angle_eps;
    end
    if (clip_count_valid) begin
      clip_count_q <= clip_count;
    end
  end

  assign clip_query = (state_q == StateSecond || state_q == StateFinish) && !clip_asked_q
      && (clip_settle_q == 2'(ClipSettleCycles)) && !abort_i;

  // ---------------------------------------------------------------------------
  // Peak contrast
  // ---------------------------------------------------------------------------
  logic contrast_done;
  logic contrast_pass;

  pcn_fine_contrast u_contrast (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (stream_clear),
      .contrast_i     (contrast_q),
      .metric_valid_i (metric_valid),
      .metric_num_i   (metric_num),
      .metric_den_i   (metric_den),
      .start_i        (result_start),
      .issue_o        (contrast_issue),
      .operand_num_o  (contrast_num),
      .operand_den_o  (contrast_den),
      .product_valid_i(contrast_valid),
      .product_lhs_i  (contrast_lhs),
      .product_rhs_i  (contrast_rhs),
      .done_o         (contrast_done),
      .pass_o         (contrast_pass)
  );

  // ---------------------------------------------------------------------------
  // Clip counts
  // ---------------------------------------------------------------------------
  pcn_fine_clip u_clip (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (req_fire),
      .first_i          (req_first_cand + TimeWidth'(ClipFirst)),
      .search_win_i     (req_i.search_win),
      .backoff_i        (req_i.backoff),
      .sat_limit_i      (sat_limit_q),
      .step_valid_i     (req_i.step_valid),
      .step_index_i     (req_i.step_index),
      .overdrive_valid_i(req_i.overdrive_valid),
      .overdrive_index_i(req_i.overdrive_index),
      .rsp_valid_i      (clip_rsp_valid),
      .rsp_index_i      (clip_rsp_index),
      .rsp_clip_i       (clip_rsp_flags),
      .abort_i          (abort_i),
      .query_i          (clip_query),
      .query_index_i    (win_index),
      .count_valid_o    (clip_count_valid),
      .count_o          (clip_count),
      .limit_o          (clip_limit),
      .early_o          (clip_early)
  );

  // ---------------------------------------------------------------------------
  // Angle and metric
  // ---------------------------------------------------------------------------
  logic        [          15:0]                 metric_peak;
  logic        [    NumAnt-1:0][PowerWidth-1:0] power;
  logic        [    NumAnt-1:0]                 dead_mask;
  logic        [    NumAnt-1:0]                 sat_mask;
  logic                                         mask_cleared;
  logic        [  ExpWidth-1:0]                 fft_exp;
  logic        [    NumAnt-1:0]                 burst_mask;
  logic                                         angle_start;
  logic                                         angle_sent_q;
  logic        [    NumAnt-1:0]                 angle_mask;
  logic                                         cp_start;
  logic                                         cp_pending_q;
  logic                                         cp_done;
  logic signed [AngleWidth-1:0]                 cp_angle;

  // The angle waits for the burst mask, because an antenna that clips only
  // under the burst can still be in the search mask and would bias eps_frac.
  // The masks are known long before the P2 sums, so no cycle is lost. An
  // empty burst mask makes the detection a false alarm, and the search mask
  // then keeps the angle defined.
  assign burst_mask = ant_mask_q & ~dead_mask & ~sat_mask;
  assign angle_mask = (burst_mask != '0) ? burst_mask : ant_mask_q;
  assign angle_start = (p2_drained || (state_q == StateFinish)) && result_done && !angle_sent_q
      && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_sent_q <= 1'b0;
    end else if (req_fire) begin
      angle_sent_q <= 1'b0;
    end else if (angle_start) begin
      angle_sent_q <= 1'b1;
    end
  end

  // The angle of Gamma goes first, from the registered request
  assign cp_start = cp_pending_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_pending_q <= 1'b0;
    end else begin
      cp_pending_q <= req_fire;
    end
  end

  pcn_fine_angle u_angle (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (abort_i),
      .start_i   (angle_start),
      .ant_mask_i(angle_mask),
      .p1_re_i   (win_p1_re),
      .p1_im_i   (win_p1_im),
      .p2_re_i   (lane_p2_re),
      .p2_im_i   (lane_p2_im),
      .done_o    (angle_done),
      .eps_o     (angle_eps),
      .cp_start_i(cp_start),
      .gamma_re_i(gamma_re_q),
      .gamma_im_i(gamma_im_q),
      .cp_done_o (cp_done),
      .cp_angle_o(cp_angle)
  );

  pcn_fine_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (result_start),
      .ant_mask_i    (ant_mask_q),
      .job_ant_mask_i(job_ant_mask_q),
      .dead_shift_i  (dead_shift_q),
      .num_i         (win_num),
      .den_i         (win_den),
      .r_i           (win_r),
      .clip_valid_i  (clip_count_valid),
      .clip_count_i  (clip_count),
      .clip_limit_i  (clip_limit),
      .clip_early_i  (clip_early),
      .parts_valid_i (parts_valid),
      .num_part_i    (win_num_part),
      .den_part_i    (win_den_part),
      .done_o        (result_done),
      .metric_peak_o (metric_peak),
      .power_o       (power),
      .dead_mask_o   (dead_mask),
      .sat_mask_o    (sat_mask),
      .mask_cleared_o(mask_cleared),
      .fft_exp_o     (fft_exp)
  );

  // ---------------------------------------------------------------------------
  // Applied fraction
  // ---------------------------------------------------------------------------
  logic                         theta_ready_q;
  logic signed [AngleWidth-1:0] theta_q;
  logic                         gamma_zero;
  logic signed [AngleWidth-1:0] diff_q;
  logic signed [ DiffWidth-1:0] diff_limit;
  logic                         diff_inside;
  logic                         cp_use;
  logic signed [ WeightWidth:0] weight;
  logic signed [ CorrWidth-1:0] weighted;
  logic signed [ FracWidth-1:0] correction;
  logic signed [ FracWidth-1:0] eps_applied;

  assign gamma_zero = (gamma_re_q == '0) && (gamma_im_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_ready_q <= 1'b0;
    end else if (req_fire) begin
      theta_ready_q <= 1'b0;
    end else if (cp_done) begin
      theta_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cp_done) begin
      theta_q <= gamma_zero ? '0 : cp_angle;
    end
    if (angle_done) begin
      diff_q <= theta_q - angle_eps;
    end
  end

  // |d| <= CP_LIMIT x 64, with |-32768| = 32768 outside every limit
  assign diff_limit = DiffWidth'({cp_limit_q, CpLimitShift'(0)});
  assign diff_inside = (DiffWidth'(diff_q) <= diff_limit) && (DiffWidth'(diff_q) >= -diff_limit);

  assign cp_use = (cp_weight_q != '0) && burst_mask[listen_ant_q] && !cp_clip_q && !gamma_zero
      && diff_inside;

  assign weight = $signed({1'b0, cp_weight_q});
  assign weighted = CorrWidth'(diff_q) * CorrWidth'(weight) + CorrWidth'(1 << (WeightShift - 1));
  assign correction = FracWidth'(weighted >>> WeightShift);
  assign eps_applied = cp_use ? FracWidth'(eps_q) + correction : FracWidth'(eps_q);

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign respond = (state_q == StateFinish) && eps_ready_q && result_done && clip_ready_q
      && contrast_done && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= respond;
    end
  end

  always_ff @(posedge clk_i) begin
    if (respond) begin
      rsp_o.pass         <= (metric_peak >= fine_thresh_q) && contrast_pass && !lost_q;
      rsp_o.lost         <= lost_q;
      rsp_o.timing_index <= winner_q;
      rsp_o.eps_frac     <= eps_q;
      rsp_o.eps_applied  <= eps_applied;
      rsp_o.cp_used      <= cp_use;
      rsp_o.metric_peak  <= metric_peak;
      rsp_o.power        <= power;
      rsp_o.dead_mask    <= dead_mask;
      rsp_o.sat_mask     <= sat_mask;
      rsp_o.mask_cleared <= mask_cleared;
      rsp_o.fft_exp      <= fft_exp;
      for (int ant = 0; ant < NumAnt; ant++) begin
        rsp_o.clip_count[ant] <= ant_mask_q[ant] ? clip_count_q[ant] : '0;
      end
    end
  end

  assign busy_o = (state_q != StateIdle) || inflight_any;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i);

  window_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_fire |-> req_i.search_win >= 7'd2 && req_i.search_win <= 7'(SearchCandidates)
        && !req_i.search_win[0]);

  response_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> state_q == StateIdle);

  response_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |=> !rsp_valid_o);

  no_response_after_abort_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> !rsp_valid_o);

  busy_while_searching_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StateIdle |-> busy_o);

  angle_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) angle_start |=> !angle_start);

  angle_before_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) respond |-> angle_sent_q);

  // The CORDIC is free for Gamma at the start of a search and done with it
  // long before the P1 and P2 sums need it
  theta_before_eps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) angle_start |-> theta_ready_q);

  weight_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_fire |-> req_i.cp_weight <= WeightWidth'(16));

  applied_fraction_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> (rsp_o.cp_used || rsp_o.eps_applied == FracWidth'(rsp_o.eps_frac))
        && (!rsp_o.cp_used
        || (rsp_o.eps_applied - FracWidth'(rsp_o.eps_frac) <= FracWidth'(LargestCorrection)
        && rsp_o.eps_applied - FracWidth'(rsp_o.eps_frac) >= -FracWidth'(LargestCorrection))));

  // The burst mask empties only with a saturated antenna or a job antenna
  // left out of the search
  cleared_with_loss_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.mask_cleared |-> (rsp_o.sat_mask != '0)
        || ((job_ant_mask_q & ~ant_mask_q) != '0));

  cleared_leaves_masks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.mask_cleared |-> (ant_mask_q & ~rsp_o.dead_mask & ~rsp_o.sat_mask) != '0);

  lost_fails_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && rsp_o.lost |-> !rsp_o.pass);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
