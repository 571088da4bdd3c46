// =============================================================================
// pcn_pkg.sv : shared numerology, configuration and transfer types
// =============================================================================

package pcn_pkg;

  // ---------------------------------------------------------------------------
  // Numerology
  // ---------------------------------------------------------------------------
  localparam int NumAnt         = 4;
  localparam int FftSize        = 1024;
  localparam int CpLen          = 256;
  localparam int SymSamples     = 1280;
  localparam int CyclesPerSample = 4;
  localparam int SymCycles      = 5120;
  localparam int UsedHalf       = 440;
  localparam int NumUsed        = 880;
  localparam int TrainLow       = 72;
  localparam int TrainHigh      = 440;
  localparam int NumTrainHalf   = 369;
  localparam int NumPilots      = 55;
  localparam int PilotSpacing   = 16;
  localparam int PilotOffset    = 8;
  localparam int OuterPilotUpper = 81;
  localparam int OuterPilotLower = -432;
  localparam int OuterPilotSpan  = 352;
  localparam int NumData        = 825;
  localparam int CaptureDepth   = 4096;
  localparam int PrerollSamples = 1344;
  localparam int SearchCandidates = 64;
  localparam int NumLanes       = 32;
  localparam int P1Terms        = 383;
  localparam int P2Terms        = 127;

  // ---------------------------------------------------------------------------
  // Word widths
  // ---------------------------------------------------------------------------
  localparam int RawWidth    = 12;
  localparam int SampleWidth = 16;
  localparam int TimeWidth   = 32;
  localparam int PhaseWidth  = 32;
  localparam int AngleWidth  = 16;
  localparam int GainWidth   = 7;
  localparam int TagWidth    = 3;
  localparam int SerialWidth = 4;
  localparam int NsymWidth   = 10;
  localparam int WinLenWidth = 16;
  localparam int EpsIntWidth = 11;
  localparam int BinWidth    = 10;
  localparam int ExpWidth    = 4;
  localparam int LlrWidth    = 6;
  localparam int PowerWidth  = 16;
  localparam int ClipWidth   = 10;
  localparam int CsiWidth    = 32;
  localparam int FreqWidth   = 11;
  localparam int TuserWidth  = 16;
  localparam int GammaWidth  = 17;
  localparam int FracWidth   = AngleWidth + 2;

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [RawWidth-1:0] re;
    logic signed [RawWidth-1:0] im;
  } pcn_raw_t;

  typedef struct packed {
    logic signed [SampleWidth-1:0] re;
    logic signed [SampleWidth-1:0] im;
  } pcn_iq_t;

  typedef pcn_raw_t [NumAnt-1:0] pcn_raw_vec_t;
  typedef pcn_iq_t  [NumAnt-1:0] pcn_iq_vec_t;

  typedef enum logic [1:0] {
    MCS_QPSK   = 2'd0,
    MCS_QAM16  = 2'd1,
    MCS_QAM64  = 2'd2,
    MCS_QAM256 = 2'd3
  } pcn_mcs_e;

  typedef enum logic [1:0] {
    SYM_TRAINING = 2'd0,
    SYM_DATA     = 2'd1,
    SYM_FLUSH    = 2'd2
  } pcn_sym_kind_e;

  // ---------------------------------------------------------------------------
  // Configuration, shadowed per job at PREROLL
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [15:0] gain;
    logic signed [15:0] phase;
  } pcn_iq_corr_t;

  typedef struct packed {
    // receiver
    logic [NumAnt-1:0]  ant_mask;
    logic [1:0]         listen_ant;
    logic               failover_en;
    logic [6:0]         search_win;
    logic [9:0]         ifo_range;

    // listen detector
    logic [15:0]        listen_thresh;
    logic [7:0]         holdoff;

    // fine engine and antenna exclusion
    logic [15:0]        fine_thresh;
    logic [3:0]         dead_shift;
    logic [ClipWidth-1:0] sat_clip_limit;
    logic [3:0]         fine_contrast;

    // integer-offset search
    logic [3:0]         ifo_charge;

    // AGC
    logic               agc_en;
    logic               dc_scaled;
    logic [GainWidth-1:0] agc_init_gain;
    logic [GainWidth-1:0] agc_min_gain;
    logic [GainWidth-1:0] agc_max_gain;
    logic [7:0]         agc_target;
    logic [3:0]         agc_max_step;
    logic [3:0]         agc_deadband;
    logic [7:0]         agc_settle;
    logic [3:0]         agc_latency;

    // listen-antenna fault check
    logic [7:0]         fault_floor;
    logic [7:0]         fault_clip_limit;

    // conditioning
    pcn_iq_corr_t [NumAnt-1:0] iq_corr;

    // receive side
    logic [7:0]         backoff;
    logic [3:0]         loop_kp_shift;
    logic [3:0]         loop_ki_shift;
    logic [7:0]         llr_scale;

    // frequency refinement and running phase
    logic [4:0]         cp_weight;
    logic [7:0]         cp_limit;
    logic [1:0]         run_leak;
    logic [3:0]         pred_weight;
  } pcn_cfg_t;

  // ---------------------------------------------------------------------------
  // Jobs and acquisition results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic [TimeWidth-1:0]   window_start;
    logic [WinLenWidth-1:0] window_len;
    pcn_mcs_e               mcs;
    logic [NsymWidth-1:0]   nsym;
  } pcn_job_t;

  typedef struct packed {
    logic [TimeWidth-1:0]          peak_index;
    logic [15:0]                   peak_metric;
    logic signed [GammaWidth-1:0]  gamma_re;
    logic signed [GammaWidth-1:0]  gamma_im;
    logic                          cp_clip;
  } pcn_detect_t;

  typedef struct packed {
    logic [TimeWidth-1:0] centre;
    logic [6:0]           search_win;
    logic [NumAnt-1:0]    ant_mask;
    logic [15:0]          fine_thresh;
    logic [3:0]           dead_shift;
    logic [ClipWidth-1:0] sat_clip_limit;
    logic [3:0]           contrast;
    logic                 step_valid;
    logic [TimeWidth-1:0] step_index;
    logic                 overdrive_valid;
    logic [TimeWidth-1:0] overdrive_index;
    logic signed [GammaWidth-1:0] gamma_re;
    logic signed [GammaWidth-1:0] gamma_im;
    logic                 cp_clip;
    logic [1:0]           listen_ant;
    logic [4:0]           cp_weight;
    logic [7:0]           cp_limit;
    logic [7:0]           backoff;
    logic [NumAnt-1:0]    job_ant_mask;
  } pcn_search_req_t;

  typedef struct packed {
    logic                              pass;
    logic [TimeWidth-1:0]              timing_index;
    logic signed [AngleWidth-1:0]      eps_frac;
    logic signed [FracWidth-1:0]       eps_applied;
    logic                              cp_used;
    logic [15:0]                       metric_peak;
    logic [NumAnt-1:0][PowerWidth-1:0] power;
    logic [NumAnt-1:0][ClipWidth-1:0]  clip_count;
    logic [NumAnt-1:0]                 dead_mask;
    logic [NumAnt-1:0]                 sat_mask;
    logic [ExpWidth-1:0]               fft_exp;
    logic                              lost;
    logic                              mask_cleared;
  } pcn_search_rsp_t;

  // ---------------------------------------------------------------------------
  // Gain log of a burst
  // ---------------------------------------------------------------------------
  localparam int GainLogDepth = 21;
  localparam int GainDbWidth  = 6;
  localparam int LogCountWidth = $clog2(GainLogDepth + 1);

  // Gain period ending at a logged step: the step's first sample at the new
  // gain, the steps from it to the burst's final gain and the period's DC
  typedef struct packed {
    logic                          valid;
    logic [TimeWidth-1:0]          index;
    logic signed [GainDbWidth-1:0] gain_db;
    pcn_iq_vec_t                   dc;
  } pcn_gain_period_t;

  typedef struct packed {
    logic [LogCountWidth-1:0] steps;
    logic                     log_full;
  } pcn_gain_status_t;

  // ---------------------------------------------------------------------------
  // Sample conditioning coefficients, latched per burst
  // ---------------------------------------------------------------------------
  // The newest step of the log and the period before it are step_* and
  // dc_pre, the older ones are in earlier[], newest first.
  typedef struct packed {
    pcn_iq_vec_t               dc;
    pcn_iq_vec_t               dc_pre;
    pcn_iq_corr_t [NumAnt-1:0] iq_corr;
    logic                      step_valid;
    logic [TimeWidth-1:0]      step_index;
    logic signed [5:0]         step_db;
    pcn_gain_period_t [GainLogDepth-2:0] earlier;
  } pcn_cond_t;

  // ---------------------------------------------------------------------------
  // Capture buffer ports
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TimeWidth-1:0] index;
  } pcn_cap_req_t;

  typedef struct packed {
    logic [TimeWidth-1:0] index;
    pcn_raw_vec_t         sample;
    logic                 lost;
  } pcn_cap_rsp_t;

  typedef struct packed {
    logic [TimeWidth-1:0] index;
    pcn_raw_vec_t [1:0]   sample;
    logic                 lost;
  } pcn_cap_pair_rsp_t;

  typedef struct packed {
    logic [TimeWidth-1:0] index;
    pcn_iq_vec_t          sample;
    logic [NumAnt-1:0]    clip;
    logic                 lost;
  } pcn_cond_rsp_t;

  typedef struct packed {
    logic [TimeWidth-1:0]          index;
    pcn_iq_vec_t [1:0]             sample;
    logic [1:0][NumAnt-1:0]        clip;
    logic                          lost;
  } pcn_cond_pair_rsp_t;

  // ---------------------------------------------------------------------------
  // Burst and symbol descriptors
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic [SerialWidth-1:0] serial;
    pcn_mcs_e             mcs;
    logic [NsymWidth-1:0] nsym;
    logic [NumAnt-1:0]    ant_mask;
    logic signed [FracWidth-1:0] eps_applied;
    logic [ExpWidth-1:0]  fft_exp;
    logic [7:0]           backoff;
    logic [9:0]           ifo_range;
    logic [3:0]           ifo_charge;
    logic [3:0]           loop_kp_shift;
    logic [3:0]           loop_ki_shift;
    logic [7:0]           llr_scale;
    logic [1:0]           run_leak;
    logic [3:0]           pred_weight;
  } pcn_rxctx_t;

  typedef struct packed {
    pcn_rxctx_t                   ctx;
    logic [TimeWidth-1:0]         timing_index;
    pcn_cond_t                    cond;
  } pcn_burst_t;

  typedef struct packed {
    pcn_rxctx_t           ctx;
    logic [NsymWidth-1:0] index;
    pcn_sym_kind_e        kind;
    logic                 last;
    logic                 lost;
  } pcn_sym_desc_t;

  // ---------------------------------------------------------------------------
  // Sample and bin streams
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pcn_iq_t              data;
    logic [1:0]           ant;
    logic [BinWidth-1:0]  offset;
    logic                 first;
    logic                 final_sample;
    pcn_sym_desc_t        desc;
  } pcn_tsample_t;

  typedef struct packed {
    pcn_iq_t              data;
    logic [1:0]           ant;
    logic [BinWidth-1:0]  bin;
    logic                 first;
    logic                 final_sample;
    logic                 sat;
    pcn_sym_desc_t        desc;
  } pcn_fbin_t;

  typedef struct packed {
    logic [TagWidth-1:0]            tag;
    logic [SerialWidth-1:0]         serial;
    logic signed [EpsIntWidth-1:0]  eps_int;
    logic                           valid;
    logic signed [27:0]             peak_metric;
  } pcn_ifo_rsp_t;

  typedef struct packed {
    logic                 slot;
    logic [BinWidth-1:0]  bin;
  } pcn_spec_req_t;

  typedef struct packed {
    pcn_iq_vec_t          y;
  } pcn_spec_rsp_t;

  typedef struct packed {
    logic                 slot;
    pcn_sym_desc_t        desc;
  } pcn_spec_sym_t;

  // ---------------------------------------------------------------------------
  // Back end
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pcn_iq_vec_t                    y;
    pcn_iq_vec_t                    h;
    logic [CsiWidth-1:0]            csi;
    logic [CsiWidth-1:0]            csi_ref;
    logic signed [FreqWidth-1:0]    freq;
    logic                           pilot;
    logic                           pilot_sign;
    logic                           first;
    logic                           final_bin;
    logic signed [FreqWidth-1:0]    start_sc;
    pcn_sym_desc_t                  desc;
  } pcn_eq_req_t;

  typedef struct packed {
    pcn_iq_t                        value;
    logic [7:0]                     weight;
    logic signed [FreqWidth-1:0]    freq;
    logic                           first;
    logic                           final_bin;
    logic signed [FreqWidth-1:0]    start_sc;
    pcn_sym_desc_t                  desc;
  } pcn_eq_rsp_t;

  typedef struct packed {
    pcn_iq_t                        value;
    logic signed [FreqWidth-1:0]    freq;
    logic                           pilot_sign;
    logic                           first;
    logic                           final_bin;
    pcn_sym_desc_t                  desc;
  } pcn_pilot_t;

  typedef struct packed {
    logic [SerialWidth-1:0]         serial;
    logic [NsymWidth-1:0]           apply_index;
    logic signed [PhaseWidth-1:0]   freq;
    logic signed [PhaseWidth-1:0]   phase;
  } pcn_nco_upd_t;

  typedef struct packed {
    logic [SerialWidth-1:0]         serial;
    logic [NsymWidth-1:0]           apply_index;
    logic signed [AngleWidth-1:0]   phase;
    logic signed [AngleWidth-1:0]   slope;
    logic                           weighted;
  } pcn_pred_upd_t;

  typedef struct packed {
    logic [7:0][LlrWidth-1:0]       llr;
    logic [7:0]                     keep;
    logic                           job_first;
    logic                           sym_first;
    logic                           job_last;
    logic signed [FreqWidth-1:0]    start_sc;
    logic                           lost;
    logic [TagWidth-1:0]            tag;
  } pcn_llr_beat_t;

  typedef struct packed {
    logic [TagWidth-1:0]            tag;
    logic                           lost;
  } pcn_job_done_t;

  // ---------------------------------------------------------------------------
  // Sequencer outputs
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACQ_IDLE     = 3'd0,
    ACQ_PREROLL  = 3'd1,
    ACQ_LISTEN   = 3'd2,
    ACQ_SEARCH   = 3'd3,
    ACQ_HANDOVER = 3'd4
  } pcn_acq_state_e;

  typedef enum logic [1:0] {
    RX_IDLE    = 2'd0,
    RX_RECEIVE = 2'd1,
    RX_FLUSH   = 2'd2
  } pcn_rx_state_e;

  typedef struct packed {
    logic [NumAnt-1:0] fe_lane;
    logic              capture;
    logic              listen;
    logic              fine;
    logic              receive;
    logic              backend;
  } pcn_clk_en_t;

  typedef struct packed {
    logic capture;
    logic listen;
    logic receive;
    logic backend;
  } pcn_ram_sleep_t;

  // ---------------------------------------------------------------------------
  // Status and events to the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]            tag;
    logic [TimeWidth-1:0]           timing_index;
    logic signed [AngleWidth-1:0]   eps_frac;
    logic signed [FracWidth-1:0]    eps_applied;
    logic                           cp_used;
    logic signed [EpsIntWidth-1:0]  eps_int;
    logic                           eps_int_valid;
    logic signed [FreqWidth-1:0]    start_sc;
    logic [15:0]                    metric_peak;
    logic [NumAnt-1:0]              burst_mask;
    logic [NumAnt-1:0][PowerWidth-1:0] power;
  } pcn_sync_status_t;

  typedef struct packed {
    logic sync_done;
    logic job_done;
    logic job_timeout;
    logic listen_ant_fault;
    logic queue_full;
    logic bad_job;
    logic overrun;
    logic all_excluded;
    logic fft_sat;
    logic false_alarm;
    logic lost_symbol;
    logic burst_excluded;
  } pcn_events_t;

  typedef struct packed {
    logic [3:0]            queue_count;
    pcn_acq_state_e        acq_state;
    pcn_rx_state_e         rx_state;
    logic [TagWidth-1:0]   acq_tag;
    logic [TagWidth-1:0]   rx_tag;
    logic [1:0]            listen_ant;
    logic [GainWidth-1:0]  gain;
    logic [TimeWidth-1:0]  sample_count;
    logic [TimeWidth-1:0]  step_index;
    logic signed [5:0]     step_db;
    pcn_iq_vec_t           dc;
    logic [TagWidth-1:0]   done_tag;
    logic                  done_lost;
    logic [TagWidth-1:0]   next_tag;
  } pcn_live_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned bits_per_subcarrier(pcn_mcs_e mcs);
    case (mcs)
      MCS_QPSK:  return 2;
      MCS_QAM16: return 4;
      MCS_QAM64: return 6;
      default:   return 8;
    endcase
  endfunction

  // First LLR subcarrier of every symbol: one above the outer pilot whose bin
  // (f + eps_int) mod 1024 leaves the FFT first. The outer pilots form two
  // runs of 23 on a 16-bin grid (f = 81..433 and -432..-80), so only the
  // first pilot of each run, or the first one past the wrap, can be lowest.
  function automatic logic signed [FreqWidth-1:0] start_subcarrier(
      logic signed [EpsIntWidth-1:0] eps_int);
    logic [BinWidth-1:0]          upper_bin;
    logic [BinWidth-1:0]          lower_bin;
    logic [BinWidth-4:0]          upper_skip;
    logic [BinWidth-4:0]          lower_skip;
    logic [BinWidth-1:0]          upper_first;
    logic [BinWidth-1:0]          lower_first;
    logic signed [FreqWidth-1:0]  upper_pilot;
    logic signed [FreqWidth-1:0]  lower_pilot;

    upper_bin   = BinWidth'(eps_int + EpsIntWidth'(OuterPilotUpper));
    lower_bin   = BinWidth'(eps_int + EpsIntWidth'(OuterPilotLower));
    upper_skip  = (upper_bin > BinWidth'(FftSize - 1 - OuterPilotSpan))
                ? (BinWidth-3)'((FftSize + PilotSpacing - 1 - int'(upper_bin)) >> $clog2(PilotSpacing)) : '0;
    lower_skip  = (lower_bin > BinWidth'(FftSize - 1 - OuterPilotSpan))
                ? (BinWidth-3)'((FftSize + PilotSpacing - 1 - int'(lower_bin)) >> $clog2(PilotSpacing)) : '0;
    upper_first = upper_bin + BinWidth'({upper_skip, 4'b0000});
    lower_first = lower_bin + BinWidth'({lower_skip, 4'b0000});
    upper_pilot = FreqWidth'(OuterPilotUpper) + FreqWidth'({upper_skip, 4'b0000});
    lower_pilot = FreqWidth'(OuterPilotLower) + FreqWidth'({lower_skip, 4'b0000});
    return ((upper_first < lower_first) ? upper_pilot : lower_pilot) + FreqWidth'(1);
  endfunction

  function automatic logic [BinWidth-1:0] bit_reverse(logic [BinWidth-1:0] value);
    logic [BinWidth-1:0] result;
    for (int i = 0; i < BinWidth; i++) begin
      result[i] = value[BinWidth-1-i];
    end
    return result;
  endfunction

endpackage
