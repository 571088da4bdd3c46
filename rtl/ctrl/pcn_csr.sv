// =============================================================================
// pcn_csr.sv : APB4 register file and interrupt
// =============================================================================

module pcn_csr
  import pcn_pkg::*;
#(
  parameter type cfg_t    = pcn_cfg_t,
  parameter type job_t    = pcn_job_t,
  parameter type status_t = pcn_sync_status_t,
  parameter type events_t = pcn_events_t,
  parameter type live_t   = pcn_live_status_t,
  parameter type gain_t   = pcn_gain_status_t,
  localparam int AddrWidth = 12,
  localparam int DataWidth = 32,
  localparam int StrbWidth = DataWidth / 8
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic    [AddrWidth-1:0] paddr_i,
  input  logic    [DataWidth-1:0] pwdata_i,
  input  logic    [StrbWidth-1:0] pstrb_i,
  // verilator lint_off UNUSEDSIGNAL
  // APB protection is ignored by this slave
  input  logic    [          2:0] pprot_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                    pready_o,
  output logic    [DataWidth-1:0] prdata_o,
  output logic                    pslverr_o,
  output cfg_t                    cfg_o,
  output logic                    arm_o,
  output logic                    job_push_o,
  output job_t                    job_o,
  input  logic                    status_valid_i,
  input  status_t                 status_i,
  input  gain_t                   gain_status_i,
  input  events_t                 events_i,
  // verilator lint_off UNUSEDSIGNAL
  // The DC estimates of the live status have no register
  input  live_t                   live_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                    irq_o
);

  // ---------------------------------------------------------------------------
  // Register map, word offsets
  // ---------------------------------------------------------------------------
  localparam int WordWidth = AddrWidth - 2;

  typedef logic [WordWidth-1:0] word_t;

  localparam word_t WordId = word_t'('h000 >> 2);
  localparam word_t WordRxCtrl = word_t'('h004 >> 2);
  localparam word_t WordRxCfg = word_t'('h008 >> 2);
  localparam word_t WordJobStart = word_t'('h00C >> 2);
  localparam word_t WordRxJob = word_t'('h010 >> 2);
  localparam word_t WordQueueStatus = word_t'('h014 >> 2);
  localparam word_t WordIrqStatus = word_t'('h018 >> 2);
  localparam word_t WordIrqEnable = word_t'('h01C >> 2);
  localparam word_t WordErrStatus = word_t'('h020 >> 2);
  localparam word_t WordSampleCount = word_t'('h024 >> 2);
  localparam word_t WordGainStatus = word_t'('h028 >> 2);
  localparam word_t WordStepIndex = word_t'('h02C >> 2);
  localparam word_t WordJobDoneInfo = word_t'('h030 >> 2);
  localparam word_t WordSyncTiming = word_t'('h040 >> 2);
  localparam word_t WordSyncFreq = word_t'('h044 >> 2);
  localparam word_t WordSyncMetric = word_t'('h048 >> 2);
  localparam word_t WordSyncPower01 = word_t'('h04C >> 2);
  localparam word_t WordSyncPower23 = word_t'('h050 >> 2);
  localparam word_t WordSyncApplied = word_t'('h054 >> 2);
  localparam word_t WordSyncGain = word_t'('h05C >> 2);
  localparam word_t WordListenCfg = word_t'('h080 >> 2);
  localparam word_t WordFineCfg = word_t'('h084 >> 2);
  localparam word_t WordAgcCfg = word_t'('h088 >> 2);
  localparam word_t WordAgcLimits = word_t'('h08C >> 2);
  localparam word_t WordFaultCfg = word_t'('h090 >> 2);
  localparam word_t WordRxTune = word_t'('h094 >> 2);
  localparam word_t WordAcqTune = word_t'('h098 >> 2);
  localparam word_t WordTrackCfg = word_t'('h09C >> 2);
  localparam word_t WordIqCorr0 = word_t'('h0A0 >> 2);
  localparam word_t WordCounter0 = word_t'('h0C0 >> 2);

  localparam logic [DataWidth-1:0] IdValue = 32'h5043_4E01;

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  localparam int RwCount = 13 + NumAnt;

  localparam int RwRxCtrl = 0;
  localparam int RwRxCfg = 1;
  localparam int RwJobStart = 2;
  localparam int RwRxJob = 3;
  localparam int RwIrqEnable = 4;
  localparam int RwListenCfg = 5;
  localparam int RwFineCfg = 6;
  localparam int RwAgcCfg = 7;
  localparam int RwAgcLimits = 8;
  localparam int RwFaultCfg = 9;
  localparam int RwRxTune = 10;
  localparam int RwAcqTune = 11;
  localparam int RwIqCorr0 = 12;
  localparam int RwTrackCfg = 12 + NumAnt;

  typedef logic [RwCount-1:0][WordWidth-1:0] rw_words_t;
  typedef logic [RwCount-1:0][DataWidth-1:0] rw_values_t;

  localparam rw_words_t RwWord = {
    WordTrackCfg,
    word_t'(WordIqCorr0 + word_t'(3)),
    word_t'(WordIqCorr0 + word_t'(2)),
    word_t'(WordIqCorr0 + word_t'(1)),
    WordIqCorr0,
    WordAcqTune,
    WordRxTune,
    WordFaultCfg,
    WordAgcLimits,
    WordAgcCfg,
    WordFineCfg,
    WordListenCfg,
    WordIrqEnable,
    WordRxJob,
    WordJobStart,
    WordRxCfg,
    WordRxCtrl
  };

  localparam rw_values_t RwMask = {
    32'h00F3_FF1F,  // TRACK_CFG
    32'hFFFF_FFFF,  // IQ_CORR3
    32'hFFFF_FFFF,  // IQ_CORR2
    32'hFFFF_FFFF,  // IQ_CORR1
    32'hFFFF_FFFF,  // IQ_CORR0
    32'h0000_0F0F,  // ACQ_TUNE
    32'h00FF_FFFF,  // RX_TUNE
    32'h0000_FFFF,  // FAULT_CFG
    32'h0FFF_7F7F,  // AGC_LIMITS
    32'hFFFF_7F03,  // AGC_CFG
    32'h3FFF_FFFF,  // FINE_CFG
    32'h00FF_FFFF,  // LISTEN_CFG
    32'h0000_001F,  // IRQ_ENABLE
    32'h0FFF_FFFF,  // RX_JOB
    32'hFFFF_FFFF,  // JOB_START
    32'h03FF_7F7F,  // RX_CFG
    32'h0000_0001  // RX_CTRL
  };

  localparam rw_values_t RwReset = {
    32'h0002_5010,  // TRACK_CFG
    32'h0000_4000,  // IQ_CORR3
    32'h0000_4000,  // IQ_CORR2
    32'h0000_4000,  // IQ_CORR1
    32'h0000_4000,  // IQ_CORR0
    32'h0000_0408,  // ACQ_TUNE
    32'h0040_2108,  // RX_TUNE
    32'h0000_2030,  // FAULT_CFG
    32'h0410_7F00,  // AGC_LIMITS
    32'h2890_4001,  // AGC_CFG
    32'h0104_4000,  // FINE_CFG
    32'h0020_8000,  // LISTEN_CFG
    32'h0000_0000,  // IRQ_ENABLE
    32'h0000_0000,  // RX_JOB
    32'h0000_0000,  // JOB_START
    32'h0010_400F,  // RX_CFG
    32'h0000_0000  // RX_CTRL
  };

  // ---------------------------------------------------------------------------
  // Status bits and counters
  // ---------------------------------------------------------------------------
  localparam int IrqBits = 5;
  localparam int ErrBits = 6;

  localparam int IrqSyncDone = 0;
  localparam int IrqJobDone = 1;
  localparam int IrqTimeout = 2;
  localparam int IrqAntFault = 3;
  localparam int IrqError = 4;

  localparam int ErrQueueFull = 0;
  localparam int ErrBadJob = 1;
  localparam int ErrOverrun = 2;
  localparam int ErrOverwritten = 3;
  localparam int ErrAllExcluded = 4;
  localparam int ErrFftSat = 5;

  localparam int Counters = 6;
  localparam int CntFalseAlarm = 0;
  localparam int CntJobDone = 1;
  localparam int CntTimeout = 2;
  localparam int CntLostSymbol = 3;
  localparam int CntFftSat = 4;
  localparam int CntExcluded = 5;

  // Largest combining weight of the cyclic-prefix estimate, sixteenths
  localparam logic [4:0] CpWeightMax = 5'd16;


  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  logic                  apb_ready;
  logic                  access;
  logic                  write;
  logic                  read;
  word_t                 word;
  logic  [DataWidth-1:0] byte_mask;
  logic                  mapped;
  logic                  read_only;
  logic  [DataWidth-1:0] read_value;
  logic  [          4:0] cp_weight_next;
  logic                  refused;

  // The released reset is itself the output of a synchronizer flop, so it
  // marks the first cycle after release without a further register.
  assign apb_ready = rst_ni;

  assign word   = paddr_i[AddrWidth-1:2];
  assign access = psel_i && penable_i && apb_ready;
  assign write  = access && pwrite_i && mapped && !read_only && !refused;
  assign read   = access && !pwrite_i && mapped;

  always_comb begin
    for (int i = 0; i < StrbWidth; i++) begin
      byte_mask[i*8+:8] = {8{pstrb_i[i]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Read-write storage
  // ---------------------------------------------------------------------------
  rw_values_t               rw_q;
  logic       [RwCount-1:0] rw_hit;

  // Settings outside the specified range are refused whole
  assign cp_weight_next = pstrb_i[0] ? pwdata_i[4:0] : rw_q[RwTrackCfg][4:0];
  assign refused        = (word == WordTrackCfg) && (cp_weight_next > CpWeightMax);

  for (genvar i = 0; i < RwCount; i++) begin : g_rw
    assign rw_hit[i] = word == RwWord[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rw_q[i] <= RwReset[i];
      end else if (write && rw_hit[i]) begin
        rw_q[i] <= ((rw_q[i] & ~byte_mask) | (pwdata_i & byte_mask)) & RwMask[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control pulses
  // ---------------------------------------------------------------------------
  localparam int CntClearBit = 1;

  logic                count_clear;
  logic                job_push_q;

  assign count_clear = write && word == WordRxCtrl && pstrb_i[0] && pwdata_i[CntClearBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_push_q <= 1'b0;
    end else begin
      job_push_q <= write && word == WordRxJob;
    end
  end

  always_comb begin
    job_o              = '0;
    job_o.tag          = '0;
    job_o.window_start = rw_q[RwJobStart];
    job_o.window_len   = rw_q[RwRxJob][15:0];
    job_o.mcs          = pcn_mcs_e'(rw_q[RwRxJob][17:16]);
    job_o.nsym         = rw_q[RwRxJob][27:18];
  end

  assign job_push_o = job_push_q;
  assign arm_o      = rw_q[RwRxCtrl][0];

  // ---------------------------------------------------------------------------
  // Sync status and snapshot
  // ---------------------------------------------------------------------------
  status_t status_q;
  // verilator lint_off UNUSEDSIGNAL
  // The timing index is read from the published status, not the snapshot
  status_t snapshot_q;
  // verilator lint_on UNUSEDSIGNAL
  gain_t   gain_status_q;
  gain_t   gain_snapshot_q;
  logic    pending_q;
  logic    consume;
  logic    overwritten;

  assign consume     = read && word == WordSyncTiming;
  assign overwritten = status_valid_i && pending_q && !consume;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q        <= '0;
      snapshot_q      <= '0;
      gain_status_q   <= '0;
      gain_snapshot_q <= '0;
      pending_q       <= 1'b0;
    end else begin
      if (consume) begin
        snapshot_q      <= status_q;
        gain_snapshot_q <= gain_status_q;
      end
      if (status_valid_i) begin
        status_q      <= status_i;
        gain_status_q <= gain_status_i;
      end
      pending_q <= status_valid_i || (pending_q && !consume);
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt and error status
  // ---------------------------------------------------------------------------
  logic [IrqBits-1:0] irq_status_q;
  logic [ErrBits-1:0] err_status_q;
  logic [IrqBits-1:0] irq_set;
  logic [ErrBits-1:0] err_set;
  logic [IrqBits-1:0] irq_clear;
  logic [ErrBits-1:0] err_clear;

  always_comb begin
    err_set                 = '0;
    err_set[ErrQueueFull]   = events_i.queue_full;
    err_set[ErrBadJob]      = events_i.bad_job;
    err_set[ErrOverrun]     = events_i.overrun;
    err_set[ErrOverwritten] = overwritten;
    err_set[ErrAllExcluded] = events_i.all_excluded;
    err_set[ErrFftSat]      = events_i.fft_sat;

    irq_set                 = '0;
    irq_set[IrqSyncDone]    = events_i.sync_done;
    irq_set[IrqJobDone]     = events_i.job_done;
    irq_set[IrqTimeout]     = events_i.job_timeout;
    irq_set[IrqAntFault]    = events_i.listen_ant_fault;
    irq_set[IrqError]       = |err_set;
  end

  assign irq_clear = (write && word == WordIrqStatus) ? IrqBits'(pwdata_i & byte_mask) : '0;
  assign err_clear = (write && word == WordErrStatus) ? ErrBits'(pwdata_i & byte_mask) : '0;

  // An event wins over a write-one-to-clear of the same bit in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      err_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      err_status_q <= (err_status_q & ~err_clear) | err_set;
    end
  end

  assign irq_o = |(irq_status_q & rw_q[RwIrqEnable][IrqBits-1:0]);

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  logic [Counters-1:0]                count_inc;
  logic [Counters-1:0][DataWidth-1:0] count_q;

  always_comb begin
    count_inc                = '0;
    count_inc[CntFalseAlarm] = events_i.false_alarm;
    count_inc[CntJobDone]    = events_i.job_done;
    count_inc[CntTimeout]    = events_i.job_timeout;
    count_inc[CntLostSymbol] = events_i.lost_symbol;
    count_inc[CntFftSat]     = events_i.fft_sat;
    count_inc[CntExcluded]   = events_i.burst_excluded;
  end

  logic [Counters-1:0] counter_hit;

  for (genvar i = 0; i < Counters; i++) begin : g_counter
    assign counter_hit[i] = word == word_t'(WordCounter0 + word_t'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_clear) begin
        count_q[i] <= '0;
      end else if (count_inc[i] && count_q[i] != '1) begin
        count_q[i] <= count_q[i] + DataWidth'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg_o                  = '0;

    cfg_o.ant_mask         = rw_q[RwRxCfg][3:0];
    cfg_o.listen_ant       = rw_q[RwRxCfg][5:4];
    cfg_o.failover_en      = rw_q[RwRxCfg][6];
    cfg_o.search_win       = rw_q[RwRxCfg][14:8];
    cfg_o.ifo_range        = rw_q[RwRxCfg][25:16];

    cfg_o.listen_thresh    = rw_q[RwListenCfg][15:0];
    cfg_o.holdoff          = rw_q[RwListenCfg][23:16];

    cfg_o.fine_thresh      = rw_q[RwFineCfg][15:0];
    cfg_o.dead_shift       = rw_q[RwFineCfg][19:16];
    cfg_o.sat_clip_limit   = rw_q[RwFineCfg][29:20];
    cfg_o.fine_contrast    = rw_q[RwAcqTune][3:0];

    cfg_o.ifo_charge       = rw_q[RwAcqTune][11:8];

    cfg_o.agc_en           = rw_q[RwAgcCfg][0];
    cfg_o.dc_scaled        = rw_q[RwAgcCfg][1];
    cfg_o.agc_init_gain    = rw_q[RwAgcCfg][14:8];
    cfg_o.agc_target       = rw_q[RwAgcCfg][23:16];
    cfg_o.agc_max_step     = rw_q[RwAgcCfg][27:24];
    cfg_o.agc_deadband     = rw_q[RwAgcCfg][31:28];

    cfg_o.agc_min_gain     = rw_q[RwAgcLimits][6:0];
    cfg_o.agc_max_gain     = rw_q[RwAgcLimits][14:8];
    cfg_o.agc_settle       = rw_q[RwAgcLimits][23:16];
    cfg_o.agc_latency      = rw_q[RwAgcLimits][27:24];

    cfg_o.fault_floor      = rw_q[RwFaultCfg][7:0];
    cfg_o.fault_clip_limit = rw_q[RwFaultCfg][15:8];

    for (int a = 0; a < NumAnt; a++) begin
      cfg_o.iq_corr[a].gain  = rw_q[RwIqCorr0+a][15:0];
      cfg_o.iq_corr[a].phase = rw_q[RwIqCorr0+a][31:16];
    end

    cfg_o.backoff       = rw_q[RwRxTune][7:0];
    cfg_o.loop_kp_shift = rw_q[RwRxTune][11:8];
    cfg_o.loop_ki_shift = rw_q[RwRxTune][15:12];
    cfg_o.llr_scale     = rw_q[RwRxTune][23:16];

    cfg_o.cp_weight   = rw_q[RwTrackCfg][4:0];
    cfg_o.cp_limit    = rw_q[RwTrackCfg][15:8];
    cfg_o.run_leak    = rw_q[RwTrackCfg][17:16];
    cfg_o.pred_weight = rw_q[RwTrackCfg][23:20];
  end

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b1;
    read_value = '0;

    if (|rw_hit) begin
      read_only = 1'b0;
      for (int i = 0; i < RwCount; i++) begin
        if (rw_hit[i]) begin
          read_value = rw_q[i];
        end
      end
    end else if (|counter_hit) begin
      for (int i = 0; i < Counters; i++) begin
        if (counter_hit[i]) begin
          read_value = count_q[i];
        end
      end
    end else begin
      case (word)
        WordId:          read_value = IdValue;
        WordQueueStatus: begin
          read_value[3:0]   = live_i.queue_count;
          read_value[6:4]   = live_i.next_tag;
          read_value[10:8]  = live_i.acq_state;
          read_value[13:12] = live_i.rx_state;
          read_value[18:16] = live_i.acq_tag;
          read_value[22:20] = live_i.rx_tag;
          read_value[25:24] = live_i.listen_ant;
          read_value[28]    = pending_q;
        end
        WordIrqStatus: begin
          read_value[IrqBits-1:0] = irq_status_q;
          read_only               = 1'b0;
        end
        WordErrStatus: begin
          read_value[ErrBits-1:0] = err_status_q;
          read_only               = 1'b0;
        end
        WordSampleCount: read_value = live_i.sample_count;
        WordGainStatus: begin
          read_value[6:0]  = live_i.gain;
          read_value[13:8] = live_i.step_db;
        end
        WordStepIndex:   read_value = live_i.step_index;
        WordJobDoneInfo: begin
          read_value[2:0] = live_i.done_tag;
          read_value[3]   = live_i.done_lost;
        end
        WordSyncTiming:  read_value = status_q.timing_index;
        WordSyncFreq: begin
          read_value[15:0]  = snapshot_q.eps_frac;
          read_value[26:16] = snapshot_q.eps_int;
          read_value[27]    = snapshot_q.eps_int_valid;
          read_value[31:29] = snapshot_q.tag;
        end
        WordSyncMetric: begin
          read_value[15:0]  = snapshot_q.metric_peak;
          read_value[19:16] = snapshot_q.burst_mask;
          read_value[29:20] = 10'(snapshot_q.start_sc);
        end
        WordSyncPower01: read_value = {snapshot_q.power[1], snapshot_q.power[0]};
        WordSyncPower23: read_value = {snapshot_q.power[3], snapshot_q.power[2]};
        WordSyncApplied: begin
          read_value[FracWidth-1:0] = snapshot_q.eps_applied;
          read_value[24]            = snapshot_q.cp_used;
          read_value[31:29]         = snapshot_q.tag;
        end
        WordSyncGain: begin
          read_value[LogCountWidth-1:0] = gain_snapshot_q.steps;
          read_value[8]                 = gain_snapshot_q.log_full;
          read_value[31:29]             = snapshot_q.tag;
        end
        default:         mapped = 1'b0;
      endcase
    end
  end

  assign pready_o  = apb_ready;
  assign pslverr_o = access && (!mapped || (pwrite_i && (read_only || refused)));
  assign prdata_o  = read ? read_value : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_penable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ))
  else $error("APB access phase does not follow its setup phase");

  a_push_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push_o |=> !job_push_o)
  else $error("job push longer than one cycle");

  a_irq_function :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == |(irq_status_q & rw_q[RwIrqEnable][IrqBits-1:0]))
  else $error("interrupt differs from enabled status");

  a_no_response_in_reset :
  assert property (@(posedge clk_i) !apb_ready |-> !pslverr_o && prdata_o == '0)
  else $error("response while in reset");
`endif

endmodule
