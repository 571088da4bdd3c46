// =============================================================================
// pcn_chest.sv : channel estimator and back-end subcarrier order
// =============================================================================

module pcn_chest
  import pcn_pkg::*;
  import pcn_chest_pkg::*;
#(
    parameter type sym_t        = pcn_spec_sym_t,
    parameter type rd_req_t     = pcn_spec_req_t,
    parameter type rd_rsp_t     = pcn_spec_rsp_t,
    parameter type eq_req_t     = pcn_eq_req_t,
    parameter int  PendingDepth = 8,
    parameter int  OutDepth     = 8
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            sleep_i,
    input  logic                            sym_valid_i,
    input  sym_t                            sym_i,
    output logic                            sym_ready_o,
    input  logic          [1:0][BinWidth:0] progress_i,
    output logic                            rd_req_valid_o,
    output rd_req_t                         rd_req_o,
    input  logic                            rd_req_ready_i,
    input  logic                            rd_rsp_valid_i,
    input  rd_rsp_t                         rd_rsp_i,
    output logic                            release_o,
    output logic                            release_slot_o,
    input  logic                            ifo_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The search metric is for status only
    input  pcn_ifo_rsp_t                    ifo_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            pred_valid_i,
    input  pcn_pred_upd_t                   pred_i,
    output logic                            eq_valid_o,
    output eq_req_t                         eq_o,
    input  logic                            eq_ready_i
);

  localparam int NumBeats = 10;
  localparam int PredDepth = 4;
  localparam int PhaseSlots = 4;
  localparam int PendingWidth = $clog2(PendingDepth + 1);
  localparam int OutWidth = $clog2(OutDepth + 1);
  // Rotation slopes are carried in 2^-20 turns per subcarrier
  localparam int QWidth = AngleWidth + 6;
  localparam int QFrac = 4;
  localparam int WaitWidth = 16;
  // Interpolator passband centre, applied with the backoff slope
  localparam int CentreDelay = pcn_chest_tables::InnerCentre;
  localparam logic [NsymWidth-1:0] FirstPredSymbol = NsymWidth'(3);

  typedef logic signed [QWidth-1:0] q_t;

  // ---------------------------------------------------------------------------
  // Integer-offset result
  // ---------------------------------------------------------------------------
  logic                          ifo_held_q;
  logic        [SerialWidth-1:0] ifo_serial_q;
  logic signed [EpsIntWidth-1:0] ifo_eps_q;
  logic                          ifo_ok_q;
  logic                          ifo_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ifo_held_q   <= 1'b0;
      ifo_serial_q <= '0;
      ifo_eps_q    <= '0;
      ifo_ok_q     <= 1'b0;
    end else if (ifo_valid_i) begin
      ifo_held_q   <= 1'b1;
      ifo_serial_q <= ifo_i.serial;
      ifo_eps_q    <= ifo_i.eps_int;
      ifo_ok_q     <= ifo_i.valid;
    end else if (ifo_take) begin
      ifo_held_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol start
  // ---------------------------------------------------------------------------
  pcn_sym_desc_t                   desc;
  logic                            start;
  logic                            start_training;
  logic                            start_data;
  logic                            can_start;
  logic                            train_busy;
  logic                            data_busy;
  logic                            pipe_empty;
  logic                            ls_busy;
  logic                            ref_pending;
  logic                            training_q;
  logic                            need_pred;
  logic                            pred_ready;

  logic          [SerialWidth-1:0] burst_serial_q;
  logic signed   [EpsIntWidth-1:0] burst_eps_q;
  logic                            burst_ok_q;
  logic          [  NsymWidth-1:0] burst_nsym_q;
  logic          [            1:0] burst_leak_q;
  logic          [            3:0] burst_weight_q;
  logic          [ AngleWidth-1:0] pred_phase;
  logic signed   [ AngleWidth-1:0] pred_slope;
  logic                            pred_weighted;
  logic          [  NsymWidth-1:0] applied_index;
  logic                            context_q;
  sym_ctx_t                        ctx_q          [2];

  assign desc = sym_i.desc;

  assign need_pred  = burst_ok_q && !desc.lost && (desc.index >= FirstPredSymbol)
                   && (desc.ctx.serial == burst_serial_q);
  assign pred_ready = !need_pred || (applied_index >= desc.index);

  // A data symbol may start while the least squares of its burst still runs,
  // because its outer jobs wait for their estimate words one by one.
  always_comb begin
    unique case (desc.kind)
      SYM_TRAINING: begin
        can_start = ifo_held_q && (ifo_serial_q == desc.ctx.serial) && pipe_empty && !ls_busy
                 && !training_q && !train_busy;
      end
      SYM_DATA: begin
        can_start = pred_ready;
      end
      default: begin
        can_start = pipe_empty && !training_q && !train_busy;
      end
    endcase
  end

  assign sym_ready_o    = sym_valid_i && !data_busy && can_start;
  assign start          = sym_valid_i && sym_ready_o;
  assign start_training = start && (desc.kind == SYM_TRAINING);
  assign start_data     = start && (desc.kind == SYM_DATA);
  assign ifo_take       = start_training;

  logic train_ok;
  logic data_ok;

  assign train_ok = !desc.lost && ifo_ok_q;
  assign data_ok  = burst_ok_q && !desc.lost && (desc.ctx.serial == burst_serial_q);

  // Context of the new symbol
  sym_ctx_t                      new_ctx;
  logic signed [EpsIntWidth-1:0] ctx_eps;

  assign ctx_eps = start_training ? ifo_eps_q : burst_eps_q;

  always_comb begin
    new_ctx = '0;
    new_ctx.desc = desc;
    new_ctx.desc.lost = desc.lost || (start_data && !data_ok);
    new_ctx.slot = sym_i.slot;
    new_ctx.quarter = 2'(-(ctx_eps[1:0] * desc.index[1:0]));
    if (need_pred) begin
      new_ctx.pred_phase = pred_phase;
      new_ctx.pred_slope = pred_slope;
      new_ctx.weighted   = pred_weighted;
    end
    new_ctx.backoff_step = AngleWidth'((AngleWidth'(desc.ctx.backoff) + AngleWidth'(CentreDelay)) << 6);
    new_ctx.start_sc = start_subcarrier(ctx_eps);
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ctx_q[context_q] <= new_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_q      <= 1'b0;
      training_q     <= 1'b0;
      burst_serial_q <= '0;
      burst_eps_q    <= '0;
      burst_ok_q     <= 1'b0;
      burst_nsym_q   <= '0;
      burst_leak_q   <= '0;
      burst_weight_q <= '0;
    end else begin
      if (start) begin
        context_q <= !context_q;
      end
      if (start_training) begin
        training_q     <= 1'b1;
        burst_serial_q <= desc.ctx.serial;
        burst_eps_q    <= ifo_eps_q;
        burst_ok_q     <= train_ok;
        burst_nsym_q   <= desc.ctx.nsym;
        burst_leak_q   <= desc.ctx.run_leak;
        burst_weight_q <= desc.ctx.pred_weight;
      end else if (training_q && !train_busy && !ls_busy) begin
        training_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Predictions
  // ---------------------------------------------------------------------------
  pcn_chest_predict #(
      .pred_t(pcn_pred_upd_t),
      .Depth (PredDepth)
  ) u_predict (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (start_training),
      .burst_serial_i (burst_serial_q),
      .burst_nsym_i   (burst_nsym_q),
      .start_i        (start_data),
      .index_i        (desc.index),
      .pred_valid_i   (pred_valid_i),
      .pred_i         (pred_i),
      .phase_o        (pred_phase),
      .slope_o        (pred_slope),
      .weighted_o     (pred_weighted),
      .applied_index_o(applied_index)
  );

  // ---------------------------------------------------------------------------
  // Subcarrier sequences, training and data apart
  // ---------------------------------------------------------------------------
  logic train_valid;
  job_t train_job;
  logic train_ready;
  logic data_valid;
  job_t data_job;
  logic data_ready;

  pcn_chest_order u_train_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_training && train_ok),
      .mode_i        (MODE_TRAIN),
      .start_sc_i    (new_ctx.start_sc),
      .bin_offset_i  (BinWidth'(ctx_eps)),
      .context_i     (context_q),
      .run_on_i      (1'b0),
      .first_symbol_i(1'b0),
      .drained_i     (pipe_empty),
      .job_valid_o   (train_valid),
      .job_o         (train_job),
      .job_ready_i   (train_ready),
      .busy_o        (train_busy)
  );

  pcn_chest_order u_data_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_data),
      .mode_i        (data_ok ? MODE_DATA : MODE_ZERO),
      .start_sc_i    (new_ctx.start_sc),
      .bin_offset_i  (BinWidth'(ctx_eps)),
      .context_i     (context_q),
      .run_on_i      (burst_leak_q != '0),
      .first_symbol_i(desc.index == NsymWidth'(1)),
      .drained_i     (pipe_empty),
      .job_valid_o   (data_valid),
      .job_o         (data_job),
      .job_ready_i   (data_ready),
      .busy_o        (data_busy)
  );

  // ---------------------------------------------------------------------------
  // Running phases of the current data symbol
  // ---------------------------------------------------------------------------
  // Phase k is kept in slot k mod 4. Pilot k + 4 is read only after the walk
  // has passed pilot k + 2, so every job that takes phase k has been issued
  // before its slot is written again.
  localparam int SlotWidth = $clog2(PhaseSlots);

  logic                     run_valid;
  logic [   AngleWidth-1:0] run_phase;
  logic                     run_anchor;
  logic [              1:0] run_slot;
  logic                     run_busy;
  logic [   AngleWidth-1:0] phase_slot_q  [PhaseSlots];
  logic [   AngleWidth-1:0] anchor_phase_q[NumAnchors];
  logic [RunIndexWidth-1:0] produced_q;
  logic [RunIndexWidth-1:0] produced_next;

  assign produced_next = produced_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (run_valid) begin
      phase_slot_q[produced_next[SlotWidth-1:0]] <= run_phase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      produced_q <= '0;
      for (int slot = 0; slot < NumAnchors; slot++) begin
        anchor_phase_q[slot] <= '0;
      end
    end else if (start_data) begin
      produced_q <= '0;
      for (int slot = 0; slot < NumAnchors; slot++) begin
        anchor_phase_q[slot] <= '0;
      end
    end else if (run_valid) begin
      produced_q <= produced_next;
      if (run_anchor) begin
        anchor_phase_q[run_slot] <= run_phase;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // Training jobs come first, so the least squares keeps every read grant and
  // data jobs take the port only when it has nothing to issue. An outer data
  // job waits until the least squares has written the estimate word at its
  // rank, which it can because both walk the same cyclic order.
  logic [PendingWidth-1:0] pending_count_q;
  logic [    OutWidth-1:0] out_reserved_q;
  logic [   RankWidth-1:0] ls_written_q;
  logic                    ls_done_q;
  logic                    gen_valid;
  job_t                    gen_job;
  logic                    issue_ok;
  logic                    issue;
  logic                    job_written;
  logic                    job_spectrum;
  logic                    job_output;
  logic                    job_estimated;
  logic                    job_phased;
  job_t                    issue_job;

  assign gen_valid = train_valid || data_valid;
  assign gen_job = train_valid ? train_job : data_job;

  assign job_spectrum = needs_spectrum(gen_job.kind);
  assign job_output = makes_output(gen_job.kind);
  assign job_written = {1'b0, gen_job.bin} < progress_i[ctx_q[gen_job.ctx_sel].slot];
  assign job_estimated = !reads_estimate(
      gen_job.kind
  ) || ls_done_q || (ls_written_q > gen_job.rank);

  assign issue_ok = gen_valid && (pending_count_q < PendingWidth'(PendingDepth))
                 && (!job_output || (out_reserved_q < OutWidth'(OutDepth)))
                 && (!job_spectrum || job_written) && job_estimated && job_phased;
  assign issue = issue_ok && (!job_spectrum || rd_req_ready_i);

  // A data job waits for its running phase, and a pilot read for CSI_ref,
  // which sets the scale of its product
  assign job_phased = (gen_job.kind == JOB_RUN) ? !ref_pending : (produced_q >= gen_job.run_index);

  always_comb begin
    issue_job = gen_job;
    if (gen_job.kind == JOB_ANCHOR) begin
      issue_job.phase = anchor_phase_q[anchor_slot(gen_job.freq)];
    end else if (gen_job.run_index != '0) begin
      issue_job.phase = phase_slot_q[gen_job.run_index[SlotWidth-1:0]];
    end else begin
      issue_job.phase = '0;
    end
  end
  assign train_ready = issue && train_valid;
  assign data_ready = issue && !train_valid;

  assign rd_req_valid_o = issue_ok && job_spectrum;
  always_comb begin
    rd_req_o      = '0;
    rd_req_o.slot = ctx_q[gen_job.ctx_sel].slot;
    rd_req_o.bin  = gen_job.bin;
  end

  // ---------------------------------------------------------------------------
  // Pending jobs and spectrum responses
  // ---------------------------------------------------------------------------
  localparam int PendingPtr = $clog2(PendingDepth);

  job_t                       pending_q     [PendingDepth];
  logic    [  PendingPtr-1:0] pending_rd_q;
  logic    [  PendingPtr-1:0] pending_wr_q;
  rd_rsp_t                    rsp_q         [PendingDepth];
  logic    [  PendingPtr-1:0] rsp_rd_q;
  logic    [  PendingPtr-1:0] rsp_wr_q;
  logic    [PendingWidth-1:0] rsp_count_q;
  job_t                       head;
  logic                       head_ready;
  logic                       pop;
  logic                       pop_training;
  logic                       pop_beats;
  logic                       head_spectrum;
  logic                       head_training;

  assign head = pending_q[pending_rd_q];
  assign head_spectrum = needs_spectrum(head.kind);
  assign head_training = is_training(head.kind);
  assign head_ready = (pending_count_q != '0) && (!head_spectrum || (rsp_count_q != '0));

  // The estimate memory has one port, so an outer or anchor job does not
  // take its read cycle when a least-squares word is written in it. The
  // first words of the walk are also kept in registers, because data symbol
  // 1 starts while the least squares still writes on every cycle.
  localparam int CachedWords = 4;
  localparam int CacheIndexWidth = $clog2(CachedWords);

  function automatic logic cached(job_kind_e kind, logic [RankWidth-1:0] rank);
    return (kind == JOB_OUTER) && (rank < RankWidth'(CachedWords));
  endfunction

  logic ls_write_next;
  logic head_blocked;

  assign head_blocked = reads_estimate(head.kind) && ls_write_next && !cached(head.kind, head.rank);

  always_ff @(posedge clk_i) begin
    if (issue) begin
      pending_q[pending_wr_q] <= issue_job;
    end
    if (rd_rsp_valid_i) begin
      rsp_q[rsp_wr_q] <= rd_rsp_i;
    end
  end

  logic rsp_pop;
  assign rsp_pop = pop && head_spectrum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_count_q <= '0;
      pending_rd_q    <= '0;
      pending_wr_q    <= '0;
      rsp_count_q     <= '0;
      rsp_rd_q        <= '0;
      rsp_wr_q        <= '0;
    end else begin
      pending_count_q <= pending_count_q + PendingWidth'(issue) - PendingWidth'(pop);
      rsp_count_q     <= rsp_count_q + PendingWidth'(rd_rsp_valid_i) - PendingWidth'(rsp_pop);
      if (issue) begin
        pending_wr_q <= pending_wr_q + 1'b1;
      end
      if (pop) begin
        pending_rd_q <= pending_rd_q + 1'b1;
      end
      if (rd_rsp_valid_i) begin
        rsp_wr_q <= rsp_wr_q + 1'b1;
      end
      if (rsp_pop) begin
        rsp_rd_q <= rsp_rd_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Join and antenna beats
  // ---------------------------------------------------------------------------
  logic              hold_busy_q;
  job_t              hold_job_q;
  pcn_iq_vec_t       hold_y_q;
  logic        [1:0] hold_beat_q;
  pcn_iq_vec_t       head_y;

  assign head_y = head_spectrum ? rsp_q[rsp_rd_q].y : '0;
  assign pop_training = head_ready && head_training;
  assign pop_beats = head_ready && !head_training && !head_blocked
                  && (!hold_busy_q || (hold_beat_q == 2'd3));
  assign pop = pop_training || pop_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_busy_q <= 1'b0;
      hold_beat_q <= '0;
    end else if (pop_beats) begin
      hold_busy_q <= 1'b1;
      hold_beat_q <= '0;
    end else if (hold_busy_q) begin
      hold_beat_q <= hold_beat_q + 1'b1;
      if (hold_beat_q == 2'd3) begin
        hold_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_beats) begin
      hold_job_q <= head;
      hold_y_q   <= head_y;
    end
  end

  // A lost symbol needs no reads, so it can finish before the FFT has
  // written all its bins. Its release waits until the slot is complete.
  localparam logic [BinWidth:0] SlotFull = (BinWidth + 1)'(FftSize);

  logic       want_release;
  logic       want_slot;
  logic [1:0] release_pending_q;
  logic [1:0] release_ready;

  assign want_release = (pop && head.release_slot) || (start_training && !train_ok)
                     || (start && !(desc.kind inside {SYM_TRAINING, SYM_DATA}));
  assign want_slot = pop ? ctx_q[head.ctx_sel].slot : sym_i.slot;

  for (genvar slot = 0; slot < 2; slot++) begin : g_release
    assign release_ready[slot] = release_pending_q[slot] && (progress_i[slot] == SlotFull);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= '0;
      release_o         <= 1'b0;
      release_slot_o    <= 1'b0;
    end else begin
      release_o <= 1'b0;
      if (release_ready[0]) begin
        release_pending_q[0] <= 1'b0;
        release_o            <= 1'b1;
        release_slot_o       <= 1'b0;
      end else if (release_ready[1]) begin
        release_pending_q[1] <= 1'b0;
        release_o            <= 1'b1;
        release_slot_o       <= 1'b1;
      end
      if (want_release) begin
        release_pending_q[want_slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Training path
  // ---------------------------------------------------------------------------
  logic                      ls_write;
  logic      [AddrWidth-1:0] ls_addr;
  est_word_t                 ls_word;
  logic      [ CsiWidth-1:0] csi_ref;

  pcn_chest_ls u_ls (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_training && train_ok),
      .ant_mask_i   (desc.ctx.ant_mask),
      .in_valid_i   (pop_training),
      .in_job_i     (head),
      .in_y_i       (head_y),
      .write_next_o (ls_write_next),
      .write_o      (ls_write),
      .write_addr_o (ls_addr),
      .write_word_o (ls_word),
      .csi_ref_o    (csi_ref),
      .ref_pending_o(ref_pending),
      .busy_o       (ls_busy)
  );

  // Estimate words written so far, in walk order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ls_written_q <= '0;
      ls_done_q    <= 1'b0;
    end else if (start_training) begin
      ls_written_q <= '0;
      ls_done_q    <= 1'b0;
    end else if (ls_write) begin
      ls_written_q <= ls_written_q + 1'b1;
      ls_done_q    <= ls_written_q == RankWidth'(NumTrain - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate memory
  // ---------------------------------------------------------------------------
  logic      beat_read;
  logic      beat_first;
  logic      hold_cached;
  est_word_t ram_rdata;
  est_word_t ram_hold_q;
  est_word_t cache_q      [CachedWords];
  est_word_t cache_word_q;
  logic      cache_read_q;
  est_word_t mem_word;

  assign beat_first  = hold_busy_q && (hold_beat_q == 2'd0);
  assign hold_cached = cached(hold_job_q.kind, hold_job_q.rank);
  assign beat_read   = beat_first && reads_estimate(hold_job_q.kind) && !hold_cached;
  assign mem_word    = cache_read_q ? cache_word_q : ram_rdata;

  // Copy of the first words, read in the cycle the memory would be
  always_ff @(posedge clk_i) begin
    if (ls_write && (ls_written_q < RankWidth'(CachedWords))) begin
      cache_q[CacheIndexWidth'(ls_written_q)] <= ls_word;
    end
    if (beat_first) begin
      cache_word_q <= cache_q[CacheIndexWidth'(hold_job_q.rank)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_read_q <= 1'b0;
    end else begin
      cache_read_q <= beat_first && hold_cached;
    end
  end

  pcn_ram_sp #(
      .Depth(NumTrain),
      .Width($bits(est_word_t))
  ) u_estimate (
      .clk_i   (clk_i),
      .sleep_i (sleep_i),
      .enable_i(ls_write || beat_read),
      .write_i (ls_write),
      .addr_i  (ls_write ? ls_addr : hold_job_q.addr),
      .wdata_i (ls_word),
      .rdata_o (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Beat pipeline
  // ---------------------------------------------------------------------------
  logic    [  NumBeats-1:0] beat_valid_q;
  job_t                     beat_job_q   [NumBeats];
  logic    [           1:0] beat_ant_q   [NumBeats];
  pcn_iq_t                  beat_y_q     [NumBeats];
  pcn_iq_t                  beat_src_q   [NumBeats];
  logic    [  CsiWidth-1:0] beat_csi_q   [NumBeats];
  logic    [AngleWidth-1:0] beat_angle_q [NumBeats];
  logic    [AngleWidth-1:0] beat_phase_q [       3];
  q_t                       beat_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[NumBeats-2:0], hold_busy_q};
    end
  end

  function automatic logic signed [SampleWidth-1:0] negate(logic signed [SampleWidth-1:0] value);
    return (value == SampleWidth'(-32768)) ? SampleWidth'(32767) : -value;
  endfunction

  function automatic pcn_iq_t turn(pcn_iq_t value, logic [1:0] quarter);
    pcn_iq_t result;
    unique case (quarter)
      2'd0: result = value;
      2'd1: begin
        result.re = negate(value.im);
        result.im = value.re;
      end
      2'd2: begin
        result.re = negate(value.re);
        result.im = negate(value.im);
      end
      default: begin
        result.re = value.im;
        result.im = negate(value.re);
      end
    endcase
    return result;
  endfunction

  // Stage 0
  always_ff @(posedge clk_i) begin
    beat_job_q[0] <= hold_job_q;
    beat_ant_q[0] <= hold_beat_q;
    beat_y_q[0]   <= hold_y_q[hold_beat_q];
    if (beat_valid_q[0] && (beat_ant_q[0] == 2'd0)) begin
      ram_hold_q <= mem_word;
    end
  end

  // Stage 1: sources
  est_word_t word0;
  pcn_iq_t   turned0;
  job_t      job0;
  q_t        slope0;
  q_t        step0;

  assign job0    = beat_job_q[0];
  assign slope0  = q_t'(ctx_q[job0.ctx_sel].pred_slope);
  assign step0   = q_t'({1'b0, ctx_q[job0.ctx_sel].backoff_step}) <<< QFrac;
  assign word0   = (beat_ant_q[0] == 2'd0) ? mem_word : ram_hold_q;
  assign turned0 = turn(beat_y_q[0], ctx_q[job0.ctx_sel].quarter);

  always_ff @(posedge clk_i) begin
    beat_job_q[1]   <= job0;
    beat_ant_q[1]   <= beat_ant_q[0];
    beat_y_q[1]     <= (job0.kind == JOB_ZERO) ? '0 : turned0;
    beat_src_q[1]   <= '0;
    beat_csi_q[1]   <= '0;
    beat_q_q        <= '0;
    beat_phase_q[1] <= '0;
    unique case (job0.kind)
      JOB_OUTER, JOB_RUN: begin
        beat_src_q[1]   <= word0.h[beat_ant_q[0]];
        beat_csi_q[1]   <= word0.csi;
        beat_q_q        <= slope0;
        beat_phase_q[1] <= ctx_q[job0.ctx_sel].pred_phase + job0.phase;
      end
      JOB_ANCHOR: begin
        beat_src_q[1]   <= word0.h[beat_ant_q[0]];
        beat_q_q        <= slope0 + step0;
        beat_phase_q[1] <= ctx_q[job0.ctx_sel].pred_phase + job0.phase;
      end
      JOB_PILOT: begin
        beat_src_q[1] <= job0.pilot_sign ? turn(turned0, 2'd2) : turned0;
        beat_q_q      <= step0;
      end
      JOB_INNER: begin
        beat_q_q <= -step0;
      end
      default: ;
    endcase
  end

  // Stage 2: rotation angle, f x q modulo one turn
  q_t angle_fine;

  assign angle_fine = QWidth'(beat_job_q[1].freq * beat_q_q);

  always_ff @(posedge clk_i) begin
    beat_job_q[2]   <= beat_job_q[1];
    beat_ant_q[2]   <= beat_ant_q[1];
    beat_y_q[2]     <= beat_y_q[1];
    beat_src_q[2]   <= beat_src_q[1];
    beat_csi_q[2]   <= beat_csi_q[1];
    beat_angle_q[2] <= AngleWidth'((angle_fine + QWidth'(1 << (QFrac - 1))) >>> QFrac);
    beat_phase_q[2] <= beat_phase_q[1];
  end

  // Stage 3: prediction phase and running phase
  always_ff @(posedge clk_i) begin
    beat_job_q[3]   <= beat_job_q[2];
    beat_ant_q[3]   <= beat_ant_q[2];
    beat_y_q[3]     <= beat_y_q[2];
    beat_src_q[3]   <= beat_src_q[2];
    beat_csi_q[3]   <= beat_csi_q[2];
    beat_angle_q[3] <= beat_angle_q[2] + beat_phase_q[2];
  end

  // Stages 4 to 9 carry the beat
  for (genvar stage = 4; stage < NumBeats; stage++) begin : g_carry
    always_ff @(posedge clk_i) begin
      beat_job_q[stage]   <= beat_job_q[stage-1];
      beat_ant_q[stage]   <= beat_ant_q[stage-1];
      beat_y_q[stage]     <= beat_y_q[stage-1];
      beat_src_q[stage]   <= beat_src_q[stage-1];
      beat_csi_q[stage]   <= beat_csi_q[stage-1];
      beat_angle_q[stage] <= beat_angle_q[stage-1];
    end
  end

  // Interpolator, read at stage 0 and ready at stage 5
  pcn_iq_t inner_value;
  pcn_iq_t rotated;
  logic    capture;

  assign capture = beat_valid_q[8] && (beat_job_q[8].kind inside {JOB_ANCHOR, JOB_PILOT});

  pcn_chest_inner u_inner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (capture),
      .write_point_i  (beat_job_q[8].point),
      .write_antenna_i(beat_ant_q[8]),
      .write_value_i  (rotated),
      .read_valid_i   (beat_valid_q[0] && (beat_job_q[0].kind == JOB_INNER)),
      .read_target_i  (beat_job_q[0].target),
      .read_antenna_i (beat_ant_q[0]),
      .read_value_o   (inner_value)
  );

  // Rotation, input at stage 5 and output at stage 8
  pcn_chest_rotate u_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_valid_q[5]),
      .value_i((beat_job_q[5].kind == JOB_INNER) ? inner_value : beat_src_q[5]),
      .angle_i(beat_angle_q[5]),
      .value_o(rotated)
  );

  // Stage 9: mask and power
  localparam int SquareWidth = 2 * SampleWidth;
  localparam int AccWidth = SquareWidth + 3;

  pcn_iq_t                   masked;
  pcn_iq_t                   h9_q;
  logic    [SquareWidth-1:0] square_re_q;
  logic    [SquareWidth-1:0] square_im_q;

  assign masked = ctx_q[beat_job_q[8].ctx_sel].desc.ctx.ant_mask[beat_ant_q[8]] ? rotated : '0;

  always_ff @(posedge clk_i) begin
    h9_q        <= masked;
    square_re_q <= SquareWidth'(masked.re * masked.re);
    square_im_q <= SquareWidth'(masked.im * masked.im);
  end

  // ---------------------------------------------------------------------------
  // Running phase from the outer pilots
  // ---------------------------------------------------------------------------
  pcn_chest_run u_run (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_q[9] && (beat_job_q[9].kind == JOB_RUN)),
      .beat_antenna_i (beat_ant_q[9]),
      .beat_restart_i (beat_job_q[9].run_restart),
      .beat_sign_i    (beat_job_q[9].pilot_sign),
      .beat_weighted_i(ctx_q[beat_job_q[9].ctx_sel].weighted),
      .beat_freq_i    (beat_job_q[9].freq),
      .beat_h_i       (h9_q),
      .beat_y_i       (beat_y_q[9]),
      .leak_i         (burst_leak_q),
      .weight_i       (burst_weight_q),
      .csi_ref_i      (csi_ref),
      .phase_valid_o  (run_valid),
      .phase_o        (run_phase),
      .anchor_o       (run_anchor),
      .anchor_slot_o  (run_slot),
      .busy_o         (run_busy)
  );

  // ---------------------------------------------------------------------------
  // Assembly and output queue
  // ---------------------------------------------------------------------------
  localparam int OutPtr = $clog2(OutDepth);

  // verilator lint_off UNUSEDSIGNAL
  // The job travels whole, the last stage reads only its flags
  job_t                       job9;
  // verilator lint_on UNUSEDSIGNAL
  logic                       out_beat;
  logic                       out_push;
  pcn_iq_vec_t                asm_y_q;
  pcn_iq_vec_t                asm_h_q;
  logic        [AccWidth-1:0] power_q;
  logic        [AccWidth-1:0] power_sum;
  eq_req_t                    entry;

  assign job9 = beat_job_q[9];
  assign out_beat = beat_valid_q[9] && makes_output(job9.kind);
  assign out_push = out_beat && (beat_ant_q[9] == 2'd3);
  assign power_sum = ((beat_ant_q[9] == 2'd0) ? '0 : power_q)
                   + AccWidth'(square_re_q) + AccWidth'(square_im_q);

  always_ff @(posedge clk_i) begin
    if (out_beat) begin
      asm_y_q[beat_ant_q[9]] <= beat_y_q[9];
      asm_h_q[beat_ant_q[9]] <= h9_q;
      power_q                <= power_sum;
    end
  end

  always_comb begin
    entry      = '0;
    entry.y    = asm_y_q;
    entry.h    = asm_h_q;
    entry.y[3] = beat_y_q[9];
    entry.h[3] = h9_q;
    unique case (job9.kind)
      JOB_OUTER: entry.csi = beat_csi_q[9];
      JOB_INNER: entry.csi = CsiWidth'(power_sum >> 2);
      default:   entry.csi = '0;
    endcase
    entry.csi_ref    = (job9.kind == JOB_ZERO) ? '0 : csi_ref;
    entry.freq       = job9.freq;
    entry.pilot      = job9.pilot;
    entry.pilot_sign = job9.pilot_sign;
    entry.first      = job9.first;
    entry.final_bin  = job9.final_bin;
    entry.start_sc   = ctx_q[job9.ctx_sel].start_sc;
    entry.desc       = ctx_q[job9.ctx_sel].desc;
  end

  // An entry queued before CSI_ref of its burst is known is held back and
  // takes the value when it arrives, so every step up to the weight can run
  // ahead of the last least-squares job.
  eq_req_t                out_q       [OutDepth];
  logic    [OutDepth-1:0] out_wait_q;
  logic    [  OutPtr-1:0] out_rd_q;
  logic    [  OutPtr-1:0] out_wr_q;
  logic    [OutWidth-1:0] out_count_q;
  logic                   out_pop;

  assign eq_valid_o = (out_count_q != '0) && !out_wait_q[out_rd_q];
  assign eq_o       = out_q[out_rd_q];
  assign out_pop    = eq_valid_o && eq_ready_i;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < OutDepth; index++) begin
      if (out_push && (out_wr_q == OutPtr'(index))) begin
        out_q[index] <= entry;
      end else if (!ref_pending && out_wait_q[index]) begin
        out_q[index].csi_ref <= csi_ref;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wait_q <= '0;
    end else begin
      for (int index = 0; index < OutDepth; index++) begin
        if (out_push && (out_wr_q == OutPtr'(index))) begin
          out_wait_q[index] <= ref_pending && (job9.kind != JOB_ZERO);
        end else if (!ref_pending) begin
          out_wait_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q    <= '0;
      out_rd_q       <= '0;
      out_wr_q       <= '0;
      out_reserved_q <= '0;
    end else begin
      out_count_q    <= out_count_q + OutWidth'(out_push) - OutWidth'(out_pop);
      out_reserved_q <= out_reserved_q + OutWidth'(issue && job_output) - OutWidth'(out_pop);
      if (out_push) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
    end
  end

  assign pipe_empty = (pending_count_q == '0) && !hold_busy_q && (beat_valid_q == '0) && !run_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [WaitWidth-1:0] pred_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_wait_q <= '0;
    end else if (sym_valid_i && (desc.kind == SYM_DATA) && !pred_ready) begin
      pred_wait_q <= pred_wait_q + 1'b1;
    end else begin
      pred_wait_q <= '0;
    end
  end

  pred_wait_short_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pred_wait_q < WaitWidth'(SymCycles));

  // The running phases of a symbol are complete before the next one starts
  run_idle_at_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_data |-> !run_busy);

  run_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_valid |-> produced_q < RunIndexWidth'(NumOuterPilots));

  // A phase slot is written again only after its last reader was issued
  phase_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && (gen_job.run_index != '0) |-> gen_job.run_index + RunIndexWidth'(PhaseSlots) > produced_q);

  rd_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));

  eq_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eq_valid_o && !eq_ready_i |=> eq_valid_o && $stable(
      eq_o
  ));

  rsp_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> rsp_count_q < PendingWidth'(PendingDepth) || rsp_pop);

  out_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> out_count_q < OutWidth'(OutDepth) || out_pop);

  port_collision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ls_write && beat_read));

  ifo_not_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ifo_valid_i |-> !ifo_held_q);

  data_in_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_data |-> desc.ctx.serial == burst_serial_q);

  estimate_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_read |-> ls_done_q || ls_written_q > hold_job_q.rank);

  estimate_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_first && hold_cached |-> ls_written_q > hold_job_q.rank);

  wait_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ref_pending |=> out_wait_q == '0);

  no_flush_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sym_valid_i |-> desc.kind inside {SYM_TRAINING, SYM_DATA});
`endif

endmodule
