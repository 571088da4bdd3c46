// =============================================================================
// pcn_chest_order.sv : subcarrier sequence of one symbol
// =============================================================================

module pcn_chest_order
  import pcn_pkg::*;
  import pcn_chest_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  gen_mode_e                mode_i,
    input  logic                     order_i,
    input  logic      [BinWidth-1:0] bin_offset_i,
    input  logic                     context_i,
    input  logic                     drained_i,
    output logic                     job_valid_o,
    output job_t                     job_o,
    input  logic                     job_ready_i,
    output logic                     busy_o
);

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SEG_IDLE    = 3'd0,
    SEG_FIRST   = 3'd1,
    SEG_SECOND  = 3'd2,
    SEG_ANCHOR  = 3'd3,
    SEG_PILOT   = 3'd4,
    SEG_BARRIER = 3'd5,
    SEG_INNER   = 3'd6
  } segment_e;

  localparam int CountWidth = 9;
  localparam logic [CountWidth-1:0] HalfLast = CountWidth'(NumTrainHalf - 1);
  localparam logic [CountWidth-1:0] RunLast = CountWidth'(NumTrainHalf);
  localparam logic [CountWidth-1:0] AnchorLast = CountWidth'(NumAnchors - 1);
  localparam logic [CountWidth-1:0] PilotLast = CountWidth'(NumInnerPilots - 1);
  localparam logic [CountWidth-1:0] InnerLast = CountWidth'(NumInner - 1);
  localparam logic [CountWidth-1:0] InnerNegative = CountWidth'(NumInner / 2);
  localparam logic [PointWidth-1:0] FirstPilotPoint = PointWidth'(2);

  segment_e                     segment_q;
  logic        [CountWidth-1:0] count_q;
  gen_mode_e                    mode_q;
  logic                         order_q;
  logic        [  BinWidth-1:0] eps_q;
  logic                         context_q;

  // ---------------------------------------------------------------------------
  // Job at the current position
  // ---------------------------------------------------------------------------
  job_t                         next_job;
  logic                         next_valid;
  logic                         segment_done;
  logic signed [ FreqWidth-1:0] freq;
  logic signed [ FreqWidth-1:0] pilot_step;
  logic                         negative_first;
  logic        [  BinWidth-1:0] used;
  logic        [           5:0] pilot_index;
  logic        [          63:0] pilot_bits;

  assign pilot_bits = 64'(pcn_chest_tables::PilotBits);

  assign negative_first = (segment_q == SEG_FIRST) ? order_q : !order_q;

  always_comb begin
    freq          = '0;
    pilot_step    = '0;
    segment_done  = 1'b0;
    next_valid    = 1'b0;
    next_job      = '0;
    next_job.kind = JOB_ZERO;

    unique case (segment_q)
      SEG_FIRST, SEG_SECOND: begin
        next_valid = 1'b1;
        if (negative_first) begin
          freq = FreqWidth'(count_q) - FreqWidth'(UsedHalf);
        end else begin
          freq = FreqWidth'(count_q) + FreqWidth'(TrainLow);
        end
        if (mode_q == MODE_TRAIN) begin
          next_job.kind = (count_q == RunLast) ? JOB_RUN_END : JOB_TRAIN;
          segment_done  = (count_q == RunLast);
        end else begin
          next_job.kind = (mode_q == MODE_DATA) ? JOB_OUTER : JOB_ZERO;
          segment_done  = (count_q == HalfLast);
        end
      end
      SEG_ANCHOR: begin
        next_valid    = 1'b1;
        next_job.kind = JOB_ANCHOR;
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
    next_job.first = (segment_q == SEG_FIRST) && (count_q == '0) && (mode_q != MODE_TRAIN);
    next_job.final_bin = (segment_q == SEG_INNER) && segment_done;
    next_job.last       = (segment_q inside {SEG_SECOND, SEG_INNER}) && segment_done
                        && ((mode_q == MODE_TRAIN) == (segment_q == SEG_SECOND));
    next_job.release_slot = (mode_q == MODE_TRAIN) ? (segment_q == SEG_SECOND) && (count_q == HalfLast)
                                                   : next_job.final_bin;
    next_job.ctx_sel = context_q;
  end

  // ---------------------------------------------------------------------------
  // Position
  // ---------------------------------------------------------------------------
  logic advance;
  logic load;

  assign load    = !job_valid_o || job_ready_i;
  assign advance = (segment_q == SEG_BARRIER) ? segment_done : (next_valid && load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q <= SEG_IDLE;
      count_q   <= '0;
      mode_q    <= MODE_TRAIN;
      order_q   <= 1'b0;
      eps_q     <= '0;
      context_q <= 1'b0;
    end else if (start_i) begin
      segment_q <= SEG_FIRST;
      count_q   <= '0;
      mode_q    <= mode_i;
      order_q   <= (mode_i == MODE_TRAIN) ? 1'b0 : order_i;
      eps_q     <= bin_offset_i;
      context_q <= context_i;
    end else if (advance) begin
      count_q <= segment_done ? '0 : count_q + 1'b1;
      if (segment_done) begin
        unique case (segment_q)
          SEG_FIRST: segment_q <= SEG_SECOND;
          SEG_SECOND:
          segment_q <= (mode_q == MODE_TRAIN) ? SEG_IDLE
                                  : (mode_q == MODE_DATA)  ? SEG_ANCHOR : SEG_INNER;
          SEG_ANCHOR: segment_q <= SEG_PILOT;
          SEG_PILOT: segment_q <= SEG_BARRIER;
          SEG_BARRIER: segment_q <= SEG_INNER;
          default: segment_q <= SEG_IDLE;
        endcase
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
`endif

endmodule
