// =============================================================================
// tb_reader.sv : symbol reader and NCO against a capture port model
// =============================================================================

module tb_reader;
  import pcn_pkg::*;

  localparam int WatchdogCycles = 1_000_000;
  localparam int RspLatency = 6;
  localparam int MaxBursts = 14;
  localparam int MaxWindows = 16;
  localparam int WindowTransfers = FftSize * NumAnt;
  localparam int CondWords = ($bits(pcn_cond_t) + 31) / 32;
  localparam int ErrorPrintLimit = 20;
  localparam real Pi = 3.14159265358979323846;
  localparam real AngleTolerance = 1.0e-3;
  localparam real MagnitudeTolerance = 1.0e-3;
  localparam real NcoGain = 0.5;

  // How the burst after this one is presented while its last symbol waits
  typedef enum int {
    HOLD_NONE       = 0,  // no burst due, the next one comes after the flush
    HOLD_EARLY      = 1,  // offered while the last window is read
    HOLD_ARRIVES    = 2,  // due in time and offered before the limit
    HOLD_DUE_LATE   = 3,  // due only after the limit
    HOLD_FAILS      = 4,  // due in time, then the search fails
    HOLD_LATE_BURST = 5   // due in time but never offered before the limit
  } hold_mode_e;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n;
  logic                 burst_valid;
  pcn_burst_t           burst;
  logic                 burst_ready;
  logic                 next_due_valid;
  logic          [31:0] next_due;
  logic          [31:0] written_count;
  logic                 cap_req_valid;
  pcn_cap_req_t         cap_req;
  logic                 cap_req_ready;
  logic                 cap_rsp_valid;
  pcn_cond_rsp_t        cap_rsp;
  pcn_cond_t            cond;
  logic                 rd_valid;
  pcn_tsample_t         rd_sample;
  logic                 rd_ready;
  logic                 busy;
  logic                 flushing;
  logic                 lost_event;
  logic                 upd_valid;
  pcn_nco_upd_t         upd;
  logic                 nco_valid;
  pcn_tsample_t         nco_sample;
  logic                 nco_ready;

  pcn_reader u_reader (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .burst_valid_i   (burst_valid),
      .burst_i         (burst),
      .burst_ready_o   (burst_ready),
      .next_due_valid_i(next_due_valid),
      .next_due_i      (next_due),
      .written_count_i (written_count),
      .cap_req_valid_o (cap_req_valid),
      .cap_req_o       (cap_req),
      .cap_req_ready_i (cap_req_ready),
      .cap_rsp_valid_i (cap_rsp_valid),
      .cap_rsp_i       (cap_rsp),
      .cond_o          (cond),
      .out_valid_o     (rd_valid),
      .out_o           (rd_sample),
      .out_ready_i     (rd_ready),
      .busy_o          (busy),
      .flushing_o      (flushing),
      .lost_event_o    (lost_event)
  );

  pcn_nco u_nco (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (rd_valid),
      .in_i       (rd_sample),
      .in_ready_o (rd_ready),
      .upd_valid_i(upd_valid),
      .upd_i      (upd),
      .out_valid_o(nco_valid),
      .out_o      (nco_sample),
      .out_ready_i(nco_ready)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int               cycle;
  int               passed;
  int               failed;
  string            outdir;

  int               burst_count;
  int               tag_of          [MaxBursts];
  int               serial_of       [MaxBursts];
  int               lead_of         [MaxBursts];
  int               backoff_of      [MaxBursts];
  int               nsym_of         [MaxBursts];
  int               eps_of          [MaxBursts];
  int               hold_of         [MaxBursts];
  int               flush_of        [MaxBursts];
  logic      [31:0] next_block_at   [MaxBursts];
  int               hold_cycles_of  [MaxBursts];
  logic      [31:0] flush_by_of     [MaxBursts];
  logic      [31:0] hold_limit_of   [MaxBursts];
  logic      [31:0] due_of          [MaxBursts];
  int               stall_window_of [MaxBursts];
  int               stall_cycles_of [MaxBursts];
  logic      [31:0] upd_freq        [MaxBursts]    [MaxWindows];
  logic      [31:0] upd_phase       [MaxBursts]    [MaxWindows];
  int               upd_delay       [MaxBursts]    [MaxWindows];
  logic      [31:0] phi_of          [MaxBursts]    [MaxWindows];
  logic      [31:0] rate_of         [MaxBursts]    [MaxWindows];
  logic      [31:0] timing_of       [MaxBursts];
  pcn_cond_t        cond_of         [MaxBursts];
  int               upd_sent_cycle  [MaxBursts]    [MaxWindows];
  int               waits_of        [MaxBursts];
  int               lost_windows_of [MaxBursts];
  int               flagged_of      [MaxBursts];
  int               partial_of      [MaxBursts];
  int               rd_count_of     [MaxBursts];
  int               nco_count_of    [MaxBursts];
  bit               lost_sample     [int unsigned];
  int               lost_events;
  int               accepted;
  real              worst_angle;
  real              worst_magnitude;

  function automatic void expect_true(bit condition, string what);
    if (!condition) begin
      failed++;
      if (failed <= ErrorPrintLimit) $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  function automatic logic [31:0] window_start(int b, int m);
    return timing_of[b] - 32'(backoff_of[b]) + 32'(SymSamples * m);
  endfunction

  // Each sample encodes its time index and antenna. Samples with t[4] set lie
  // close to full scale, up to 46,300 long, where only the halving rotation
  // keeps the NCO output from saturating.
  localparam int NearFullScale = 14336;

  function automatic pcn_iq_t sample_value(logic [31:0] t, int a);
    int      re;
    int      im;
    pcn_iq_t value;
    re = 2048 + int'({t[11:0], 2'(a)});
    im = 2048 + int'({t[23:12], 2'(a)});
    if (t[4]) begin
      re += NearFullScale;
      im += NearFullScale;
    end
    if (t[1] ^ a[0]) re = -re;
    if (t[2] ^ a[1]) im = -im;
    value.re = 16'(re);
    value.im = 16'(im);
    return value;
  endfunction

  // The flush block is counted only when the hold model decided on one
  function automatic int blocks_of(int b);
    return nsym_of[b] + 1 + flush_of[b];
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset, sample count, slots
  // ---------------------------------------------------------------------------
  logic [2:0] frame_phase;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase   <= '0;
      written_count <= '0;
    end else begin
      frame_phase <= frame_phase + 1'b1;
      if (frame_phase[1:0] == 2'd3) written_count <= written_count + 1;
    end
  end

  assign cap_req_ready = rst_n && ((frame_phase == 3'd4) || (frame_phase == 3'd5));

  // ---------------------------------------------------------------------------
  // Capture port model
  // ---------------------------------------------------------------------------
  logic          pipe_valid[RspLatency];
  pcn_cond_rsp_t pipe_rsp  [RspLatency];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RspLatency; i++) pipe_valid[i] <= 1'b0;
    end else begin
      pcn_cond_rsp_t response;
      bit            lost;
      for (int i = RspLatency - 1; i > 0; i--) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_rsp[i]   <= pipe_rsp[i-1];
      end
      response       = '0;
      response.index = cap_req.index;
      lost           = (written_count - cap_req.index) > 32'(CaptureDepth);
      response.lost  = lost;
      for (int a = 0; a < NumAnt; a++) begin
        response.sample[a] = lost ? '0 : sample_value(cap_req.index, a);
        response.clip[a]   = 1'b0;
      end
      if (cap_req_valid && cap_req_ready && lost) lost_sample[cap_req.index] = 1'b1;
      pipe_valid[0] <= cap_req_valid && cap_req_ready;
      pipe_rsp[0]   <= response;
    end
  end

  assign cap_rsp_valid = pipe_valid[RspLatency-1];
  assign cap_rsp       = pipe_rsp[RspLatency-1];

  // ---------------------------------------------------------------------------
  // Request monitor
  // ---------------------------------------------------------------------------
  int req_burst;
  int req_window;
  int req_position;

  always @(posedge clk) begin
    if (rst_n && cap_req_valid && cap_req_ready) begin
      logic [31:0] start;
      logic [31:0] expected;
      start    = window_start(req_burst, req_window);
      expected = start + 32'(bit_reverse(BinWidth'(req_position)));
      expect_true(req_burst < accepted, "request before the burst was accepted");
      expect_true(cap_req.index == expected, $sformatf(
                  "request %0d, expected %0d (burst %0d window %0d position %0d)",
                  cap_req.index,
                  expected,
                  req_burst,
                  req_window,
                  req_position
                  ));
      expect_true($signed(written_count - cap_req.index) > 0, $sformatf(
                  "read of %0d with written count %0d", cap_req.index, written_count));
      expect_true($signed(written_count - (start + 32'(FftSize))) >= 0, $sformatf(
                  "window at %0d started with written count %0d", start, written_count));
      req_position++;
      if (req_position == FftSize) begin
        req_position = 0;
        req_window++;
        if (req_window > nsym_of[req_burst]) begin
          req_window = 0;
          req_burst++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence checks shared by the reader and NCO outputs
  // ---------------------------------------------------------------------------
  typedef struct {
    int b;
    int m;
    int p;
    int a;
    bit lost_before;
  } cursor_t;

  // Checks framing and descriptor and returns the time index, or sets flush
  function automatic void check_framing(input cursor_t c, input pcn_tsample_t s, input string where,
                                        output bit is_flush, output logic [31:0] t,
                                        output bit lost_now);
    logic [BinWidth-1:0] offset;
    offset   = bit_reverse(BinWidth'(c.p));
    is_flush = (c.m > nsym_of[c.b]);
    t        = window_start(c.b, c.m) + 32'(offset);
    lost_now = !is_flush && (c.lost_before || lost_sample.exists(t));
    expect_true(s.ant == 2'(c.a), $sformatf("%s: antenna %0d, expected %0d", where, s.ant, c.a));
    expect_true(s.offset == offset, $sformatf(
                "%s: offset %0d, expected %0d", where, s.offset, offset));
    expect_true(s.first == (c.p == 0 && c.a == 0), $sformatf("%s: first flag", where));
    expect_true(s.final_sample == (c.p == FftSize - 1 && c.a == NumAnt - 1), $sformatf(
                "%s: final flag", where));
    expect_true(s.desc.ctx.tag == TagWidth'(tag_of[c.b]), $sformatf("%s: tag", where));
    expect_true(s.desc.ctx.serial == SerialWidth'(serial_of[c.b]), $sformatf("%s: serial", where));
    expect_true(s.desc.ctx.nsym == NsymWidth'(nsym_of[c.b]), $sformatf("%s: nsym", where));
    if (is_flush) begin
      expect_true(s.desc.kind == SYM_FLUSH, $sformatf(
                  "%s: kind %0d, flush expected", where, s.desc.kind));
      expect_true(s.data == '0, $sformatf("%s: flush data not zero", where));
    end else begin
      expect_true(s.desc.kind == ((c.m == 0) ? SYM_TRAINING : SYM_DATA), $sformatf(
                  "%s: kind %0d in window %0d", where, s.desc.kind, c.m));
      expect_true(s.desc.index == NsymWidth'(c.m), $sformatf(
                  "%s: index %0d, expected %0d", where, s.desc.index, c.m));
      expect_true(s.desc.last == (c.m == nsym_of[c.b]), $sformatf("%s: last flag", where));
      expect_true(s.desc.lost == lost_now, $sformatf(
                  "%s: lost %0d, expected %0d (window %0d)", where, s.desc.lost, lost_now, c.m));
    end
  endfunction

  // After the last window the next block is either the flush block or, when
  // the flush was replaced, the next burst's training window
  function automatic void resolve(inout cursor_t c, input pcn_tsample_t s);
    if (c.m == nsym_of[c.b] + 1 && s.desc.kind != SYM_FLUSH) begin
      c.m           = 0;
      c.b++;
      c.lost_before = 1'b0;
    end
  endfunction

  // Advances a cursor; returns 1 when a window or flush block is complete
  function automatic bit advance(inout cursor_t c, input bit lost_now, output bit burst_done);
    bit window_done;
    burst_done  = 1'b0;
    window_done = 1'b0;
    if (c.a == NumAnt - 1) c.lost_before = lost_now;
    c.a++;
    if (c.a == NumAnt) begin
      c.a = 0;
      c.p++;
      if (c.p == FftSize) begin
        c.p           = 0;
        window_done   = 1'b1;
        c.lost_before = 1'b0;
        c.m++;
        if (c.m == nsym_of[c.b] + 2) begin
          c.m        = 0;
          burst_done = 1'b1;
          c.b++;
        end
      end
    end
    return window_done;
  endfunction

  // ---------------------------------------------------------------------------
  // Reader output monitor
  // ---------------------------------------------------------------------------
  cursor_t rd_cursor;
  bit      expect_lost_event;
  bit      expect_idle;

  always @(posedge clk) begin
    if (rst_n) begin
      expect_true(lost_event == expect_lost_event, "lost_event_o out of place");
      if (lost_event) lost_events++;
      if (expect_idle) expect_true(!busy, "busy after the last block");
      expect_true(burst_ready == !busy, "burst_ready_o while busy");
      expect_lost_event = 1'b0;
      expect_idle       = 1'b0;

      // Waits of the NCO for a missing update
      if (rd_valid && !rd_ready && rd_sample.first && rd_sample.desc.kind == SYM_DATA &&
          rd_sample.desc.index >= 4) begin
        waits_of[rd_cursor.b]++;
      end

      if (rd_valid && rd_ready) begin
        bit             is_flush;
        bit             lost_now;
        bit             burst_done;
        logic    [31:0] t;
        pcn_iq_t        value;
        if (rd_cursor.m == nsym_of[rd_cursor.b] + 1 && rd_sample.first) begin
          expect_true(flush_of[rd_cursor.b] == int'(rd_sample.desc.kind == SYM_FLUSH),
                      $sformatf("burst %0d: flush block %0s", rd_cursor.b,
                                flush_of[rd_cursor.b] ? "missing" : "not expected"));
        end
        resolve(rd_cursor, rd_sample);
        check_framing(rd_cursor, rd_sample, "reader", is_flush, t, lost_now);
        expect_true(busy, "reader output while not busy");
        expect_true(flushing == is_flush, "flushing_o does not match the block");
        expect_true(cond == cond_of[rd_cursor.b], "cond_o changed within the burst");
        if (!is_flush) begin
          value = lost_sample.exists(t) ? '0 : sample_value(t, rd_cursor.a);
          if (rd_cursor.lost_before && !lost_sample.exists(t) && rd_cursor.a == 0) begin
            partial_of[rd_cursor.b]++;
          end
          expect_true(rd_sample.data == value, $sformatf(
                      "reader data %h at t %0d antenna %0d, expected %h",
                      rd_sample.data,
                      t,
                      rd_cursor.a,
                      value
                      ));
          if (rd_sample.first && rd_cursor.m >= 4) begin
            expect_true(
                upd_sent_cycle[rd_cursor.b][rd_cursor.m] >= 0 &&
                        upd_sent_cycle[rd_cursor.b][rd_cursor.m] < cycle,
                $sformatf("window %0d entered the NCO before its update", rd_cursor.m));
          end
          if (rd_sample.final_sample && lost_now) begin
            expect_lost_event = 1'b1;
            lost_windows_of[rd_cursor.b]++;
            $display("burst %0d window %0d lost", rd_cursor.b, rd_cursor.m);
          end
        end
        rd_count_of[rd_cursor.b]++;
        void'(advance(rd_cursor, lost_now, burst_done));
        if (burst_done) expect_idle = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flush hold model
  // ---------------------------------------------------------------------------
  // After the last window of a burst the reader waits while the next burst is
  // due no later than flush_by, one block after the last transfer. A
  // one-symbol burst also stops waiting at sample T0 + 3,557 of its own. An
  // offered burst replaces the flush block, anything else starts it.
  localparam int OneSymbolReach = 3557;

  bit          hold_active;
  int          hold_burst;
  logic [31:0] hold_flush_by;
  int          flush_expected_at;
  int          holds_taken;
  int          holds_flushed;
  int          reaches_used;
  int          one_symbol_waits;

  function automatic bit later(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) > 0;
  endfunction

  function automatic int burst_of(pcn_tsample_t s);
    for (int b = 0; b < burst_count; b++) begin
      if (SerialWidth'(serial_of[b]) == s.desc.ctx.serial) return b;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_active       <= 1'b0;
      flush_expected_at <= -1;
    end else begin
      if (cycle == flush_expected_at) begin
        expect_true(rd_valid && rd_sample.first && rd_sample.desc.kind == SYM_FLUSH,
                    $sformatf("burst %0d: flush block not started", hold_burst));
      end

      if (hold_active) begin
        hold_cycles_of[hold_burst]++;
        expect_true(burst_ready, "burst refused while the flush is held");
        expect_true(!rd_valid, "reader output while the flush is held");
        expect_true(flushing, "flushing_o low while the flush is held");
        if (burst_valid) begin
          hold_active                <= 1'b0;
          flush_of[hold_burst]       = 0;
          next_block_at[hold_burst]  = written_count;
          holds_taken++;
          if (nsym_of[hold_burst] == 1) one_symbol_waits++;
        end else if (!(next_due_valid && !later(next_due, hold_flush_by)) ||
                     !later(hold_flush_by, written_count)) begin
          hold_active                <= 1'b0;
          flush_of[hold_burst]       = 1;
          next_block_at[hold_burst]  = written_count;
          flush_expected_at          <= cycle + 1;
          holds_flushed++;
        end
      end

      if (rd_valid && rd_ready && rd_sample.final_sample && rd_sample.desc.kind != SYM_FLUSH &&
          rd_sample.desc.index == NsymWidth'(nsym_of[burst_of(rd_sample)])) begin
        int          b;
        logic [31:0] reach;
        b                = burst_of(rd_sample);
        reach            = timing_of[b] + 32'(FftSize - 1 + OneSymbolReach);
        hold_active      <= 1'b1;
        hold_burst       <= b;
        flush_by_of[b]   = written_count + 32'(FftSize);
        if (nsym_of[b] == 1 && later(flush_by_of[b], reach)) begin
          hold_limit_of[b] = reach;
          reaches_used++;
        end else begin
          hold_limit_of[b] = flush_by_of[b];
        end
        hold_flush_by <= hold_limit_of[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NCO output monitor
  // ---------------------------------------------------------------------------
  cursor_t nco_cursor;
  int      upd_due    [$];
  int      upd_burst  [$];
  int      upd_window [$];

  always @(posedge clk) begin
    if (rst_n && nco_valid && nco_ready) begin
      bit             is_flush;
      bit             lost_now;
      bit             burst_done;
      logic    [31:0] t;
      pcn_iq_t        value;
      resolve(nco_cursor, nco_sample);
      check_framing(nco_cursor, nco_sample, "nco", is_flush, t, lost_now);
      if (!is_flush) begin
        value = lost_sample.exists(t) ? '0 : sample_value(t, nco_cursor.a);
        if (value == '0) begin
          expect_true(nco_sample.data == '0, "rotated zero is not zero");
        end else begin
          logic [31:0] phase;
          real         turns;
          real         expect_angle;
          real         angle_error;
          real         magnitude_error;
          phase = phi_of[nco_cursor.b][nco_cursor.m] +
                  rate_of[nco_cursor.b][nco_cursor.m] * 32'(bit_reverse(BinWidth'(nco_cursor.p)));
          turns = real'(phase) / 4294967296.0;
          expect_angle = $atan2(real'(value.im), real'(value.re)) + 2.0 * Pi * turns;
          angle_error = $atan2(real'(nco_sample.data.im), real'(nco_sample.data.re)) - expect_angle;
          angle_error = angle_error - 2.0 * Pi * $floor(angle_error / (2.0 * Pi) + 0.5);
          magnitude_error = $sqrt(real'(nco_sample.data.re) ** 2 + real'(nco_sample.data.im) ** 2) /
              ($sqrt(real'(value.re) ** 2 + real'(value.im) ** 2) * NcoGain) - 1.0;
          if (angle_error < 0.0) angle_error = -angle_error;
          if (magnitude_error < 0.0) magnitude_error = -magnitude_error;
          if (angle_error > worst_angle) worst_angle = angle_error;
          if (magnitude_error > worst_magnitude) worst_magnitude = magnitude_error;
          expect_true(angle_error <= AngleTolerance && magnitude_error <= MagnitudeTolerance,
                      $sformatf(
                      "nco burst %0d window %0d offset %0d: angle error %g, magnitude %g",
                      nco_cursor.b,
                      nco_cursor.m,
                      nco_sample.offset,
                      angle_error,
                      magnitude_error
                      ));
        end
        if (nco_sample.final_sample && nco_sample.desc.lost) flagged_of[nco_cursor.b]++;

        // The loop measures a data symbol once it has left the NCO
        if (nco_sample.final_sample && nco_cursor.m >= 1) begin
          upd_due.push_back(cycle + upd_delay[nco_cursor.b][nco_cursor.m]);
          upd_burst.push_back(nco_cursor.b);
          upd_window.push_back(nco_cursor.m);
        end
      end
      nco_count_of[nco_cursor.b]++;
      void'(advance(nco_cursor, lost_now, burst_done));
    end
  end

  // ---------------------------------------------------------------------------
  // Loop update driver
  // ---------------------------------------------------------------------------
  bit decoy_next;
  int decoy_burst;
  int decoy_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid  <= 1'b0;
      upd        <= '0;
      decoy_next <= 1'b0;
    end else begin
      upd_valid <= 1'b0;
      if (decoy_next) begin
        // Same window, another serial: must be ignored
        upd_valid       <= 1'b1;
        upd.serial      <= SerialWidth'(serial_of[decoy_burst] + 8);
        upd.apply_index <= NsymWidth'(decoy_index);
        upd.freq        <= $urandom;
        upd.phase       <= $urandom;
        decoy_next      <= 1'b0;
      end else if (upd_due.size() > 0 && upd_due[0] <= cycle) begin
        int b;
        int m;
        b = upd_burst.pop_front();
        m = upd_window.pop_front();
        void'(upd_due.pop_front());
        upd_valid       <= 1'b1;
        upd.serial      <= SerialWidth'(serial_of[b]);
        upd.apply_index <= NsymWidth'(m + 3);
        upd.freq        <= upd_freq[b][m];
        upd.phase       <= upd_phase[b][m];
        if (m + 3 < MaxWindows) upd_sent_cycle[b][m+3] = cycle;
        decoy_next  <= (m % 2 == 1);
        decoy_burst <= b;
        decoy_index <= m + 3;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output stalls
  // ---------------------------------------------------------------------------
  int stall_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_ready  <= 1'b0;
      stall_left <= 0;
    end else begin
      int b;
      b = nco_cursor.b;
      if (stall_left == 0 && nco_valid && nco_ready && nco_sample.first && b < burst_count &&
          int'(nco_sample.desc.index) == stall_window_of[b] && nco_sample.desc.kind != SYM_FLUSH &&
          nco_cursor.m == stall_window_of[b]) begin
        stall_left <= stall_cycles_of[b];
        nco_ready  <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left <= stall_left - 1;
        nco_ready  <= (stall_left == 1);
      end else begin
        nco_ready <= ($urandom_range(99) < 85);
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Next burst due
  // ---------------------------------------------------------------------------
  // An offered burst is due at once, as in the sequencer's hand-over state
  bit          due_valid;
  logic [31:0] due_at;

  assign next_due_valid = burst_valid || due_valid;
  assign next_due       = burst_valid ? written_count : due_at;

  task automatic wait_idle(int b);
    while (!(rd_cursor.b == b && !busy && !flushing)) @(posedge clk);
  endtask

  // Presents burst b the way the hold mode of burst b - 1 asks for
  task automatic present(int b);
    int          previous;
    logic [31:0] due;
    previous = b - 1;
    if (hold_of[previous] == HOLD_NONE) begin
      wait_idle(b);
      return;
    end
    while (!(rd_cursor.b == previous && rd_cursor.m == nsym_of[previous])) @(posedge clk);
    if (hold_of[previous] == HOLD_EARLY) return;

    // The last window is being read, so the hold starts within about one
    // block and lasts one more
    if (hold_of[previous] == HOLD_DUE_LATE) begin
      due = written_count + 32'(3 * FftSize);
    end else begin
      due = written_count + 32'(1900);
    end
    due_valid      <= 1'b1;
    due_at         <= due;
    due_of[previous] = due;

    case (hold_of[previous])
      HOLD_ARRIVES: begin
        while (later(due - 32'(20), written_count) && !(rd_cursor.b == b && !busy)) @(posedge clk);
      end
      HOLD_FAILS: begin
        while (!hold_active && !(rd_cursor.b == b && !busy)) @(posedge clk);
        repeat (300) @(posedge clk);
        due_valid <= 1'b0;
        wait_idle(b);
      end
      default: wait_idle(b);
    endcase
    due_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  initial begin
    int fd;
    int code;
    int apply_index;
    int freq;
    int step;
    int delay;
    int phi;
    int rate;
    bit file_ok;
    logic [32*CondWords-1:0] cond_random;

    cycle           = 0;
    passed          = 0;
    failed          = 0;
    lost_events     = 0;
    accepted        = 0;
    req_burst       = 0;
    req_window      = 0;
    req_position    = 0;
    worst_angle     = 0.0;
    worst_magnitude = 0.0;
    holds_taken     = 0;
    holds_flushed   = 0;
    reaches_used    = 0;
    one_symbol_waits = 0;
    rd_cursor       = '{default: 0};
    nco_cursor      = '{default: 0};
    process::self().srandom(11);
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/reader";

    fd = $fopen({outdir, "/bursts.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/bursts.txt", outdir);
      $finish;
    end
    file_ok = $fscanf(fd, "%d\n", burst_count) == 1;
    if (!file_ok || burst_count > MaxBursts) burst_count = 0;
    for (int b = 0; b < burst_count; b++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d\n", tag_of[b], serial_of[b], lead_of[b],
                     backoff_of[b], nsym_of[b], eps_of[b], hold_of[b], stall_window_of[b],
                     stall_cycles_of[b]);
      if (code != 9 || nsym_of[b] >= MaxWindows) begin
        file_ok = 1'b0;
        burst_count = b;
        break;
      end
      for (int m = 1; m <= nsym_of[b]; m++) begin
        if ($fscanf(fd, "%d %d %d %d\n", apply_index, freq, step, delay) != 4) file_ok = 1'b0;
        upd_freq[b][m] = 32'(freq);
        upd_phase[b][m] = 32'(step);
        upd_delay[b][m] = delay;
      end
      for (int m = 0; m <= nsym_of[b]; m++) begin
        if ($fscanf(fd, "%d %d\n", phi, rate) != 2) file_ok = 1'b0;
        phi_of[b][m] = 32'(phi);
        rate_of[b][m] = 32'(rate);
      end
      for (int m = 0; m < MaxWindows; m++) upd_sent_cycle[b][m] = -1;
      waits_of[b]        = 0;
      flush_of[b]        = -1;
      hold_cycles_of[b]  = 0;
      next_block_at[b]   = '0;
      lost_windows_of[b] = 0;
      flagged_of[b]      = 0;
      partial_of[b]      = 0;
      rd_count_of[b]     = 0;
      nco_count_of[b]    = 0;
    end
    $fclose(fd);
    check(file_ok && burst_count > 0, "burst file");

    burst_valid   = 1'b0;
    burst         = '0;
    due_valid     = 1'b0;
    due_at        = '0;
    rst_n         = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Let the buffer fill before the first burst
    repeat (4 * 3000) @(posedge clk);

    for (int b = 0; b < burst_count; b++) begin
      if (b > 0) present(b);
      timing_of[b] = written_count + 32'(lead_of[b]);
      for (int word = 0; word < CondWords; word++) cond_random[32*word+:32] = $urandom;
      cond_of[b] = cond_random[$bits(pcn_cond_t)-1:0];
      burst_valid        <= 1'b1;
      burst              <= '0;
      burst.timing_index <= timing_of[b];
      burst.cond         <= cond_of[b];
      burst.ctx.tag      <= TagWidth'(tag_of[b]);
      burst.ctx.serial   <= SerialWidth'(serial_of[b]);
      burst.ctx.nsym     <= NsymWidth'(nsym_of[b]);
      burst.ctx.backoff  <= 8'(backoff_of[b]);
      burst.ctx.eps_applied <= FracWidth'(eps_of[b]);
      burst.ctx.ant_mask <= 4'hF;
      burst.ctx.mcs      <= MCS_QAM256;
      @(posedge clk);
      while (!burst_ready) begin
        expect_true(busy, "burst refused while idle");
        @(posedge clk);
      end
      burst_valid   <= 1'b0;
      accepted++;
    end

    // Drain
    while (nco_cursor.b < burst_count || upd_due.size() > 0) @(posedge clk);
    repeat (200) @(posedge clk);

    // Per-burst results
    for (int b = 0; b < burst_count; b++) begin
      check(rd_count_of[b] == blocks_of(b) * WindowTransfers, $sformatf(
            "burst %0d: %0d reader transfers, expected %0d", b, rd_count_of[b],
            blocks_of(b) * WindowTransfers));
      check(nco_count_of[b] == blocks_of(b) * WindowTransfers, $sformatf(
            "burst %0d: %0d NCO transfers", b, nco_count_of[b]));
      check(flagged_of[b] == lost_windows_of[b], $sformatf(
            "burst %0d: %0d windows flagged lost at the NCO, %0d lost",
            b,
            flagged_of[b],
            lost_windows_of[b]
            ));
      if (stall_window_of[b] >= 0 && stall_cycles_of[b] < 4 * CaptureDepth) begin
        check(partial_of[b] > 0, $sformatf("burst %0d: no sample read after a loss", b));
      end
      if (stall_window_of[b] >= 0) begin
        check(lost_windows_of[b] > 0, $sformatf("burst %0d: the long stall lost no symbol", b));
      end else begin
        check(lost_windows_of[b] == 0, $sformatf(
              "burst %0d: %0d symbols lost without a stall", b, lost_windows_of[b]));
      end

      // Flush or hand-over after the last symbol
      case (hold_of[b])
        HOLD_EARLY: begin
          check(flush_of[b] == 0, $sformatf("burst %0d: flushed though the next burst came", b));
        end
        HOLD_ARRIVES: begin
          if (!later(due_of[b], hold_limit_of[b])) begin
            check(flush_of[b] == 0 && hold_cycles_of[b] > 100, $sformatf(
                  "burst %0d: no hold for a burst due in time", b));
          end else begin
            check(flush_of[b] == 1 && hold_cycles_of[b] == 1, $sformatf(
                  "burst %0d: held %0d cycles for a burst due after the limit", b,
                  hold_cycles_of[b]));
          end
        end
        HOLD_DUE_LATE, HOLD_NONE: begin
          check(flush_of[b] == 1 && hold_cycles_of[b] == 1, $sformatf(
                "burst %0d: held %0d cycles for nothing", b, hold_cycles_of[b]));
        end
        HOLD_FAILS: begin
          check(flush_of[b] == 1 && hold_cycles_of[b] >= 300 && hold_cycles_of[b] < 400,
                $sformatf("burst %0d: held %0d cycles for a failing search", b,
                          hold_cycles_of[b]));
        end
        HOLD_LATE_BURST: begin
          check(flush_of[b] == 1 && next_block_at[b] == hold_limit_of[b], $sformatf(
                "burst %0d: flush at %0d, hold limit %0d", b, next_block_at[b],
                hold_limit_of[b]));
        end
        default: ;
      endcase
      $display("burst %0d: nsym %0d, lost windows %0d, NCO waits %0d cycles, hold %0d cycles, %0s",
               b, nsym_of[b], lost_windows_of[b], waits_of[b], hold_cycles_of[b],
               flush_of[b] == 1 ? "flushed" : "next training behind");
      $display("burst %0d: after timing_index, one block %0d, hold limit %0d, due %0d samples",
               b, int'(flush_by_of[b] - timing_of[b]), int'(hold_limit_of[b] - timing_of[b]),
               int'(due_of[b] - timing_of[b]));
    end
    check(holds_taken >= 3 && holds_flushed >= 4, $sformatf(
          "%0d holds ended by a burst, %0d by a flush", holds_taken, holds_flushed));
    check(one_symbol_waits >= 2 && reaches_used >= 3, $sformatf(
          "%0d one-symbol bursts waited, %0d holds limited by the reach", one_symbol_waits,
          reaches_used));
    check(waits_of[1] > 0 && waits_of[4] > 0, "the NCO never waited for a late update");
    check(lost_events == lost_windows_of.sum(), $sformatf("%0d lost events", lost_events));
    check(req_burst == burst_count, $sformatf("requests of %0d bursts", req_burst));
    $display("worst rotation error: %g rad, magnitude %g", worst_angle, worst_magnitude);
    $display("%0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_reader failed");
    $finish;
  end

endmodule
