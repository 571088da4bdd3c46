// =============================================================================
// tb_capture.sv : capture, conditioning, listen detector and AGC unit test
// =============================================================================

module tb_capture;
  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int WatchdogCycles = 500_000;
  localparam int MaxSamples = 32_000;
  localparam int MaxVectors = 4_096;
  localparam int VectorFields = 72;
  localparam int CondLatency = 5;
  localparam int SharedForms = 2;
  localparam int SharedPasses[SharedForms] = '{8, 2};
  localparam int CaptureLatency = 2;
  localparam int CaptureSamples = 10_000;
  localparam int GapStart = 5_000;
  localparam int GapEnd = 5_400;
  localparam int SleepStart = 5_100;
  localparam int SleepEnd = 5_300;
  localparam int OddGapStart = 7_001;
  localparam int OddGapEnd = 7_101;
  localparam int DetectBudget = 150;
  localparam int DetectDelay = 16;
  localparam int MaxBlocks = MaxSamples / 64;
  localparam int PeakTolerance = 2;
  localparam int BlockPeriod = 64 + 2 + 4 + 16;

  localparam logic [3:0][2:0] SearchPhase = {3'd7, 3'd6, 3'd3, 3'd2};

  typedef enum int {
    MODE_IDLE,
    MODE_CAPTURE,
    MODE_LISTEN,
    MODE_AGC
  } mode_e;

  // ---------------------------------------------------------------------------
  // Clock, reset, bookkeeping
  // ---------------------------------------------------------------------------
  logic  clk;
  logic  rst_n;
  int    cycle;
  int    passed;
  int    failed;
  string outdir;
  mode_e mode;
  int    invariant_failures[string];
  int    invariant_seen[string];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endfunction

  // Invariants count once each, however many cycles they are checked in
  function automatic void invariant(bit ok, string name, string detail);
    invariant_seen[name] = 1;
    if (!ok) begin
      if (!invariant_failures.exists(name)) invariant_failures[name] = 0;
      invariant_failures[name]++;
      if (invariant_failures[name] <= 5) $display("ERROR: cycle %0d: %s: %s", cycle, name, detail);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DUT signals
  // ---------------------------------------------------------------------------
  pcn_cfg_t                                           cfg;
  logic                                               preroll;
  logic               [   NumAnt-1:0]                 lane_en;
  logic                                               dc_track;
  logic                                               agc_run;
  logic                                               agc_freeze;
  // A freeze lands in the strobe cycle, where it meets a pending gain step
  logic                                               agc_freeze_next;
  logic                                               rf_valid;
  pcn_raw_vec_t                                       rf_sample;
  logic               [TimeWidth-1:0]                 sample_index;
  logic               [GainWidth-1:0]                 rf_gain;
  logic                                               listen_valid;
  pcn_iq_t                                            listen_sample;
  logic               [TimeWidth-1:0]                 listen_index;
  logic               [          1:0]                 listen_ant;
  pcn_iq_t                                            listen_dc;
  pcn_iq_vec_t                                        dc;
  logic               [   NumAnt-1:0][PowerWidth-1:0] power;
  logic                                               step_valid;
  logic               [TimeWidth-1:0]                 step_index;
  logic signed        [          5:0]                 step_db;
  logic                                               fault;
  logic                                               fault_event;

  logic                                               sleep;
  logic                                               write_en;
  logic               [          1:0]                 tb_listen_ant;
  logic               [          1:0]                 cap_listen_ant;
  logic               [TimeWidth-1:0]                 sample_count;
  logic               [TimeWidth-1:0]                 written_count;
  logic                                               old_valid;
  pcn_raw_t                                           old_sample;
  logic                                               old_missing;
  logic               [TimeWidth-1:0]                 old_index;
  logic               [          3:0]                 search_valid;
  pcn_cap_req_t       [          3:0]                 search_req;
  logic               [          3:0]                 search_ready;
  logic               [          3:0]                 search_rsp_valid;
  pcn_cap_pair_rsp_t  [          3:0]                 search_rsp;
  logic                                               reader_valid;
  pcn_cap_req_t                                       reader_req;
  logic                                               reader_ready;
  logic                                               reader_rsp_valid;
  pcn_cap_rsp_t                                       reader_rsp;

  logic                                               listen_clear;
  logic                                               listen_enable;
  // The listen test reports its own gain steps, the others take the AGC's
  logic                                               plan_step_valid;
  logic               [TimeWidth-1:0]                 plan_step_index;
  logic signed        [          5:0]                 plan_step_db;
  logic                                               listen_step_valid;
  logic               [TimeWidth-1:0]                 listen_step_index;
  logic signed        [          5:0]                 listen_step_db;
  logic                                               detect_valid;
  pcn_detect_t                                        detect;
  logic                                               pending;

  pcn_cond_t                                          single_cond;
  logic                                               single_in_valid;
  pcn_cap_rsp_t                                       single_in;
  logic                                               single_out_valid;
  pcn_cond_rsp_t                                      single_out;
  pcn_cond_t                                          pair_cond;
  logic                                               pair_in_valid;
  pcn_cap_pair_rsp_t                                  pair_in;
  logic                                               pair_out_valid;
  pcn_cond_pair_rsp_t                                 pair_out;
  pcn_cond_t          [SharedForms-1:0]               shared_cond;
  logic               [SharedForms-1:0]               shared_in_valid;
  pcn_cap_pair_rsp_t  [SharedForms-1:0]               shared_in;
  logic               [SharedForms-1:0]               shared_out_valid;
  pcn_cond_pair_rsp_t [SharedForms-1:0]               shared_out;

  assign cap_listen_ant = (mode == MODE_LISTEN) ? listen_ant : tb_listen_ant;
  assign listen_step_valid = (mode == MODE_LISTEN) ? plan_step_valid : step_valid;
  assign listen_step_index = (mode == MODE_LISTEN) ? plan_step_index : step_index;
  assign listen_step_db = (mode == MODE_LISTEN) ? plan_step_db : step_db;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  pcn_frontend u_frontend (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_mode_i    (1'b0),
      .cfg_i          (cfg),
      .preroll_i      (preroll),
      .lane_en_i      (lane_en),
      .dc_track_i     (dc_track),
      .dc_restart_i   (1'b0),
      .agc_run_i      (agc_run),
      .agc_freeze_i   (agc_freeze),
      .rf_valid_i     (rf_valid),
      .rf_sample_i    (rf_sample),
      .sample_index_i (sample_index),
      .rf_gain_o      (rf_gain),
      .listen_valid_o (listen_valid),
      .listen_sample_o(listen_sample),
      .listen_index_o (listen_index),
      .listen_ant_o   (listen_ant),
      .listen_dc_o    (listen_dc),
      .dc_o           (dc),
      .power_o        (power),
      .step_valid_o   (step_valid),
      .step_index_o   (step_index),
      .step_db_o      (step_db),
      .fault_o        (fault),
      .fault_event_o  (fault_event)
  );

  pcn_capture u_capture (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sleep_i           (sleep),
      .write_en_i        (write_en),
      .rf_valid_i        (rf_valid),
      .rf_sample_i       (rf_sample),
      .listen_ant_i      (cap_listen_ant),
      .sample_count_o    (sample_count),
      .written_count_o   (written_count),
      .listen_old_valid_o(old_valid),
      .listen_old_o        (old_sample),
      .listen_old_missing_o(old_missing),
      .listen_old_index_o  (old_index),
      .search_req_valid_i(search_valid),
      .search_req_i      (search_req),
      .search_req_ready_o(search_ready),
      .search_rsp_valid_o(search_rsp_valid),
      .search_rsp_o      (search_rsp),
      .reader_req_valid_i(reader_valid),
      .reader_req_i      (reader_req),
      .reader_req_ready_o(reader_ready),
      .reader_rsp_valid_o(reader_rsp_valid),
      .reader_rsp_o      (reader_rsp)
  );

  pcn_listen u_listen (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sleep_i       (1'b0),
      .clear_i       (listen_clear),
      .enable_i      (listen_enable),
      .cfg_i         (cfg),
      .listen_ant_i  (listen_ant),
      .cur_valid_i   (listen_valid),
      .cur_sample_i  (listen_sample),
      .cur_index_i   (listen_index),
      .old_valid_i   (old_valid),
      .old_sample_i  (old_sample),
      .old_missing_i (old_missing),
      .old_index_i   (old_index),
      .old_dc_i      (listen_dc),
      .step_valid_i  (listen_step_valid),
      .step_index_i  (listen_step_index),
      .step_db_i     (listen_step_db),
      .detect_valid_o(detect_valid),
      .detect_o      (detect),
      .pending_o     (pending)
  );

  pcn_condition #(
      .in_t (pcn_cap_rsp_t),
      .out_t(pcn_cond_rsp_t)
  ) u_cond_single (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cond_i     (single_cond),
      .in_valid_i (single_in_valid),
      .in_i       (single_in),
      .out_valid_o(single_out_valid),
      .out_o      (single_out)
  );

  pcn_condition #(
      .in_t (pcn_cap_pair_rsp_t),
      .out_t(pcn_cond_pair_rsp_t)
  ) u_cond_pair (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cond_i     (pair_cond),
      .in_valid_i (pair_in_valid),
      .in_i       (pair_in),
      .out_valid_o(pair_out_valid),
      .out_o      (pair_out)
  );

  // Pair conditioning with one datapath shared over several cycles
  for (genvar form = 0; form < SharedForms; form++) begin : g_shared
    pcn_condition #(
        .in_t  (pcn_cap_pair_rsp_t),
        .out_t (pcn_cond_pair_rsp_t),
        .Passes(SharedPasses[form])
    ) u_cond_shared (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .cond_i     (shared_cond[form]),
        .in_valid_i (shared_in_valid[form]),
        .in_i       (shared_in[form]),
        .out_valid_o(shared_out_valid[form]),
        .out_o      (shared_out[form])
    );
  end

  // ---------------------------------------------------------------------------
  // File helpers
  // ---------------------------------------------------------------------------
  function automatic int open_file(string name);
    int fd;
    fd = $fopen({outdir, "/", name}, "r");
    if (fd == 0) begin
      failed++;
      $error("cannot open %s/%s", outdir, name);
    end
    return fd;
  endfunction

  function automatic longint next_value(int fd);
    longint value;
    if ($fscanf(fd, "%d", value) != 1) begin
      failed++;
      $error("short vector file");
      return 0;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration defaults
  // ---------------------------------------------------------------------------
  function automatic pcn_cfg_t default_cfg();
    pcn_cfg_t value;
    value                  = '0;
    value.ant_mask         = 4'hF;
    value.listen_ant       = 2'd0;
    value.search_win       = 7'd64;
    value.ifo_range        = 10'd16;
    value.listen_thresh    = 16'h8000;
    value.holdoff          = 8'd32;
    value.fine_thresh      = 16'h4000;
    value.dead_shift       = 4'd4;
    value.sat_clip_limit   = 10'd16;
    value.agc_en           = 1'b1;
    value.dc_scaled        = 1'b0;
    value.agc_init_gain    = 7'd64;
    value.agc_min_gain     = 7'd0;
    value.agc_max_gain     = 7'd127;
    value.agc_target       = 8'd144;
    value.agc_max_step     = 4'd8;
    value.agc_deadband     = 4'd2;
    value.agc_settle       = 8'd16;
    value.agc_latency      = 4'd4;
    value.fault_floor      = 8'd48;
    value.fault_clip_limit = 8'd32;
    for (int ant = 0; ant < NumAnt; ant++) value.iq_corr[ant].gain = 16'h4000;
    value.backoff       = 8'd8;
    value.loop_kp_shift = 4'd2;
    value.loop_ki_shift = 4'd5;
    value.llr_scale     = 8'd64;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample stream: one strobe every four cycles
  // ---------------------------------------------------------------------------
  pcn_raw_vec_t hist        [MaxSamples];
  bit           written_bit [MaxSamples];
  int           strobe_cycle[MaxSamples];
  int           gain_seen   [MaxSamples];
  int           last_strobe;

  // Events of the running test land two cycles after the previous strobe
  task automatic run_samples(int first, int count);
    for (int index = first; index < first + count; index++) begin
      if (index == first) begin
        before_sample(index);
        @(posedge clk);
        preroll      <= 1'b0;
        listen_clear <= 1'b0;
        @(posedge clk);
      end
      @(posedge clk);
      rf_valid     <= 1'b1;
      rf_sample    <= make_sample(index);
      sample_index <= TimeWidth'(index);
      agc_freeze   <= agc_freeze_next;
      @(posedge clk);
      rf_valid <= 1'b0;
      gain_seen[index] = int'(rf_gain);
      @(posedge clk);
      before_sample(index + 1);
      @(posedge clk);
      preroll      <= 1'b0;
      listen_clear <= 1'b0;
    end
  endtask

  function automatic pcn_raw_vec_t make_sample(int index);
    pcn_raw_vec_t value;
    case (mode)
      MODE_CAPTURE: begin
        value = pcn_raw_vec_t'({$urandom, $urandom, $urandom});
        if ($urandom % 8 == 0) value[$urandom%4].re = 12'h800;
        if ($urandom % 8 == 0) value[$urandom%4].im = 12'h7FF;
        hist[index] = value;
      end
      MODE_LISTEN: value = listen_sample_at(index);
      MODE_AGC:    value = agc_sample_at(index);
      default:     value = '0;
    endcase
    return value;
  endfunction

  task automatic before_sample(int index);
    case (mode)
      MODE_CAPTURE: capture_events(index);
      MODE_LISTEN:  listen_events(index);
      MODE_AGC:     agc_events(index);
      default:      ;
    endcase
  endtask

  always @(negedge clk) begin
    if (rf_valid) begin
      strobe_cycle[sample_index] = cycle;
      last_strobe = int'(sample_index);
    end
  end

  task automatic reset_dut(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // 1. Capture buffer
  // ===========================================================================
  int           cap_phase;
  bit           cap_odd_before;
  int           cap_strobes;
  longint       cap_written;
  bit           cap_even_ok;
  bit           cap_pair_pending;
  int           cap_pair_odd;
  bit           cap_frame_wrote;
  bit           cap_listen_read;
  int           cap_run_start;
  bit           cap_run_break;
  logic   [1:0] cap_old_ant;
  bit           cap_requests_on;
  bit           cap_accepted     [5];
  int           cap_due          [5] [$];
  longint       cap_index        [5] [$];
  bit           cap_lost         [5] [$];
  int           cap_lost_count;
  int           cap_read_count;

  task automatic capture_events(int index);
    write_en <= !(index >= GapStart && index < GapEnd) && !(index >= OddGapStart && index < OddGapEnd);
    sleep <= index >= SleepStart && index < SleepEnd;
    if ($urandom % 97 == 0) tb_listen_ant <= 2'($urandom);
  endtask

  function automatic longint pick_index(bit pair);
    longint top;
    longint low;
    longint span;
    longint candidate;
    top = longint'(written_count) - (pair ? 2 : 1);
    if (top < 0) return -1;
    for (int attempt = 0; attempt < 20; attempt++) begin
      if ($urandom % 4 == 0) begin
        low  = longint'(written_count) - 4096 - 400;
        span = 440;
      end else begin
        low  = longint'(written_count) - 4096;
        span = 4096;
      end
      if (low < 0) low = 0;
      candidate = low + longint'($urandom % span);
      if (candidate > top) candidate = top;
      if (pair) candidate = candidate & ~longint'(1);
      if (written_bit[candidate] && (!pair || written_bit[candidate+1])) return candidate;
    end
    return -1;
  endfunction

  // Requesters hold valid and payload until the transfer
  always @(posedge clk) begin
    longint index;
    for (int port = 0; port < 4; port++) begin
      if (!cap_requests_on) begin
        search_valid[port] <= 1'b0;
      end else if (!search_valid[port] || cap_accepted[port]) begin
        index = ($urandom % 3 != 0) ? pick_index(1'b1) : -1;
        search_valid[port]     <= index >= 0;
        search_req[port].index <= (index >= 0) ? TimeWidth'(index) : 'x;
      end
      cap_accepted[port] = 1'b0;
    end
    if (!cap_requests_on) begin
      reader_valid <= 1'b0;
    end else if (!reader_valid || cap_accepted[4]) begin
      index = ($urandom % 3 != 0) ? pick_index(1'b0) : -1;
      reader_valid     <= index >= 0;
      reader_req.index <= (index >= 0) ? TimeWidth'(index) : 'x;
    end
    cap_accepted[4] = 1'b0;
  end

  // Model of the schedule, counts and responses
  always @(negedge clk) begin
    if (!rst_n && cycle > 1) begin
      cap_phase        = 7;
      cap_odd_before   = 1'b0;
      cap_strobes      = 0;
      cap_written      = 0;
      cap_even_ok      = 1'b0;
      cap_pair_pending = 1'b0;
      cap_frame_wrote  = 1'b0;
      cap_run_start    = 0;
      cap_run_break    = 1'b0;
      for (int port = 0; port < 5; port++) begin
        cap_due[port].delete();
        cap_index[port].delete();
        cap_lost[port].delete();
      end
      invariant(search_ready == '0 && !reader_ready, "capture: ports closed in reset",
                "ready high");
      invariant(sample_count == '0 && written_count == '0, "capture: counts zero in reset",
                "count not zero");
      invariant(search_rsp_valid == '0 && !reader_rsp_valid && !old_valid,
                "capture: no response in reset", "response in reset");
    end else if (rst_n && mode != MODE_CAPTURE) begin
      cap_phase      = cap_odd_before ? 0 : (cap_phase + 1) % 8;
      cap_odd_before = rf_valid && sample_index[0];
    end else if (rst_n) begin
      cap_phase = cap_odd_before ? 0 : (cap_phase + 1) % 8;

      // counts
      invariant(sample_count == TimeWidth'(cap_strobes), "capture: sample_count_o", $sformatf(
                "%0d, expected %0d", sample_count, cap_strobes));
      invariant(written_count == TimeWidth'(cap_written), "capture: written_count_o", $sformatf(
                "%0d, expected %0d", written_count, cap_written));

      // slot ownership
      for (int port = 0; port < 4; port++) begin
        invariant(search_ready[port] == (!sleep && cap_phase == int'(SearchPhase[port])),
                  "capture: search ready only in its phase", $sformatf(
                  "port %0d ready %0d in phase %0d", port, search_ready[port], cap_phase));
      end
      invariant(reader_ready == (!sleep && (cap_phase == 4 || cap_phase == 5)),
                "capture: reader ready only in phases 4 and 5", $sformatf(
                "ready %0d in phase %0d", reader_ready, cap_phase));

      // write in phase 0 of a complete pair
      if (cap_phase == 0) begin
        cap_frame_wrote = cap_pair_pending;
        if (cap_pair_pending) begin
          written_bit[cap_pair_odd-1] = 1'b1;
          written_bit[cap_pair_odd]   = 1'b1;
          if (cap_run_break) cap_run_start = cap_pair_odd - 1;
          cap_run_break = 1'b0;
        end
      end
      if (cap_phase == 1) cap_listen_read = cap_frame_wrote && !sleep;
      if (cap_phase == 2) cap_old_ant = cap_listen_ant;

      // accepted requests
      for (int port = 0; port < 5; port++) begin
        longint index;
        bit     take;
        take  = (port < 4) ? (search_valid[port] && search_ready[port]) : (reader_valid && reader_ready);
        index = (port < 4) ? longint'(search_req[port].index) : longint'(reader_req.index);
        if (take) begin
          cap_accepted[port] = 1'b1;
          cap_due[port].push_back(cycle + CaptureLatency);
          cap_index[port].push_back(index);
          // before the run or overwritten
          cap_lost[port].push_back((cap_written - index) > 4096 || index < cap_run_start);
          if (port < 4) check(index[0] == 1'b0, "capture: search index even");
        end
      end

      // responses
      for (int port = 0; port < 5; port++) begin
        bit                           valid;
        logic         [TimeWidth-1:0] index;
        bit                           lost;
        pcn_raw_vec_t                 first;
        pcn_raw_vec_t                 second;
        valid  = (port < 4) ? search_rsp_valid[port] : reader_rsp_valid;
        index  = (port < 4) ? search_rsp[port].index : reader_rsp.index;
        lost   = (port < 4) ? search_rsp[port].lost : reader_rsp.lost;
        first  = (port < 4) ? search_rsp[port].sample[0] : reader_rsp.sample;
        second = search_rsp[port%4].sample[1];
        if (valid) begin
          if (cap_due[port].size() == 0) begin
            check(1'b0, $sformatf("capture: port %0d response without request", port));
          end else begin
            int     due;
            longint want_index;
            bit     want_lost;
            due        = cap_due[port].pop_front();
            want_index = cap_index[port].pop_front();
            want_lost  = cap_lost[port].pop_front();
            cap_read_count++;
            if (want_lost) cap_lost_count++;
            check(
                cycle == due && longint'(index) == want_index && lost == want_lost &&
                  (want_lost || (first == hist[want_index] &&
                                 (port == 4 || second == hist[want_index+1]))),
                $sformatf(
                "capture: port %0d read of %0d (lost %0d, %0d cycles)",
                port,
                want_index,
                want_lost,
                cycle - due + CaptureLatency
                ));
          end
        end
        if (!valid && cap_due[port].size() != 0) begin
          invariant(cap_due[port][0] > cycle, "capture: response on time", $sformatf(
                    "port %0d response missing", port));
        end
      end

      // delayed listen samples
      if (old_valid) begin
        longint   want;
        pcn_raw_t expected;
        want = longint'(sample_index) - 1024;
        invariant(cap_phase == 3 || cap_phase == 7, "capture: listen_old in phases 3 and 7",
                  $sformatf("phase %0d", cap_phase));
        invariant(rf_valid && old_index == TimeWidth'(want),
                  "capture: listen_old_index_o is t - 1024", $sformatf(
                  "index %0d at strobe of %0d", old_index, sample_index));
        expected = (want < cap_run_start) ? '0 : hist[want][cap_old_ant];
        check(old_sample == expected && old_missing == (want < cap_run_start), $sformatf(
              "capture: listen_old_o of %0d: %h missing %0d, expected %h (antenna %0d)",
              want,
              old_sample,
              old_missing,
              expected,
              cap_old_ant
              ));
      end
      if (cap_phase == 3 || cap_phase == 7) begin
        invariant(old_valid == cap_listen_read, "capture: one listen_old per sample while writing",
                  $sformatf("valid %0d, expected %0d", old_valid, cap_listen_read));
      end

      // strobes and pairs of this cycle
      if (cap_phase == 0) cap_pair_pending = 1'b0;
      if (cap_frame_wrote && cap_phase == 0) cap_written = cap_pair_odd + 1;
      if (rf_valid && !write_en) cap_run_break = 1'b1;
      cap_odd_before = rf_valid && sample_index[0];
      if (rf_valid) begin
        cap_strobes++;
        if (!sample_index[0]) begin
          cap_even_ok = write_en;
        end else begin
          cap_pair_pending = write_en && cap_even_ok;
          cap_pair_odd     = int'(sample_index);
          cap_even_ok      = 1'b0;
        end
      end
    end
  end

  task automatic test_capture();
    mode = MODE_CAPTURE;
    write_en <= 1'b1;
    cap_requests_on = 1'b1;
    run_samples(0, CaptureSamples);
    check(cap_read_count > 5000 && cap_lost_count > 100, $sformatf(
          "capture: %0d reads, %0d lost", cap_read_count, cap_lost_count));
    $display("capture: %0d reads checked, %0d of them lost", cap_read_count, cap_lost_count);

    // Reset with reads in flight, then the first cycles after it
    @(posedge clk);
    rf_valid     <= 1'b1;
    rf_sample    <= make_sample(CaptureSamples);
    sample_index <= TimeWidth'(CaptureSamples);
    @(posedge clk);
    rf_valid <= 1'b0;
    rst_n    <= 1'b0;
    cap_requests_on = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    check(
        sample_count == '0 && written_count == '0 && search_rsp_valid == '0 &&
          !reader_rsp_valid && search_ready == '0 && !reader_ready,
        "capture: first cycle after reset");
    write_en <= 1'b0;
    mode = MODE_IDLE;
  endtask

  // ===========================================================================
  // 2. Conditioning
  // ===========================================================================
  longint cond_vec  [2] [MaxVectors][VectorFields];
  int     cond_count[2];

  function automatic void load_cond(int kind, string name);
    int fd;
    int samples;
    int fields;
    samples          = kind + 1;
    fields           = 5 + 16 + samples * 8 + samples * 12 + 8;
    fd               = open_file(name);
    cond_count[kind] = 0;
    if (fd == 0) return;
    while (cond_count[kind] < MaxVectors && !$feof(
        fd
    )) begin
      longint value;
      if ($fscanf(fd, "%d", value) != 1) break;
      cond_vec[kind][cond_count[kind]][0] = value;
      for (int field = 1; field < fields; field++) begin
        cond_vec[kind][cond_count[kind]][field] = next_value(fd);
      end
      cond_count[kind]++;
    end
    $fclose(fd);
  endfunction

  function automatic pcn_cond_t cond_of(int kind, int number);
    pcn_cond_t value;
    value            = '0;
    value.step_valid = cond_vec[kind][number][2][0];
    value.step_index = TimeWidth'(cond_vec[kind][number][3]);
    value.step_db    = 6'(cond_vec[kind][number][4]);
    for (int ant = 0; ant < NumAnt; ant++) begin
      value.dc[ant].re         = 16'(cond_vec[kind][number][5+4*ant]);
      value.dc[ant].im         = 16'(cond_vec[kind][number][6+4*ant]);
      value.iq_corr[ant].gain  = 16'(cond_vec[kind][number][7+4*ant]);
      value.iq_corr[ant].phase = 16'(cond_vec[kind][number][8+4*ant]);
      value.dc_pre[ant].re     = 16'(cond_vec[kind][number][21+(kind+1)*20+2*ant]);
      value.dc_pre[ant].im     = 16'(cond_vec[kind][number][22+(kind+1)*20+2*ant]);
    end
    return value;
  endfunction

  function automatic pcn_raw_vec_t raw_of(int kind, int number, int sample);
    pcn_raw_vec_t value;
    for (int ant = 0; ant < NumAnt; ant++) begin
      value[ant].re = 12'(cond_vec[kind][number][21+(sample*4+ant)*2]);
      value[ant].im = 12'(cond_vec[kind][number][22+(sample*4+ant)*2]);
    end
    return value;
  endfunction

  function automatic bit cond_matches(int kind, int number, pcn_iq_vec_t got, logic [3:0] clip,
                                      int sample);
    int base;
    bit ok;
    base = 21 + (kind + 1) * 8 + sample * 12;
    ok   = 1'b1;
    for (int ant = 0; ant < NumAnt; ant++) begin
      ok &= longint'(got[ant].re) == cond_vec[kind][number][base+3*ant];
      ok &= longint'(got[ant].im) == cond_vec[kind][number][base+3*ant+1];
      ok &= longint'(clip[ant]) == cond_vec[kind][number][base+3*ant+2];
    end
    return ok;
  endfunction

  // Coefficients change between inputs, so each input must take its own
  function automatic pcn_cond_t random_cond();
    pcn_cond_t value;
    value.step_valid = 1'($urandom);
    value.step_index = $urandom;
    value.step_db    = 6'($urandom);
    for (int ant = 0; ant < NumAnt; ant++) begin
      value.dc[ant]      = $urandom;
      value.dc_pre[ant]  = $urandom;
      value.iq_corr[ant] = $urandom;
    end
    return value;
  endfunction

  int cond_sent    [2];
  int cond_received[2];
  int cond_due     [2] [$];

  always @(negedge clk) begin
    if (rst_n) begin
      if (single_out_valid) begin
        int number;
        number = cond_received[0]++;
        check(
            cond_due[0].size() != 0 && cond_due[0].pop_front() == cycle &&
              longint'(single_out.index) == cond_vec[0][number][0] &&
              single_out.lost == cond_vec[0][number][1][0] &&
              cond_matches(
            0, number, single_out.sample, single_out.clip, 0), $sformatf(
            "condition single: vector %0d", number));
      end
      if (pair_out_valid) begin
        int number;
        number = cond_received[1]++;
        check(
            cond_due[1].size() != 0 && cond_due[1].pop_front() == cycle &&
              longint'(pair_out.index) == cond_vec[1][number][0] &&
              pair_out.lost == cond_vec[1][number][1][0] &&
              cond_matches(
            1, number, pair_out.sample[0], pair_out.clip[0], 0) && cond_matches(
            1, number, pair_out.sample[1], pair_out.clip[1], 1), $sformatf(
            "condition pair: vector %0d", number));
      end
    end
  end

  int shared_sent    [SharedForms];
  int shared_received[SharedForms];
  int shared_due     [SharedForms] [$];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int form = 0; form < SharedForms; form++) begin
        if (shared_out_valid[form]) begin
          int number;
          number = shared_received[form]++;
          check(
              shared_due[form].size() != 0 && shared_due[form].pop_front() == cycle &&
                longint'(shared_out[form].index) == cond_vec[1][number][0] &&
                shared_out[form].lost == cond_vec[1][number][1][0] &&
                cond_matches(1, number, shared_out[form].sample[0], shared_out[form].clip[0], 0) &&
                cond_matches(1, number, shared_out[form].sample[1], shared_out[form].clip[1], 1),
              $sformatf("condition shared over %0d cycles: vector %0d", SharedPasses[form], number));
        end
      end
    end
  end

  // Inputs come as close as allowed or a little later, and the coefficients
  // and payload change in every cycle between them.
  task automatic test_condition_shared();
    int wait_cycles[SharedForms];
    bit busy;
    shared_sent = '{default: 0};
    wait_cycles = '{default: 0};
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = 1'b0;
      for (int form = 0; form < SharedForms; form++) begin
        shared_in_valid[form] <= 1'b0;
        shared_cond[form]     <= random_cond();
        shared_in[form]       <= pcn_cap_pair_rsp_t'({$urandom, $urandom, $urandom, $urandom,
                                                      $urandom, $urandom, $urandom});
        if (shared_sent[form] < cond_count[1]) begin
          busy = 1'b1;
          if (wait_cycles[form] > 0) begin
            wait_cycles[form]--;
          end else begin
            shared_in_valid[form]     <= 1'b1;
            shared_cond[form]         <= cond_of(1, shared_sent[form]);
            shared_in[form].index     <= TimeWidth'(cond_vec[1][shared_sent[form]][0]);
            shared_in[form].lost      <= cond_vec[1][shared_sent[form]][1][0];
            shared_in[form].sample[0] <= raw_of(1, shared_sent[form], 0);
            shared_in[form].sample[1] <= raw_of(1, shared_sent[form], 1);
            shared_due[form].push_back(cycle + 1 + 4 + SharedPasses[form]);
            shared_sent[form]++;
            wait_cycles[form] = SharedPasses[form] - 1 + (($urandom % 2 == 0) ? 0 : $urandom % 4);
          end
        end
      end
    end
    @(posedge clk);
    shared_in_valid <= '0;
    repeat (CondLatency + SharedPasses[0] + 4) @(posedge clk);
    for (int form = 0; form < SharedForms; form++) begin
      check(shared_received[form] == cond_count[1] && cond_count[1] > 0, $sformatf(
            "condition shared over %0d cycles: %0d of %0d vectors out",
            SharedPasses[form],
            shared_received[form],
            cond_count[1]
            ));
      $display("condition: %0d pair vectors checked with %0d passes", shared_received[form],
               SharedPasses[form]);
    end
  endtask

  task automatic test_condition();
    load_cond(0, "cond_single.txt");
    load_cond(1, "cond_pair.txt");
    cond_sent = '{0, 0};
    while (cond_sent[0] < cond_count[0] || cond_sent[1] < cond_count[1]) begin
      @(posedge clk);
      single_in_valid <= 1'b0;
      pair_in_valid   <= 1'b0;
      single_cond     <= random_cond();
      pair_cond       <= random_cond();
      if (cond_sent[0] < cond_count[0] && $urandom % 4 != 0) begin
        single_in_valid  <= 1'b1;
        single_cond      <= cond_of(0, cond_sent[0]);
        single_in.index  <= TimeWidth'(cond_vec[0][cond_sent[0]][0]);
        single_in.lost   <= cond_vec[0][cond_sent[0]][1][0];
        single_in.sample <= raw_of(0, cond_sent[0], 0);
        cond_due[0].push_back(cycle + 1 + CondLatency);
        cond_sent[0]++;
      end
      if (cond_sent[1] < cond_count[1] && $urandom % 4 != 0) begin
        pair_in_valid     <= 1'b1;
        pair_cond         <= cond_of(1, cond_sent[1]);
        pair_in.index     <= TimeWidth'(cond_vec[1][cond_sent[1]][0]);
        pair_in.lost      <= cond_vec[1][cond_sent[1]][1][0];
        pair_in.sample[0] <= raw_of(1, cond_sent[1], 0);
        pair_in.sample[1] <= raw_of(1, cond_sent[1], 1);
        cond_due[1].push_back(cycle + 1 + CondLatency);
        cond_sent[1]++;
      end
    end
    @(posedge clk);
    single_in_valid <= 1'b0;
    pair_in_valid   <= 1'b0;
    repeat (CondLatency + 4) @(posedge clk);
    check(
        cond_received[0] == cond_count[0] && cond_received[1] == cond_count[1] &&
          cond_count[0] > 0 && cond_count[1] > 0,
        $sformatf(
        "condition: %0d and %0d of %0d and %0d vectors out",
        cond_received[0],
        cond_received[1],
        cond_count[0],
        cond_count[1]
        ));
    $display("condition: %0d single and %0d pair vectors checked", cond_received[0],
             cond_received[1]);
  endtask

  // ===========================================================================
  // 3. Listen detector
  // ===========================================================================
  int listen_raw          [MaxSamples] [     8];
  int listen_length;
  int listen_dc_end;
  int listen_search_start;
  int listen_clears       [         $];
  int plan_step_at      [         $];
  int plan_step_change    [         $];
  int plan_step_report  [         $];
  int listen_quiet_start  [         $];
  int listen_quiet_end    [         $];
  int listen_plan_ant;
  int listen_plan_thresh;
  int listen_plan_holdoff;
  int listen_plan_iq_gain;
  int listen_plan_iq_phase;
  int listen_t0           [         $];
  int listen_wanted       [         $];
  int model_index         [         $];
  int model_metric        [         $];
  int model_gamma_re      [         $];
  int model_gamma_im      [         $];
  int seen_index          [         $];
  int seen_metric         [         $];
  int seen_gamma_re       [         $];
  int seen_gamma_im       [         $];
  int seen_cycle          [         $];
  int listen_dc_re;
  int listen_dc_im;
  int listen_power        [ MaxBlocks] [NumAnt];
  int listen_blocks;

  function automatic void load_listen();
    int    fd;
    string key;
    int    first;
    fd = open_file("listen_rf.txt");
    listen_length = 0;
    if (fd != 0) begin
      while (listen_length < MaxSamples && $fscanf(
          fd, "%d", first
      ) == 1) begin
        listen_raw[listen_length][0] = first;
        for (int field = 1; field < 8; field++) begin
          listen_raw[listen_length][field] = int'(next_value(fd));
        end
        listen_length++;
      end
      $fclose(fd);
    end
    fd = open_file("listen_plan.txt");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s", key
    ) == 1 && key != "end") begin
      case (key)
        "samples": listen_length = int'(next_value(fd));
        "dc_track": listen_dc_end = int'(next_value(fd));
        "search": listen_search_start = int'(next_value(fd));
        "listen_ant": listen_plan_ant = int'(next_value(fd));
        "thresh": listen_plan_thresh = int'(next_value(fd));
        "holdoff": listen_plan_holdoff = int'(next_value(fd));
        "iq": begin
          listen_plan_iq_gain  = int'(next_value(fd));
          listen_plan_iq_phase = int'(next_value(fd));
        end
        "dc": begin
          listen_dc_re = int'(next_value(fd));
          listen_dc_im = int'(next_value(fd));
        end
        "quiet": begin
          listen_quiet_start.push_back(int'(next_value(fd)));
          listen_quiet_end.push_back(int'(next_value(fd)));
        end
        "clear": listen_clears.push_back(int'(next_value(fd)));
        "step": begin
          plan_step_at.push_back(int'(next_value(fd)));
          plan_step_change.push_back(int'(next_value(fd)));
          plan_step_report.push_back(int'(next_value(fd)));
        end
        "t0": begin
          listen_t0.push_back(int'(next_value(fd)));
          listen_wanted.push_back(int'(next_value(fd)));
        end
        "detect": begin
          model_index.push_back(int'(next_value(fd)));
          model_metric.push_back(int'(next_value(fd)));
          model_gamma_re.push_back(int'(next_value(fd)));
          model_gamma_im.push_back(int'(next_value(fd)));
        end
        "power": begin
          first = int'(next_value(fd));
          for (int ant = 0; ant < NumAnt; ant++) listen_power[first][ant] = int'(next_value(fd));
          listen_blocks = first + 1;
        end
        default: begin
          failed++;
          $error("listen plan: unknown key %s", key);
        end
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic pcn_raw_vec_t listen_sample_at(int index);
    pcn_raw_vec_t value;
    for (int ant = 0; ant < NumAnt; ant++) begin
      value[ant].re = 12'(listen_raw[index][2*ant]);
      value[ant].im = 12'(listen_raw[index][2*ant+1]);
    end
    return value;
  endfunction

  task automatic listen_events(int index);
    if (index == listen_dc_end) dc_track <= 1'b0;

    // From here to the end the loop is stopped and the gain frozen, as in a
    // search, and detection must go on.
    if (index == listen_search_start) begin
      lane_en    <= '0;
      agc_run    <= 1'b0;
      agc_freeze <= 1'b1;
      agc_freeze_next = 1'b1;
    end
    foreach (listen_clears[number]) begin
      if (listen_clears[number] == index) listen_clear <= 1'b1;
    end
    foreach (plan_step_report[number]) begin
      if (plan_step_report[number] == index) begin
        plan_step_valid <= 1'b1;
        plan_step_index <= TimeWidth'(plan_step_at[number]);
        plan_step_db    <= 6'(plan_step_change[number]);
      end
    end
  endtask

  // Block powers of all lanes, settled by the strobe two samples after a block
  always @(negedge clk) begin
    if (rst_n && mode == MODE_LISTEN && rf_valid && sample_index >= 65 && sample_index % 64 == 1) begin
      int block;
      block = (int'(sample_index) - 65) / 64;
      if (block < listen_blocks) begin
        for (int ant = 0; ant < NumAnt; ant++) begin
          // Only the listen lane measures once the lanes are disabled
          if (ant != listen_plan_ant && 64 * block + 63 >= listen_search_start) continue;
          check(int'(power[ant]) == listen_power[block][ant], $sformatf(
                "front end: power_o[%0d] of block %0d is %0d, expected %0d",
                ant,
                block,
                power[ant],
                listen_power[block][ant]
                ));
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && mode == MODE_LISTEN && detect_valid) begin
      seen_index.push_back(int'(detect.peak_index));
      seen_metric.push_back(int'(detect.peak_metric));
      seen_gamma_re.push_back(int'(detect.gamma_re));
      seen_gamma_im.push_back(int'(detect.gamma_im));
      seen_cycle.push_back(cycle);
      invariant(pending, "listen: pending_o through the detection", "pending low at detect");
    end
  end

  task automatic test_listen();
    int matched;
    load_listen();
    check(listen_length > 0 && listen_length < MaxSamples, "listen: scenario fits the testbench");
    check(plan_step_at.size() > 0, "listen: scenario holds gain steps");
    reset_dut(3);
    @(posedge clk);
    mode = MODE_LISTEN;
    lane_en           <= '1;
    cfg.agc_en        <= 1'b0;
    cfg.listen_ant    <= 2'(listen_plan_ant);
    cfg.listen_thresh <= 16'(listen_plan_thresh);
    cfg.holdoff       <= 8'(listen_plan_holdoff);
    cfg.iq_corr[listen_plan_ant].gain  <= 16'(listen_plan_iq_gain);
    cfg.iq_corr[listen_plan_ant].phase <= 16'(listen_plan_iq_phase);
    plan_step_valid   <= 1'b0;
    plan_step_index   <= '0;
    plan_step_db      <= '0;
    @(posedge clk);
    agc_run       <= 1'b1;
    dc_track      <= 1'b1;
    write_en      <= 1'b1;
    listen_enable <= 1'b1;
    preroll       <= 1'b1;
    listen_clear  <= 1'b1;
    @(posedge clk);
    preroll      <= 1'b0;
    listen_clear <= 1'b0;
    run_samples(0, listen_length);
    repeat (400) @(posedge clk);

    check(listen_dc.re == 16'(listen_dc_re) && listen_dc.im == 16'(listen_dc_im), $sformatf(
          "listen: DC estimate (%0d, %0d), expected (%0d, %0d)",
          listen_dc.re,
          listen_dc.im,
          listen_dc_re,
          listen_dc_im
          ));

    // against the bit-exact model
    check(seen_index.size() == model_index.size(), $sformatf(
          "listen: %0d detections, model %0d", seen_index.size(), model_index.size()));
    foreach (seen_index[number]) begin
      if (number < model_index.size()) begin
        check(
            seen_index[number] == model_index[number] &&
              seen_metric[number] == model_metric[number] &&
              seen_gamma_re[number] == model_gamma_re[number] &&
              seen_gamma_im[number] == model_gamma_im[number],
            $sformatf(
            "listen: detection %0d at %0d metric %0d Gamma (%0d, %0d), model %0d metric %0d (%0d, %0d)",
            number,
            seen_index[number],
            seen_metric[number],
            seen_gamma_re[number],
            seen_gamma_im[number],
            model_index[number],
            model_metric[number],
            model_gamma_re[number],
            model_gamma_im[number]
            ));
      end
    end

    // against the transmitted symbols
    foreach (listen_t0[symbol]) begin
      matched = 0;
      foreach (seen_index[number]) begin
        if (seen_index[number] >= listen_t0[symbol] - 300 &&
            seen_index[number] <= listen_t0[symbol] + 300) begin
          matched++;
          check(
              seen_index[number] >= listen_t0[symbol] - PeakTolerance &&
                seen_index[number] <= listen_t0[symbol] + PeakTolerance,
              $sformatf("listen: peak %0d for T0 %0d", seen_index[number], listen_t0[symbol]));
          check(seen_cycle[number] - strobe_cycle[listen_t0[symbol]] <= DetectBudget, $sformatf(
                "listen: detection %0d cycles after T0",
                seen_cycle[number] - strobe_cycle[listen_t0[symbol]]
                ));
          check(
              seen_cycle[number] - strobe_cycle[seen_index[number] + listen_plan_holdoff] ==
                DetectDelay,
              $sformatf(
              "listen: detection %0d cycles after the hold-off",
              seen_cycle[number] - strobe_cycle[seen_index[number]+listen_plan_holdoff]
              ));
        end
      end
      check(matched == listen_wanted[symbol], $sformatf(
            "listen: %0d detections near T0 %0d, expected %0d",
            matched,
            listen_t0[symbol],
            listen_wanted[symbol]
            ));
    end
    foreach (seen_index[number]) begin
      foreach (listen_quiet_start[stretch]) begin
        check(
            !(seen_index[number] >= listen_quiet_start[stretch] + 300 &&
                seen_index[number] < listen_quiet_end[stretch]),
            $sformatf("listen: detection %0d in noise-only stretch", seen_index[number]));
      end
    end
    foreach (seen_index[number]) begin
      $display("listen: peak %0d metric 0x%04h, %0d cycles after its strobe", seen_index[number],
               seen_metric[number], seen_cycle[number] - strobe_cycle[seen_index[number]]);
    end
    mode = MODE_IDLE;
  endtask

  // ===========================================================================
  // 4. AGC and listen-antenna fault
  // ===========================================================================
  int             agc_ref             [MaxSamples] [9];
  longint         agc_factor          [       128];
  int             agc_length;
  int             agc_event_at        [         $];
  int             agc_event_kind      [         $];
  pcn_cfg_t       agc_event_cfg       [         $];
  int             agc_levels          [         $];
  int             want_apply          [         $];
  int             want_gain           [         $];
  int             want_step_index     [         $];
  int             want_step_db        [         $];
  int             want_fault_at       [         $];
  int             want_fault_ant      [         $];
  int             want_fault_dead     [         $];
  int             got_apply           [         $];
  int             got_gain            [         $];
  int             got_step_index      [         $];
  int             got_step_db         [         $];
  int             got_fault_at        [         $];
  int             got_fault_ant       [         $];
  int             dc_check_at         [ MaxBlocks];
  int             dc_check_value      [ MaxBlocks] [8];
  int             dc_checks;
  int             agc_prev_gain;
  logic     [1:0] agc_prev_ant;
  bit             agc_restore_allowed;

  function automatic void load_agc();
    int    fd;
    string key;
    int    first;
    fd = open_file("agc_ref.txt");
    agc_length = 0;
    if (fd != 0) begin
      while (agc_length < MaxSamples && $fscanf(
          fd, "%d", first
      ) == 1) begin
        agc_ref[agc_length][0] = first;
        for (int field = 1; field < 9; field++) agc_ref[agc_length][field] = int'(next_value(fd));
        agc_length++;
      end
      $fclose(fd);
    end
    fd = open_file("agc_gain.txt");
    if (fd != 0) begin
      for (int gain = 0; gain < 128; gain++) agc_factor[gain] = next_value(fd);
      $fclose(fd);
    end
    fd = open_file("agc_plan.txt");
    dc_checks = 0;
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s", key
    ) == 1 && key != "end") begin
      case (key)
        "samples": agc_length = int'(next_value(fd));
        "preroll": begin
          pcn_cfg_t value;
          value = default_cfg();
          agc_event_at.push_back(int'(next_value(fd)));
          agc_event_kind.push_back(0);
          value.ant_mask         = 4'(next_value(fd));
          value.listen_ant       = 2'(next_value(fd));
          value.failover_en      = 1'(next_value(fd));
          value.agc_en           = 1'(next_value(fd));
          value.agc_target       = 8'(next_value(fd));
          value.agc_max_step     = 4'(next_value(fd));
          value.agc_deadband     = 4'(next_value(fd));
          value.agc_min_gain     = 7'(next_value(fd));
          value.agc_max_gain     = 7'(next_value(fd));
          value.agc_settle       = 8'(next_value(fd));
          value.agc_latency      = 4'(next_value(fd));
          value.fault_floor      = 8'(next_value(fd));
          value.fault_clip_limit = 8'(next_value(fd));
          agc_event_cfg.push_back(value);
        end
        "freeze": begin
          agc_event_at.push_back(int'(next_value(fd)));
          agc_event_kind.push_back(next_value(fd) != 0 ? 1 : 2);
          agc_event_cfg.push_back(default_cfg());
        end
        "level":   agc_levels.push_back(int'(next_value(fd)));
        "change": begin
          want_apply.push_back(int'(next_value(fd)));
          want_gain.push_back(int'(next_value(fd)));
          want_step_index.push_back(int'(next_value(fd)));
          want_step_db.push_back(int'(next_value(fd)));
        end
        "dc": begin
          dc_check_at[dc_checks] = int'(next_value(fd));
          for (int field = 0; field < 8; field++)
          dc_check_value[dc_checks][field] = int'(next_value(fd));
          dc_checks++;
        end
        "fault": begin
          want_fault_at.push_back(int'(next_value(fd)));
          want_fault_ant.push_back(int'(next_value(fd)));
          want_fault_dead.push_back(int'(next_value(fd)));
          first = int'(next_value(fd));
        end
        default: begin
          failed++;
          $error("agc plan: unknown key %s", key);
        end
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic logic signed [11:0] rfic(longint reference, longint factor);
    longint value;
    value = (reference * factor + (longint'(1) << 23)) >>> 24;
    if (value > 2047) value = 2047;
    if (value < -2048) value = -2048;
    return 12'(value);
  endfunction

  function automatic pcn_raw_vec_t agc_sample_at(int index);
    pcn_raw_vec_t value;
    int           word;
    int           latency;
    latency = int'(cfg.agc_latency);
    word    = (index >= latency) ? gain_seen[index-latency] : 64;
    for (int ant = 0; ant < NumAnt; ant++) begin
      if (agc_ref[index][8] >> ant & 1) begin
        value[ant].re = 12'sd2047;
        value[ant].im = -12'sd2048;
      end else begin
        value[ant].re = rfic(agc_ref[index][2*ant], agc_factor[word]);
        value[ant].im = rfic(agc_ref[index][2*ant+1], agc_factor[word]);
      end
    end
    return value;
  endfunction

  task automatic agc_events(int index);
    foreach (agc_event_at[number]) begin
      if (agc_event_at[number] == index) begin
        case (agc_event_kind[number])
          0: begin
            cfg     <= agc_event_cfg[number];
            preroll <= 1'b1;
          end
          1: agc_freeze_next = 1'b1;
          default: agc_freeze_next = 1'b0;
        endcase
      end
    end
  endtask

  function automatic bit antenna_dead(int ant, int index);
    return agc_ref[index][2*ant] == 0 && agc_ref[index][2*ant+1] == 0 && !(agc_ref[index][8] >> ant & 1);
  endfunction

  always @(negedge clk) begin
    if (rst_n && mode == MODE_AGC) begin
      if (int'(rf_gain) != agc_prev_gain) begin
        got_apply.push_back(last_strobe);
        got_step_index.push_back(int'(step_index));
        got_step_db.push_back(int'(step_db));
        got_gain.push_back(int'(rf_gain));
        check(
            step_valid && step_index == TimeWidth'(last_strobe + 1 + int'(cfg.agc_latency)) &&
              int'(step_db) == ((int'(rf_gain) - agc_prev_gain > 31) ? 31 :
                                (int'(rf_gain) - agc_prev_gain < -32) ? -32 :
                                int'(rf_gain) - agc_prev_gain),
            $sformatf(
            "agc: step log after change to %0d at %0d: index %0d db %0d",
            rf_gain,
            last_strobe,
            step_index,
            step_db
            ));
        invariant(!agc_freeze, "agc: gain held while frozen", $sformatf("change at %0d", last_strobe
                  ));
        invariant(!fault || agc_restore_allowed, "agc: gain held by the fault hold", $sformatf(
                  "change at %0d", last_strobe));
        agc_restore_allowed = 1'b0;
      end
      // DC estimates run for LATENCY + 256 samples after every gain change
      if (rf_valid && int'(sample_index) % 250 == 0 && int'(sample_index) / 250 < dc_checks) begin
        int number;
        number = int'(sample_index) / 250;
        for (int ant = 0; ant < NumAnt; ant++) begin
          check(
              int'(dc[ant].re) == dc_check_value[number][2*ant] &&
                int'(dc[ant].im) == dc_check_value[number][2*ant+1] &&
                dc_check_at[number] == int'(sample_index),
              $sformatf(
              "front end: dc_o[%0d] (%0d, %0d) before sample %0d, expected (%0d, %0d)",
              ant,
              dc[ant].re,
              dc[ant].im,
              sample_index,
              dc_check_value[number][2*ant],
              dc_check_value[number][2*ant+1]
              ));
        end
      end
      if (rf_valid) begin
        invariant(rf_gain >= cfg.agc_min_gain && rf_gain <= cfg.agc_max_gain,
                  "agc: gain within MIN_GAIN..MAX_GAIN", $sformatf(
                  "gain %0d at %0d", rf_gain, sample_index));
      end
      if (fault_event) begin
        agc_restore_allowed = 1'b1;
        got_fault_at.push_back(last_strobe);
        got_fault_ant.push_back(int'(agc_prev_ant));
        if (antenna_dead(int'(agc_prev_ant), last_strobe)) begin
          check(rf_gain == cfg.agc_max_gain, $sformatf(
                "agc: dead antenna %0d declared at gain %0d", agc_prev_ant, rf_gain));
        end else begin
          check(rf_gain == cfg.agc_min_gain, $sformatf(
                "agc: stuck antenna %0d declared at gain %0d", agc_prev_ant, rf_gain));
        end
        if (cfg.failover_en) begin
          check(!fault && listen_ant == next_in_mask(agc_prev_ant, cfg.ant_mask), $sformatf(
                "agc: failover from %0d to %0d", agc_prev_ant, listen_ant));
        end else begin
          check(fault && listen_ant == agc_prev_ant, "agc: hold without failover");
        end
      end
      agc_prev_gain = int'(rf_gain);
      agc_prev_ant  = listen_ant;
    end
  end

  function automatic logic [1:0] next_in_mask(logic [1:0] ant, logic [3:0] mask);
    for (int offset = 1; offset < 4; offset++) begin
      if (mask[2'(ant+2'(offset))]) return 2'(ant + 2'(offset));
    end
    return ant;
  endfunction

  task automatic test_agc();
    int steps_taken;
    int last_change;
    int limit;
    load_agc();
    check(agc_length > 0 && agc_length < MaxSamples && dc_checks > 0,
          "agc: scenario fits the testbench");
    reset_dut(3);
    @(posedge clk);
    mode = MODE_AGC;
    cfg     <= default_cfg();
    lane_en <= '0;
    agc_run <= 1'b1;
    agc_freeze_next = 1'b0;
    dc_track      <= 1'b0;
    write_en      <= 1'b0;
    listen_enable <= 1'b0;
    agc_prev_gain   = 64;
    agc_prev_ant    = '0;
    agc_restore_allowed = 1'b0;
    run_samples(0, agc_length);

    // against the loop model
    check(got_apply.size() == want_apply.size(), $sformatf(
          "agc: %0d gain changes, model %0d", got_apply.size(), want_apply.size()));
    foreach (got_apply[number]) begin
      if (number < want_apply.size()) begin
        check(
            got_apply[number] == want_apply[number] && got_gain[number] == want_gain[number] &&
              got_step_index[number] == want_step_index[number] &&
              got_step_db[number] == want_step_db[number],
            $sformatf(
            "agc: change %0d to %0d at %0d, model %0d at %0d",
            number,
            got_gain[number],
            got_apply[number],
            want_gain[number],
            want_apply[number]
            ));
      end
    end
    check(got_fault_at.size() == want_fault_at.size(), $sformatf(
          "agc: %0d faults, model %0d", got_fault_at.size(), want_fault_at.size()));
    foreach (got_fault_at[number]) begin
      if (number < want_fault_at.size()) begin
        check(
            got_fault_at[number] == want_fault_at[number] &&
              got_fault_ant[number] == want_fault_ant[number],
            $sformatf(
            "agc: fault %0d of antenna %0d after %0d, model %0d after %0d",
            number,
            got_fault_ant[number],
            got_fault_at[number],
            want_fault_ant[number],
            want_fault_at[number]
            ));
      end
    end

    // A 20 dB level step settles within four steps and five block periods
    foreach (agc_levels[level]) begin
      steps_taken = 0;
      last_change = agc_levels[level];
      limit       = agc_levels[level] + 1000;
      foreach (got_apply[number]) begin
        if (got_apply[number] >= agc_levels[level] && got_apply[number] < limit) begin
          steps_taken++;
          last_change = got_apply[number];
        end
      end
      check(
          steps_taken >= 2 && steps_taken <= 4 && last_change - agc_levels[level] <= 5 * BlockPeriod,
          $sformatf(
          "agc: level step at %0d took %0d steps, last after %0d samples",
          agc_levels[level],
          steps_taken,
          last_change - agc_levels[level]
          ));
      $display("agc: level step at %0d settled in %0d steps, %0d samples", agc_levels[level],
               steps_taken, last_change - agc_levels[level]);
    end
    check(!fault && listen_ant == agc_event_cfg[agc_event_cfg.size()-1].listen_ant,
          "agc: hold cleared and antenna loaded by PREROLL");
    check(
        rf_gain == agc_event_cfg[agc_event_cfg.size()-1].agc_max_gain && got_fault_at.size() != 0 &&
          got_fault_at[got_fault_at.size()-1] < agc_event_at[agc_event_at.size()-1],
        "agc: weak antenna at MAX_GAIN and at FLOOR is not dead");
    mode = MODE_IDLE;
  endtask

  // ===========================================================================
  // Sequence and summary
  // ===========================================================================
  initial begin
    int invariant_passed;
    cycle  = 0;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/unit/capture";
    mode            = MODE_IDLE;
    cfg             = default_cfg();
    preroll         = 1'b0;
    lane_en         = '0;
    dc_track        = 1'b0;
    agc_run         = 1'b0;
    agc_freeze      = 1'b0;
    agc_freeze_next = 1'b0;
    rf_valid        = 1'b0;
    rf_sample       = '0;
    sample_index    = '0;
    sleep           = 1'b0;
    write_en        = 1'b0;
    tb_listen_ant   = '0;
    search_valid    = '0;
    search_req      = '0;
    reader_valid    = 1'b0;
    reader_req      = '0;
    listen_clear    = 1'b0;
    listen_enable   = 1'b0;
    single_cond     = '0;
    single_in_valid = 1'b0;
    single_in       = '0;
    pair_cond       = '0;
    pair_in_valid   = 1'b0;
    pair_in         = '0;
    shared_cond     = '0;
    shared_in_valid = '0;
    shared_in       = '0;
    cap_requests_on = 1'b0;
    rst_n           = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_condition();
    test_condition_shared();
    test_capture();
    test_listen();
    test_agc();

    invariant_passed = 0;
    foreach (invariant_seen[name]) begin
      if (invariant_failures.exists(name)) begin
        failed++;
        $display("invariant failed %0d times: %s", invariant_failures[name], name);
      end else begin
        invariant_passed++;
      end
    end
    passed += invariant_passed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("acquisition front test failed");
    $finish;
  end

endmodule
