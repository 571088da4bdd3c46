// =============================================================================
// pcn_chest_pkg.sv : channel estimator job and context types
// =============================================================================

package pcn_chest_pkg;

  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NumTrain = 2 * NumTrainHalf;
  localparam int AddrWidth = 10;
  localparam int PointWidth = 4;
  localparam int TargetWidth = 8;
  localparam int NumInner = 142;
  localparam int NumAnchors = 4;
  localparam int NumInnerPilots = 9;
  localparam int RankWidth = 10;
  localparam int NumOuterPilots = 46;
  localparam int RunIndexWidth = 6;

  // Outer pilots at the ends of the three runs of the walk
  localparam int LowerFirstPilot = -(UsedHalf - PilotOffset);
  localparam int LowerLastPilot = -(TrainLow + PilotOffset);
  localparam int UpperFirstPilot = TrainLow + PilotOffset + 1;
  localparam int UpperLastPilot = UsedHalf - PilotOffset + 1;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    JOB_TRAIN   = 4'd0,
    JOB_RUN_END = 4'd1,
    JOB_OUTER   = 4'd2,
    JOB_ANCHOR  = 4'd3,
    JOB_PILOT   = 4'd4,
    JOB_INNER   = 4'd5,
    JOB_ZERO    = 4'd6,
    JOB_TAP     = 4'd7,
    JOB_RUN     = 4'd8
  } job_kind_e;

  typedef struct packed {
    job_kind_e                   kind;
    logic signed [FreqWidth-1:0] freq;
    logic [BinWidth-1:0]         bin;
    logic [AddrWidth-1:0]        addr;
    logic [PointWidth-1:0]       point;
    logic [TargetWidth-1:0]      target;
    logic [RankWidth-1:0]        rank;
    logic                        pilot;
    logic                        pilot_sign;
    logic                        first;
    logic                        final_bin;
    logic                        release_slot;
    logic                        last;
    logic                        ctx_sel;
    logic [RunIndexWidth-1:0]    run_index;
    logic                        run_restart;
    logic [AngleWidth-1:0]       phase;
  } job_t;

  // ---------------------------------------------------------------------------
  // Stored estimate, one word per trained bin
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CsiWidth-1:0] csi;
    pcn_iq_vec_t         h;
  } est_word_t;

  // ---------------------------------------------------------------------------
  // Symbol context, two in flight
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pcn_sym_desc_t                desc;
    logic                         slot;
    logic [1:0]                   quarter;
    logic [AngleWidth-1:0]        pred_phase;
    logic signed [AngleWidth-1:0] pred_slope;
    logic                         weighted;
    logic [AngleWidth-1:0]        backoff_step;
    logic signed [FreqWidth-1:0]  start_sc;
  } sym_ctx_t;

  typedef enum logic [1:0] {
    MODE_TRAIN = 2'd0,
    MODE_DATA  = 2'd1,
    MODE_ZERO  = 2'd2
  } gen_mode_e;

  function automatic logic needs_spectrum(job_kind_e kind);
    return kind inside {JOB_TRAIN, JOB_TAP, JOB_OUTER, JOB_PILOT, JOB_INNER, JOB_RUN};
  endfunction

  function automatic logic makes_output(job_kind_e kind);
    return kind inside {JOB_OUTER, JOB_INNER, JOB_ZERO};
  endfunction

  function automatic logic is_training(job_kind_e kind);
    return kind inside {JOB_TRAIN, JOB_RUN_END, JOB_TAP};
  endfunction

  function automatic logic reads_estimate(job_kind_e kind);
    return kind inside {JOB_OUTER, JOB_ANCHOR, JOB_RUN};
  endfunction

  // Outer pilots in walk order, across the band edge and the inner region
  function automatic logic signed [FreqWidth-1:0] next_outer_pilot(
      logic signed [FreqWidth-1:0] freq);
    if (freq == FreqWidth'(UpperLastPilot)) begin
      return FreqWidth'(LowerFirstPilot);
    end else if (freq == FreqWidth'(LowerLastPilot)) begin
      return FreqWidth'(UpperFirstPilot);
    end
    return freq + FreqWidth'(PilotSpacing);
  endfunction

  // First outer pilot after the band wrap or the inner gap
  function automatic logic run_restart(logic signed [FreqWidth-1:0] freq);
    return (freq == FreqWidth'(LowerFirstPilot)) || (freq == FreqWidth'(UpperFirstPilot));
  endfunction

  // Outer subcarrier whose next pilot in the walk lies across a jump
  function automatic logic run_tail(logic signed [FreqWidth-1:0] freq);
    return (freq > FreqWidth'(UpperLastPilot))
        || ((freq > FreqWidth'(LowerLastPilot)) && (freq < FreqWidth'(0)));
  endfunction

  // Anchor slot of a trained point, in the order -96, -80, +81, +97
  function automatic logic [1:0] anchor_slot(logic signed [FreqWidth-1:0] freq);
    return {
      !freq[FreqWidth-1],
      freq[FreqWidth-1] ? (freq == -FreqWidth'(TrainLow + PilotOffset))
                                                  : (freq != FreqWidth'(TrainLow + PilotOffset + 1))
    };
  endfunction

  // Used index u, 0 at f = -440, skipping DC
  function automatic logic [BinWidth-1:0] used_index(logic signed [FreqWidth-1:0] freq);
    return freq[FreqWidth-1] ? BinWidth'(freq) + BinWidth'(UsedHalf)
                             : BinWidth'(freq) + BinWidth'(UsedHalf - 1);
  endfunction

  // Row of a trained bin in the estimate memory
  function automatic logic [AddrWidth-1:0] train_addr(logic signed [FreqWidth-1:0] freq);
    return freq[FreqWidth-1] ? AddrWidth'(freq) + AddrWidth'(UsedHalf + NumTrainHalf)
                             : AddrWidth'(freq) - AddrWidth'(TrainLow);
  endfunction

endpackage
