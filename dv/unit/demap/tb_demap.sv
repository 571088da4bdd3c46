// =============================================================================
// tb_demap.sv : equalizer, demapper and stream port testbench
// =============================================================================

module tb_demap;
  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int ReqFields = 32;
  localparam int Watchdog = 600_000;
  localparam int StallCycles = 7_000;
  localparam real AbsTolerance = 0.76;
  localparam real RelTolerance = 4.0e-5;
  localparam int BitsOf[4] = '{2, 4, 6, 8};

  // ---------------------------------------------------------------------------
  // Clock, reset and score
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  typedef longint req_row_t[ReqFields];

  typedef struct {
    real value_re;
    real value_im;
    int  weight;
    int  first;
    int  final_bin;
    int  freq;
    int  tag;
    int  index;
    int  mcs;
    int  scale;
    int  lost;
    int  last;
    int  start;
  } data_row_t;

  typedef struct {
    real value_re;
    real value_im;
    int  first;
    int  final_bin;
    int  freq;
    int  sign;
    int  lost;
  } pilot_row_t;

  typedef struct {
    int tag;
    int index;
    int mcs;
    int beats;
    int lost;
    int last;
    int start;
  } sym_row_t;

  req_row_t   requests  [$];
  data_row_t  data_rows [$];
  pilot_row_t pilot_rows[$];
  sym_row_t   sym_rows  [$];
  int         job_tags  [$];
  int         job_lost  [$];
  string      outdir;

  function automatic int open_file(string name);
    int handle;
    handle = $fopen({outdir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/%s", outdir, name);
    end
    return handle;
  endfunction

  task automatic load_vectors();
    int handle;
    int count;
    req_row_t row;
    data_row_t data;
    pilot_row_t pilot;
    sym_row_t sym;
    int tag;
    int lost;

    handle = open_file("eq_in.txt");
    forever begin
      for (int i = 0; i < ReqFields; i++) begin
        count = $fscanf(handle, "%d", row[i]);
      end
      if (count != 1) break;
      requests.push_back(row);
    end
    $fclose(handle);

    handle = open_file("exp_data.txt");
    while ($fscanf(
        handle,
        "%f %f %d %d %d %d %d %d %d %d %d %d %d",
        data.value_re,
        data.value_im,
        data.weight,
        data.first,
        data.final_bin,
        data.freq,
        data.tag,
        data.index,
        data.mcs,
        data.scale,
        data.lost,
        data.last,
        data.start
    ) == 13) begin
      data_rows.push_back(data);
    end
    $fclose(handle);

    handle = open_file("exp_pilot.txt");
    while ($fscanf(
        handle,
        "%f %f %d %d %d %d %d",
        pilot.value_re,
        pilot.value_im,
        pilot.first,
        pilot.final_bin,
        pilot.freq,
        pilot.sign,
        pilot.lost
    ) == 7) begin
      pilot_rows.push_back(pilot);
    end
    $fclose(handle);

    handle = open_file("exp_sym.txt");
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d %d",
        sym.tag,
        sym.index,
        sym.mcs,
        sym.beats,
        sym.lost,
        sym.last,
        sym.start
    ) == 7) begin
      sym_rows.push_back(sym);
    end
    $fclose(handle);

    handle = open_file("exp_job.txt");
    while ($fscanf(handle, "%d %d", tag, lost) == 2) begin
      job_tags.push_back(tag);
      job_lost.push_back(lost);
    end
    $fclose(handle);

    $display("loaded %0d requests, %0d data, %0d pilots, %0d symbols, %0d jobs", requests.size(),
             data_rows.size(), pilot_rows.size(), sym_rows.size(), job_tags.size());
  endtask

  function automatic pcn_eq_req_t build_request(req_row_t row);
    pcn_eq_req_t request;
    request = '0;
    for (int a = 0; a < NumAnt; a++) begin
      request.y[a].re = 16'(row[2*a]);
      request.y[a].im = 16'(row[2*a+1]);
      request.h[a].re = 16'(row[8+2*a]);
      request.h[a].im = 16'(row[8+2*a+1]);
    end
    request.csi                = 32'(row[16]);
    request.csi_ref            = 32'(row[17]);
    request.freq               = 11'(row[18]);
    request.pilot              = row[19][0];
    request.pilot_sign         = row[20][0];
    request.first              = row[21][0];
    request.final_bin          = row[22][0];
    request.start_sc           = 11'(row[23]);
    request.desc.ctx.tag       = 3'(row[24]);
    request.desc.ctx.mcs       = pcn_mcs_e'(row[25]);
    request.desc.ctx.nsym      = 10'(row[26]);
    request.desc.ctx.ant_mask  = 4'(row[27]);
    request.desc.ctx.llr_scale = 8'(row[28]);
    request.desc.index         = 10'(row[29]);
    request.desc.kind          = SYM_DATA;
    request.desc.last          = row[30][0];
    request.desc.lost          = row[31][0];
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Device chain
  // ---------------------------------------------------------------------------
  logic                 eq_valid;
  pcn_eq_req_t          eq_req;
  logic                 eq_ready;
  logic                 data_valid;
  pcn_eq_rsp_t          data;
  logic                 data_ready;
  logic                 pilot_valid;
  pcn_pilot_t           pilot;
  logic                 beat_valid;
  pcn_llr_beat_t        beat;
  logic                 beat_ready;
  logic                 tvalid;
  logic                 tready;
  logic          [63:0] tdata;
  logic          [ 7:0] tkeep;
  logic                 tlast;
  logic          [15:0] tuser;
  logic                 done_valid;
  pcn_job_done_t        done;
  logic                 empty;

  pcn_mrc u_mrc (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .eq_valid_i   (eq_valid),
    .eq_i         (eq_req),
    .eq_ready_o   (eq_ready),
    .data_valid_o (data_valid),
    .data_o       (data),
    .data_ready_i (data_ready),
    .pilot_valid_o(pilot_valid),
    .pilot_o      (pilot)
  );

  pcn_demap u_demap (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (data_valid),
    .in_i       (data),
    .in_ready_o (data_ready),
    .out_valid_o(beat_valid),
    .out_o      (beat),
    .out_ready_i(beat_ready)
  );

  pcn_llr_out u_llr_out (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .sleep_i         (1'b0),
    .in_valid_i      (beat_valid),
    .in_i            (beat),
    .in_ready_o      (beat_ready),
    .m_axis_tvalid_o (tvalid),
    .m_axis_tready_i (tready),
    .m_axis_tdata_o  (tdata),
    .m_axis_tkeep_o  (tkeep),
    .m_axis_tlast_o  (tlast),
    .m_axis_tuser_o  (tuser),
    .job_done_valid_o(done_valid),
    .job_done_o      (done),
    .empty_o         (empty)
  );

  // ---------------------------------------------------------------------------
  // Request driver with random gaps
  // ---------------------------------------------------------------------------
  int sent;
  int gap_left;
  int request_limit;

  function automatic int draw_gap();
    int pick;
    pick = int'($urandom_range(0, 99));
    if (pick < 70) return 0;
    if (pick < 92) return int'($urandom_range(1, 8));
    return int'($urandom_range(10, 60));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid <= 1'b0;
      eq_req   <= '0;
      sent     <= 0;
      gap_left <= 0;
    end else begin
      int sent_now;
      sent_now = sent + int'(eq_valid && eq_ready);
      if (!eq_valid || eq_ready) begin
        if (gap_left > 0) begin
          eq_valid <= 1'b0;
          gap_left <= gap_left - 1;
        end else if (sent_now < request_limit) begin
          eq_valid <= 1'b1;
          eq_req   <= build_request(requests[sent_now]);
          gap_left <= draw_gap();
        end else begin
          eq_valid <= 1'b0;
        end
      end
      sent <= sent_now;
    end
  end

  int last_accept;

  always @(posedge clk) begin
    if (rst_n && eq_valid && eq_ready) begin
      if (sent > 0) begin
        check(cycle - last_accept >= 4, "two requests taken within four cycles");
      end
      last_accept <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Sink with backpressure and long stalls
  // ---------------------------------------------------------------------------
  int transfers;
  int stall_left;
  int stall_points  [3] = '{400, 2600, 5200};
  int stall_next;
  bit buffer_filled;
  int hold_percent;
  localparam int HoldLevels[5] = '{10, 30, 72, 76, 85};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready       <= 1'b0;
      hold_percent <= 30;
      stall_left   <= 0;
    end else begin
      if (stall_next < 3 && transfers == stall_points[stall_next]) begin
        stall_left <= StallCycles;
        stall_next <= stall_next + 1;
        tready     <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left <= stall_left - 1;
        tready     <= 1'b0;
      end else begin
        tready <= $urandom_range(0, 99) >= hold_percent;
      end
      // Sink rates around the production rate make the RAM empty and refill often
      if (cycle % 1500 == 0) begin
        hold_percent <= HoldLevels[$urandom_range(0, 4)];
      end
      if (!beat_ready) begin
        buffer_filled <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference LLRs from the equalizer's own output
  // ---------------------------------------------------------------------------
  function automatic int reference_llr(int metric, int weight, int scale);
    longint numerator;
    longint magnitude;
    longint rounded;
    numerator = longint'(metric) * longint'(weight) * longint'(scale);
    magnitude = (numerator < 0) ? -numerator : numerator;
    rounded   = (2 * magnitude + 131072) / 262144;
    if (rounded > 31) rounded = 31;
    return (numerator < 0) ? -int'(rounded) : int'(rounded);
  endfunction

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [15:0] user;
  } exp_beat_t;

  exp_beat_t exp_beats   [$];
  int        pend_llr    [$];
  int        sym_beats;
  int        sym_seen;
  int        data_seen;
  int        pilot_seen;
  real       worst_error;

  function automatic void push_beat(int lanes, bit sym_first, data_row_t row);
    exp_beat_t expected;
    expected.data = '0;
    for (int lane = 0; lane < 8; lane++) begin
      if (lane < lanes) begin
        expected.data[lane*8+:8] = 8'(pend_llr.pop_front());
      end
    end
    expected.keep = 8'((9'd1 << lanes) - 9'd1);
    expected.last = row.last != 0 && row.final_bin != 0 && pend_llr.size() == 0;
    expected.user = {
      10'(row.start), row.lost[0], sym_first, sym_first && row.index == 1, 3'(row.tag)
    };
    exp_beats.push_back(expected);
  endfunction

  function automatic bit close_enough(real got, real expected);
    real error;
    real limit;
    error = (got > expected) ? got - expected : expected - got;
    limit = AbsTolerance + RelTolerance * ((expected < 0) ? -expected : expected);
    if (error > worst_error) worst_error = error;
    return error <= limit;
  endfunction

  always @(posedge clk) begin
    if (rst_n && data_valid && data_ready) begin
      if (data_seen >= data_rows.size()) begin
        check(1'b0, "equalizer sent more data subcarriers than expected");
      end else begin
        data_row_t row;
        int metrics[2][4];
        int bits;
        int llrs[$];
        row  = data_rows[data_seen];
        bits = BitsOf[row.mcs] / 2;
        check(
            data.freq == 11'(row.freq) && data.first == row.first[0] &&
              data.final_bin == row.final_bin[0] && data.start_sc == 11'(row.start) &&
              data.desc.ctx.tag == 3'(row.tag) && data.desc.index == 10'(row.index) &&
              data.desc.lost == row.lost[0] && data.desc.last == row.last[0],
            $sformatf(
            "data %0d: attributes (freq %0d first %0d final %0d)",
            data_seen,
            data.freq,
            data.first,
            data.final_bin
            ));
        if (!row.lost) begin
          check(int'(data.weight) == row.weight, $sformatf(
                "data %0d: weight %0d, expected %0d", data_seen, data.weight, row.weight));
          check(close_enough(real'(data.value.re), row.value_re) && close_enough(
                real'(data.value.im), row.value_im), $sformatf(
                "data %0d: value %0d %0d, expected %f %f",
                data_seen,
                data.value.re,
                data.value.im,
                row.value_re,
                row.value_im
                ));
        end

        // Metrics and LLRs, I bits then Q bits
        metrics[0][0] = int'(data.value.re);
        metrics[1][0] = int'(data.value.im);
        for (int axis = 0; axis < 2; axis++) begin
          for (int j = 1; j < bits; j++) begin
            int previous;
            previous = metrics[axis][j-1];
            metrics[axis][j] = ((previous < 0) ? -previous : previous) - (256 << (bits - j));
          end
          for (int j = 0; j < bits; j++) begin
            pend_llr.push_back(row.lost ? 0 : reference_llr(
                               metrics[axis][j], int'(data.weight), row.scale));
          end
        end

        if (row.first) begin
          sym_beats = 0;
        end
        while (pend_llr.size() >= 8 && !(row.final_bin && pend_llr.size() == 8)) begin
          push_beat(8, sym_beats == 0, row);
          sym_beats++;
        end
        if (row.final_bin) begin
          push_beat(pend_llr.size(), sym_beats == 0, row);
          sym_beats++;
          if (sym_seen < sym_rows.size()) begin
            check(
                sym_beats == sym_rows[sym_seen].beats, $sformatf(
                "symbol %0d: %0d beats, expected %0d", sym_seen, sym_beats, sym_rows[sym_seen].beats
                ));
          end
          sym_seen++;
        end
        data_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && pilot_valid) begin
      if (pilot_seen >= pilot_rows.size()) begin
        check(1'b0, "equalizer sent more pilots than expected");
      end else begin
        pilot_row_t row;
        row = pilot_rows[pilot_seen];
        check(
            pilot.freq == 11'(row.freq) && pilot.first == row.first[0] &&
              pilot.final_bin == row.final_bin[0] && pilot.pilot_sign == row.sign[0],
            $sformatf("pilot %0d: attributes", pilot_seen));
        if (!row.lost) begin
          check(close_enough(real'(pilot.value.re), row.value_re) && close_enough(
                real'(pilot.value.im), row.value_im), $sformatf(
                "pilot %0d: value %0d %0d, expected %f %f",
                pilot_seen,
                pilot.value.re,
                pilot.value.im,
                row.value_re,
                row.value_im
                ));
        end
        pilot_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream monitor
  // ---------------------------------------------------------------------------
  int jobs_done;

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      transfers <= transfers + 1;
      if (exp_beats.size() == 0) begin
        check(1'b0, "beat with no expected beat");
      end else begin
        exp_beat_t expected;
        expected = exp_beats.pop_front();
        check(
            tdata == expected.data && tkeep == expected.keep && tlast == expected.last &&
              tuser == expected.user,
            $sformatf(
            "beat %0d: data %h keep %h last %b user %h, expected %h %h %b %h",
            transfers,
            tdata,
            tkeep,
            tlast,
            tuser,
            expected.data,
            expected.keep,
            expected.last,
            expected.user
            ));
      end
    end
    if (rst_n && done_valid) begin
      check(tvalid && tready && tlast, "job done without a last beat transfer");
      if (jobs_done < job_tags.size()) begin
        check(int'(done.tag) == job_tags[jobs_done] && int'(done.lost) == job_lost[jobs_done],
              $sformatf("job done %0d: tag %0d lost %0d", jobs_done, done.tag, done.lost));
      end else begin
        check(1'b0, "more job completions than jobs");
      end
      jobs_done <= jobs_done + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    exp_beats.delete();
    pend_llr.delete();
    data_seen  = 0;
    pilot_seen = 0;
    sym_seen   = 0;
    sym_beats  = 0;
    jobs_done  = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    void'($urandom(7));
    stall_next    = 0;
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    transfers     = 0;
    jobs_done     = 0;
    data_seen     = 0;
    pilot_seen    = 0;
    sym_seen      = 0;
    sym_beats     = 0;
    worst_error   = 0.0;
    buffer_filled = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      outdir = ".";
    end
    load_vectors();
    check(requests.size() > 0 && data_rows.size() > 0 && pilot_rows.size() > 0 &&
          sym_rows.size() > 0 && job_tags.size() > 0, "vector files hold no rows");
    request_limit = requests.size();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    while (cycle < Watchdog && !(jobs_done == job_tags.size() && exp_beats.size() == 0 &&
                                 sent == requests.size() && empty)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    check(cycle < Watchdog, "watchdog expired");
    check(sent == requests.size(), $sformatf("%0d of %0d requests taken", sent, requests.size()));
    check(data_seen == data_rows.size(), $sformatf(
          "%0d of %0d data subcarriers", data_seen, data_rows.size()));
    check(pilot_seen == pilot_rows.size(), $sformatf(
          "%0d of %0d pilots", pilot_seen, pilot_rows.size()));
    check(sym_seen == sym_rows.size(), $sformatf("%0d of %0d symbols", sym_seen, sym_rows.size()));
    check(exp_beats.size() == 0, $sformatf("%0d expected beats never sent", exp_beats.size()));
    check(jobs_done == job_tags.size(), $sformatf("%0d of %0d jobs done", jobs_done,
                                                  job_tags.size()));
    check(buffer_filled, "skid buffer never filled under the long stalls");

    // Reset in mid-traffic, then the first job again from its start
    request_limit = 0;
    foreach (sym_rows[i]) begin
      if (sym_rows[i].tag == job_tags[0]) request_limit += NumUsed;
    end
    restart();
    repeat (3000) @(posedge clk);
    check(sent > 0 && sent < request_limit, $sformatf("reset lands in mid-traffic (%0d)", sent));
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      check(!tvalid && !done_valid && empty, "stream idle in reset");
    end
    restart();
    while (cycle < Watchdog && !(jobs_done == 1 && exp_beats.size() == 0 &&
                                 sent == request_limit && empty)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(cycle < Watchdog, "watchdog expired after the reset");
    check(jobs_done == 1 && data_seen == request_limit / NumUsed * NumData,
          "first job complete after the reset");
    check(exp_beats.size() == 0, "expected beats left after the reset");
    $display("worst value error %f LSB, %0d beats in %0d cycles", worst_error, transfers, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("demapper test failed");
    $finish;
  end

endmodule
