// =============================================================================
// pcn_chest_order.sv : subcarrier sequence of one symbol
// =============================================================================

module pcn_chest_order
  import pcn_pkg::*;
  import pcn_chest_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  gen_mode_e                   mode_i,
    input  logic signed [FreqWidth-1:0] start_sc_i,
    input  logic        [ BinWidth-1:0] bin_offset_i,
    input  logic                        context_i,
    input  logic                        run_on_i,
    input  logic                        first_symbol_i,
    input  logic                        drained_i,
    output logic                        job_valid_o,
    output job_t                        job_o,
    input  logic                        job_ready_i,
    output logic                        busy_o
);

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SEG_IDLE      = 4'd0,
    SEG_TAP_FIRST = 4'd1,
    SEG_OUTER     = 4'd2,
    SEG_RUN_END   = 4'd3,
    SEG_TAP_LAST  = 4'd4,
    SEG_FINAL_END = 4'd5,
    SEG_ANCHOR    = 4'd6,
    SEG_PILOT     = 4'd7,
    SEG_BARRIER   = 4'd8,
    SEG_INNER     = 4'd9
  } segment_e;

  localparam int CountWidth = RankWidth;
  localparam logic [CountWidth-1:0] OuterLast = CountWidth'(NumTrain - 1);
  localparam logic [CountWidth-1:0] AnchorLast = CountWidth'(NumAnchors - 1);
  localparam logic [CountWidth-1:0] PilotLast = CountWidth'(NumInnerPilots - 1);
  localparam logic [CountWidth-1:0] InnerLast = CountWidth'(NumInner - 1);
  localparam logic [CountWidth-1:0] InnerNegative = CountWidth'(NumInner / 2);
  localparam logic [PointWidth-1:0] FirstPilotPoint = PointWidth'(2);
  localparam logic signed [FreqWidth-1:0] UpperEdge = FreqWidth'(UsedHalf);
  localparam logic signed [FreqWidth-1:0] LowerEdge = -FreqWidth'(TrainLow);
  localparam logic [RunIndexWidth-1:0] RunLast = RunIndexWidth'(NumOuterPilots);
  // Data symbol 1 lets its first subcarriers go ahead of the pilot reads,
  // because they take no running phase and the first LLR must not wait
  localparam logic [CountWidth-1:0] RunHoldoff = CountWidth'(4);

  segment_e                        segment_q;
  logic        [   CountWidth-1:0] count_q;
  logic signed [    FreqWidth-1:0] walk_q;
  gen_mode_e                       mode_q;
  logic        [     BinWidth-1:0] eps_q;
  logic                            context_q;
  logic                            run_on_q;
  logic                            first_symbol_q;
  logic        [RunIndexWidth-1:0] run_count_q;
  logic        [RunIndexWidth-1:0] passed_q;
  logic signed [    FreqWidth-1:0] probe_q;

  // ---------------------------------------------------------------------------
  // Cyclic walk over the outer subcarriers, guard band and inner region skipped
  // ---------------------------------------------------------------------------
  logic signed [    FreqWidth-1:0] walk_next;
  logic                            run_edge;

  assign run_edge = (walk_q == UpperEdge) || (walk_q == LowerEdge);

  always_comb begin
    if (walk_q == UpperEdge) begin
      walk_next = -UpperEdge;
    end else if (walk_q == LowerEdge) begin
      walk_next = -LowerEdge;
    end else begin
      walk_next = walk_q + FreqWidth'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot reads of the running phase
  // ---------------------------------------------------------------------------
  // Outer pilot k + 2 is read once the walk has passed pilot k, so its phase
  // is ready a whole pilot spacing before the first subcarrier that uses it.
  logic                     run_due;
  logic [RunIndexWidth-1:0] run_next;

  assign run_due = run_on_q && (segment_q == SEG_OUTER) && (run_count_q < RunLast)
                && (run_count_q < passed_q + RunIndexWidth'(2))
                && (!first_symbol_q || (passed_q != '0) || (count_q >= RunHoldoff));
  assign run_next = (passed_q < RunLast) ? passed_q + 1'b1 : RunLast;

  // ---------------------------------------------------------------------------
  // Job at the current position
  // ---------------------------------------------------------------------------
  job_t                        next_job;
  logic                        next_valid;
  logic                        segment_done;
  logic signed [FreqWidth-1:0] freq;
  logic signed [FreqWidth-1:0] pilot_step;
  logic        [ BinWidth-1:0] used;
  logic        [          5:0] pilot_index;
  logic        [         63:0] pilot_bits;

  assign pilot_bits = 64'(pcn_chest_tables::PilotBits);

  always_comb begin
    freq          = walk_q;
    pilot_step    = '0;
    segment_done  = 1'b0;
    next_valid    = 1'b0;
    next_job      = '0;
    next_job.kind = JOB_ZERO;

    unique case (segment_q)
      SEG_TAP_FIRST, SEG_TAP_LAST: begin
        next_valid    = 1'b1;
        next_job.kind = JOB_TAP;
        segment_done  = 1'b1;
      end
      SEG_OUTER: begin
        next_valid = 1'b1;
        if (run_due) begin
          freq                 = probe_q;
          next_job.kind        = JOB_RUN;
          next_job.rank        = OuterLast;
          next_job.run_restart = (run_count_q == '0) || run_restart(probe_q);
        end else begin
          next_job.rank = count_q;
          segment_done  = (count_q == OuterLast);
          unique case (mode_q)
            MODE_TRAIN: next_job.kind = JOB_TRAIN;
            MODE_DATA:  next_job.kind = JOB_OUTER;
            default:    next_job.kind = JOB_ZERO;
          endcase
        end
      end
      SEG_RUN_END, SEG_FINAL_END: begin
        next_valid    = 1'b1;
        next_job.kind = JOB_RUN_END;
        segment_done  = 1'b1;
      end
      SEG_ANCHOR: begin
        next_valid    = 1'b1;
        next_job.kind = JOB_ANCHOR;
        next_job.rank = OuterLast;
        segment_done  = (count_q == AnchorLast);
        unique case (count_q[1:0])
          2'd0:    freq = FreqWidth'(pcn_chest_tables::InnerFreq[0]);
          2'd1:    freq = FreqWidth'(pcn_chest_tables::InnerFreq[1]);
          2'd2:    freq = FreqWidth'(pcn_chest_tables::InnerFreq[11]);
          default: freq = FreqWidth'(pcn_chest_tables::InnerFreq[12]);
        endcase
        next_job.point = PointWidth'(count_q[1:0]) +
                         ((count_q[1:0] < 2'd2) ? '0 : PointWidth'(NumInnerPilots));
      end
      SEG_PILOT: begin
        next_valid = 1'b1;
        next_job.kind = JOB_PILOT;
        segment_done = (count_q == PilotLast);
        pilot_step = FreqWidth'(count_q) << $clog2(PilotSpacing);
        freq           = (count_q < CountWidth'(4))
                       ? FreqWidth'(pcn_chest_tables::InnerFreq[2]) + pilot_step
                       : FreqWidth'(pcn_chest_tables::InnerFreq[6]) + pilot_step - FreqWidth'(64);
        next_job.point = PointWidth'(count_q) + FirstPilotPoint;
      end
      // The last pilot may still wait in the output register
      SEG_BARRIER: begin
        segment_done = drained_i && !job_valid_o;
      end
      SEG_INNER: begin
        next_valid = 1'b1;
        next_job.kind = (mode_q == MODE_DATA) ? JOB_INNER : JOB_ZERO;
        segment_done = (count_q == InnerLast);
        freq = FreqWidth'(count_q) - FreqWidth'(InnerNegative) +
               FreqWidth'(count_q >= InnerNegative);
        next_job.target = TargetWidth'(count_q);
      end
      default: ;
    endcase

    used = used_index(freq);
    pilot_index = used[9:4];

    next_job.freq = freq;
    next_job.bin = BinWidth'(freq) + eps_q;
    next_job.addr = train_addr(freq);
    next_job.pilot = (used[3:0] == 4'(PilotOffset)) && !is_training(next_job.kind);
    next_job.pilot_sign = next_job.pilot && pilot_bits[pilot_index];
    next_job.first = (segment_q == SEG_OUTER) && (count_q == '0) && (mode_q != MODE_TRAIN)
                  && !run_due;
    // Subcarriers before the first pilot of data symbol 1 take no phase. The
    // last subcarriers of a run take the phase of the pilot they passed, as
    // the next one starts a new sum, and none when the run has no pilot.
    if ((next_job.kind == JOB_OUTER) && run_on_q && !next_job.pilot
        && (!first_symbol_q || (passed_q != '0))) begin
      next_job.run_index = run_tail(walk_q) ? passed_q : run_next;
    end
    next_job.final_bin = (segment_q == SEG_INNER) && segment_done;
    next_job.last = (segment_q == SEG_TAP_LAST);
    next_job.release_slot = (mode_q == MODE_TRAIN) ? (segment_q == SEG_TAP_LAST)
                                                   : next_job.final_bin;
    next_job.ctx_sel = context_q;
  end

  // ---------------------------------------------------------------------------
  // Position
  // ---------------------------------------------------------------------------
  logic     advance;
  logic     load;
  segment_e segment_next;

  assign load    = !job_valid_o || job_ready_i;
  assign advance = (segment_q == SEG_BARRIER) ? segment_done : (next_valid && load);

  // A training run closes where the walk leaves it, and the walk always
  // starts and ends inside a run, so both ends of the symbol read one
  // neighbour more.
  always_comb begin
    segment_next = segment_q;
    unique case (segment_q)
      SEG_TAP_FIRST: segment_next = SEG_OUTER;
      SEG_OUTER: begin
        if (segment_done) begin
          unique case (mode_q)
            MODE_TRAIN: segment_next = SEG_TAP_LAST;
            MODE_DATA:  segment_next = SEG_ANCHOR;
            default:    segment_next = SEG_INNER;
          endcase
        end else if ((mode_q == MODE_TRAIN) && run_edge) begin
          segment_next = SEG_RUN_END;
        end
      end
      SEG_RUN_END:   segment_next = SEG_OUTER;
      SEG_TAP_LAST:  segment_next = SEG_FINAL_END;
      SEG_ANCHOR:    if (segment_done) segment_next = SEG_PILOT;
      SEG_PILOT:     if (segment_done) segment_next = SEG_BARRIER;
      SEG_BARRIER:   segment_next = SEG_INNER;
      SEG_FINAL_END: segment_next = SEG_IDLE;
      SEG_INNER:     if (segment_done) segment_next = SEG_IDLE;
      default:       segment_next = SEG_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q      <= SEG_IDLE;
      count_q        <= '0;
      walk_q         <= '0;
      mode_q         <= MODE_TRAIN;
      eps_q          <= '0;
      context_q      <= 1'b0;
      run_on_q       <= 1'b0;
      first_symbol_q <= 1'b0;
      run_count_q    <= '0;
      passed_q       <= '0;
      probe_q        <= '0;
    end else if (start_i) begin
      run_on_q       <= run_on_i && (mode_i == MODE_DATA);
      first_symbol_q <= first_symbol_i;
      run_count_q    <= '0;
      passed_q       <= '0;
      probe_q        <= next_outer_pilot(start_sc_i - FreqWidth'(1));
      segment_q      <= (mode_i == MODE_TRAIN) ? SEG_TAP_FIRST : SEG_OUTER;
      count_q        <= '0;
      walk_q         <= (mode_i == MODE_TRAIN) ? start_sc_i - FreqWidth'(1) : start_sc_i;
      mode_q         <= mode_i;
      eps_q          <= bin_offset_i;
      context_q      <= context_i;
    end else if (advance) begin
      segment_q <= segment_next;
      if (run_due) begin
        run_count_q <= run_count_q + 1'b1;
        probe_q     <= next_outer_pilot(probe_q);
      end else if (segment_q == SEG_OUTER) begin
        count_q <= segment_done ? '0 : count_q + 1'b1;
        walk_q  <= walk_next;
        if (next_job.pilot) begin
          passed_q <= passed_q + 1'b1;
        end
      end else if (segment_q == SEG_TAP_FIRST) begin
        walk_q <= walk_next;
      end else if (segment_q inside {SEG_ANCHOR, SEG_PILOT, SEG_INNER}) begin
        count_q <= segment_done ? '0 : count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_o <= 1'b0;
    end else if (load) begin
      job_valid_o <= next_valid && (segment_q != SEG_IDLE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && next_valid) begin
      job_o <= next_job;
    end
  end

  assign busy_o = (segment_q != SEG_IDLE) || job_valid_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  job_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  // The start subcarrier lies one above an outer pilot, never on a run edge
  start_inside_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (start_sc_i > FreqWidth'(TrainLow) && start_sc_i <= UpperEdge)
             || (start_sc_i > -UpperEdge && start_sc_i <= LowerEdge));

  // Every outer pilot of a data symbol is read once for its running phase
  run_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_on_q && advance && (segment_q == SEG_OUTER) && segment_done |->
      run_count_q == RunLast && passed_q == RunLast - 1'b1);

  // A data subcarrier takes the phase of a pilot whose read has been issued
  phase_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance && (next_job.kind == JOB_OUTER) |-> next_job.run_index <= run_count_q);

  // and of the pilot it passed last or the next one, never one further on
  phase_near_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance && (next_job.kind == JOB_OUTER) && (next_job.run_index != '0) |->
      (next_job.run_index == passed_q) || (next_job.run_index == passed_q + 1'b1));

  walk_outer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    segment_q == SEG_OUTER |-> (walk_q >= FreqWidth'(TrainLow) && walk_q <= UpperEdge)
                            || (walk_q >= -UpperEdge && walk_q <= LowerEdge));
`endif

endmodule
