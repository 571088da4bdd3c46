// =============================================================================
// tb_fine.sv : fine timing engine against the exact reference
// =============================================================================

module tb_fine;

  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int NumPorts = 4;
  localparam int RspLatency = 7;
  localparam int MaxSamples = 2048;
  localparam int BudgetCycles = 3650;
  // worst search of the architecture specification, at the default latency
  localparam int StatedCycles = 3561;
  localparam int SearchTimeout = 40_000;
  localparam int WatchdogCycles = 2_000_000;
  localparam real EpsTolerance = 1.0;
  localparam int PortSlot[NumPorts] = '{2, 3, 6, 7};

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  int rsp_latency;
  string outdir;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic                               req_valid;
  pcn_search_req_t                    req;
  logic                               req_ready;
  logic                               abort;
  logic                               rsp_valid;
  pcn_search_rsp_t                    rsp;
  logic               [TimeWidth-1:0] written_count;
  logic               [ NumPorts-1:0] cap_req_valid;
  pcn_cap_req_t       [ NumPorts-1:0] cap_req;
  logic               [ NumPorts-1:0] cap_req_ready;
  logic               [ NumPorts-1:0] cap_rsp_valid;
  pcn_cond_pair_rsp_t [ NumPorts-1:0] cap_rsp;
  logic                               busy;

  pcn_fine_sync #(
      .req_t(pcn_search_req_t),
      .rsp_t(pcn_search_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .abort_i        (abort),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .written_count_i(written_count),
      .cap_req_valid_o(cap_req_valid),
      .cap_req_o      (cap_req),
      .cap_req_ready_i(cap_req_ready),
      .cap_rsp_valid_i(cap_rsp_valid),
      .cap_rsp_i      (cap_rsp),
      .busy_o         (busy)
  );

  // ---------------------------------------------------------------------------
  // Capture buffer model
  // ---------------------------------------------------------------------------
  logic signed [         15:0] mem_re        [    NumAnt] [MaxSamples];
  logic signed [         15:0] mem_im        [    NumAnt] [MaxSamples];
  logic        [   NumAnt-1:0] mem_clip      [MaxSamples];
  logic        [TimeWidth-1:0] mem_base;
  int                          mem_length;
  int                          written_local;
  int                          written_start;
  int                          written_loads;
  int                          written_seen;
  int                          written_limit;
  int                          lost_local;
  bit                          ramp;
  logic        [          2:0] phase;
  int                          bad_requests;

  typedef struct {
    int                 due;
    pcn_cond_pair_rsp_t data;
  } pending_t;

  pending_t pending[NumPorts][$];

  assign written_count = mem_base + TimeWidth'(written_local);

  for (genvar port = 0; port < NumPorts; port++) begin : g_ready
    assign cap_req_ready[port] = phase == 3'(PortSlot[port]);
  end

  function automatic pcn_cond_pair_rsp_t read_pair(logic [TimeWidth-1:0] index);
    pcn_cond_pair_rsp_t result;
    int                 local_index;
    result       = '0;
    result.index = index;
    for (int half = 0; half < 2; half++) begin
      local_index = int'(index - mem_base) + half;
      for (int ant = 0; ant < NumAnt; ant++) begin
        result.sample[half][ant].re = mem_re[ant][local_index];
        result.sample[half][ant].im = mem_im[ant][local_index];
        result.clip[half][ant]      = mem_clip[local_index][ant];
      end
    end
    result.lost = int'(index - mem_base) == lost_local;
    return result;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= '0;
      cap_rsp_valid <= '0;
      written_local <= 0;
      written_seen  <= 0;
      for (int port = 0; port < NumPorts; port++) pending[port].delete();
    end else begin
      phase <= phase + 1'b1;
      if (written_seen != written_loads) begin
        written_seen  <= written_loads;
        written_local <= written_start;
      end else if (ramp && phase == 3'd7 && written_local < written_limit) begin
        written_local <= written_local + 2;
      end

      for (int port = 0; port < NumPorts; port++) begin
        if (cap_req_valid[port] && cap_req_ready[port]) begin
          logic     [TimeWidth-1:0] offset;
          logic     [TimeWidth-1:0] margin;
          pending_t                 entry;
          offset = cap_req[port].index - mem_base;
          margin = written_count - cap_req[port].index - 2;
          if (cap_req[port].index[0] || margin[TimeWidth-1]
              || offset >= TimeWidth'(mem_length - 1)) begin
            bad_requests++;
            $error("port %0d request %h outside the written samples (written %h)", port,
                   cap_req[port].index, written_count);
          end else begin
            entry.due  = cycle + rsp_latency;
            entry.data = read_pair(cap_req[port].index);
            pending[port].push_back(entry);
          end
        end
        cap_rsp_valid[port] <= 1'b0;
        if (pending[port].size() != 0 && pending[port][0].due <= cycle + 1) begin
          cap_rsp_valid[port] <= 1'b1;
          cap_rsp[port]       <= pending[port][0].data;
          void'(pending[port].pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response monitor
  // ---------------------------------------------------------------------------
  int responses;
  int capture_transfers;
  int aborts;
  int aborts_pending;

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      responses++;
    end
  end

  // Capture transfers, and aborts that meet a request the buffer has not taken
  always @(posedge clk) begin
    if (rst_n) begin
      capture_transfers += $countones(cap_req_valid & cap_req_ready);
      if (abort) begin
        aborts++;
        if (|(cap_req_valid & ~cap_req_ready)) aborts_pending++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    int    cases_fd;
    int    sample_fd;
    int    case_count;
    int    index;
    int    centre;
    int    win;
    int    mask;
    int    thresh;
    int    dead_shift;
    int    sat_limit;
    int    contrast;
    int    base;
    int    length;
    int    written;
    int    abort_after;
    int    transfers;
    int    step_valid;
    longint step_index;
    int    overdrive_valid;
    longint overdrive_index;
    int    lost_at;
    int    exp_timing;
    int    exp_pass;
    int    exp_lost;
    int    exp_metric;
    int    exp_power[NumAnt];
    int    exp_clip[NumAnt];
    int    exp_dead;
    int    exp_sat;
    int    exp_fft_exp;
    int    gamma_re;
    int    gamma_im;
    int    cp_clip;
    int    listen_ant;
    int    cp_weight;
    int    cp_limit;
    int    exp_applied;
    int    exp_cp_used;
    int    backoff;
    int    job_mask;
    int    exp_cleared;
    int    cp_cases;
    real   exp_eps;
    string name;
    int    start_cycle;
    int    cycles;
    int    worst_budget;
    real   worst_eps;
    real   eps_error;
    int    values[9];

    cycle         = 0;
    passed        = 0;
    failed        = 0;
    responses     = 0;
    capture_transfers = 0;
    aborts            = 0;
    aborts_pending    = 0;
    bad_requests  = 0;
    worst_budget  = 0;
    worst_eps     = 0.0;
    cp_cases      = 0;
    req_valid     = 1'b0;
    req           = '0;
    abort         = 1'b0;
    mem_base      = '0;
    mem_length    = 0;
    written_start = 0;
    written_loads = 0;
    written_limit = 0;
    lost_local    = -1;
    ramp          = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/fine";
    if (!$value$plusargs("latency=%d", rsp_latency)) rsp_latency = RspLatency;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    check(!busy && req_ready && !rsp_valid && cap_req_valid == '0, "idle after reset");

    cases_fd = $fopen({outdir, "/cases.txt"}, "r");
    if (cases_fd == 0) begin
      check(1'b0, {"cannot open ", outdir, "/cases.txt"});
      case_count = 0;
    end else begin
      if ($fscanf(cases_fd, "%d", case_count) != 1) case_count = 0;
      check(case_count > 0, "cases.txt holds no case");
    end

    for (int case_index = 0; case_index < case_count; case_index++) begin
      if ($fscanf(
              cases_fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              index,
              centre,
              win,
              mask,
              thresh,
              dead_shift,
              sat_limit,
              contrast,
              base,
              length,
              written,
              abort_after,
              step_valid,
              step_index,
              overdrive_valid,
              overdrive_index,
              lost_at,
              exp_timing,
              exp_pass,
              exp_lost,
              exp_metric
          ) != 21) begin
        check(1'b0, "short case line");
        break;
      end
      if ($fscanf(
              cases_fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %f %s",
              exp_power[0],
              exp_power[1],
              exp_power[2],
              exp_power[3],
              exp_clip[0],
              exp_clip[1],
              exp_clip[2],
              exp_clip[3],
              exp_dead,
              exp_sat,
              exp_fft_exp,
              gamma_re,
              gamma_im,
              cp_clip,
              listen_ant,
              cp_weight,
              cp_limit,
              exp_applied,
              exp_cp_used,
              backoff,
              job_mask,
              exp_cleared,
              exp_eps,
              name
          ) != 24) begin
        check(1'b0, "short case line");
        break;
      end

      // wait for the engine, then load the case
      while (!req_ready) @(posedge clk);
      sample_fd = $fopen($sformatf("%s/samples_%0d.txt", outdir, index), "r");
      if (sample_fd == 0 || length > MaxSamples) begin
        check(1'b0, $sformatf("cannot load samples of case %0d", index));
        continue;
      end
      for (int i = 0; i < length; i++) begin
        if ($fscanf(
                sample_fd,
                "%d %d %d %d %d %d %d %d %d",
                values[0],
                values[1],
                values[2],
                values[3],
                values[4],
                values[5],
                values[6],
                values[7],
                values[8]
            ) != 9) begin
          check(1'b0, $sformatf("samples_%0d.txt ends at line %0d", index, i + 1));
          break;
        end
        for (int ant = 0; ant < NumAnt; ant++) begin
          mem_re[ant][i] = 16'(values[2*ant]);
          mem_im[ant][i] = 16'(values[2*ant+1]);
        end
        mem_clip[i] = 4'(values[8]);
      end
      $fclose(sample_fd);

      @(posedge clk);
      mem_base <= TimeWidth'(base);
      mem_length    = length;
      lost_local    = lost_at;
      written_start = written;
      written_loads++;
      written_limit = length;
      ramp          = written < length;
      repeat (2) @(posedge clk);

      // request
      req_valid           <= 1'b1;
      req.centre          <= TimeWidth'(centre);
      req.search_win      <= 7'(win);
      req.ant_mask        <= 4'(mask);
      req.fine_thresh     <= 16'(thresh);
      req.dead_shift      <= 4'(dead_shift);
      req.sat_clip_limit  <= ClipWidth'(sat_limit);
      req.contrast        <= 4'(contrast);
      req.step_valid      <= step_valid[0];
      req.step_index      <= TimeWidth'(step_index);
      req.overdrive_valid <= overdrive_valid[0];
      req.overdrive_index <= TimeWidth'(overdrive_index);
      req.gamma_re        <= GammaWidth'(gamma_re);
      req.gamma_im        <= GammaWidth'(gamma_im);
      req.cp_clip         <= cp_clip[0];
      req.listen_ant      <= 2'(listen_ant);
      req.cp_weight       <= 5'(cp_weight);
      req.cp_limit        <= 8'(cp_limit);
      req.backoff         <= 8'(backoff);
      req.job_ant_mask    <= 4'(job_mask);
      @(posedge clk);
      while (!req_ready) @(posedge clk);
      start_cycle = cycle;
      req_valid <= 1'b0;
      responses = 0;

      if (abort_after != 0) begin
        repeat (abort_after) @(posedge clk);
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        @(negedge clk);
        check(cap_req_valid == '0, $sformatf("%s: capture request held after abort", name));
        transfers = capture_transfers;
        repeat (400) @(posedge clk);
        check(capture_transfers == transfers, $sformatf(
              "%s: %0d capture transfers after abort", name, capture_transfers - transfers));
        check(responses == 0, $sformatf("%s: response after abort", name));
        check(!busy && req_ready, $sformatf("%s: engine idle after abort", name));
        continue;
      end

      while (!rsp_valid && cycle - start_cycle < SearchTimeout) @(posedge clk);
      cycles = cycle - start_cycle;
      if (!rsp_valid) begin
        check(1'b0, $sformatf("%s: no response", name));
        continue;
      end

      eps_error = real'(rsp.eps_frac) - exp_eps;
      while (eps_error > 32768.0) eps_error -= 65536.0;
      while (eps_error < -32768.0) eps_error += 65536.0;
      eps_error = (eps_error < 0.0) ? -eps_error : eps_error;
      if (eps_error > worst_eps) worst_eps = eps_error;

      check(rsp.timing_index == TimeWidth'(exp_timing), $sformatf(
            "%s: timing %h, expected %h", name, rsp.timing_index, exp_timing));
      check(rsp.pass == exp_pass[0], $sformatf(
            "%s: pass %0d, expected %0d", name, rsp.pass, exp_pass));
      check(rsp.lost == exp_lost[0], $sformatf(
            "%s: lost %0d, expected %0d", name, rsp.lost, exp_lost));
      check(rsp.metric_peak == 16'(exp_metric), $sformatf(
            "%s: metric %0d, expected %0d", name, rsp.metric_peak, exp_metric));
      for (int ant = 0; ant < NumAnt; ant++) begin
        check(rsp.power[ant] == 16'(exp_power[ant]), $sformatf(
              "%s: power %0d is %0d, expected %0d", name, ant, rsp.power[ant], exp_power[ant]));
        check(rsp.clip_count[ant] == ClipWidth'(exp_clip[ant]), $sformatf(
              "%s: clips %0d is %0d, expected %0d", name, ant, rsp.clip_count[ant], exp_clip[ant]));
      end
      check(rsp.dead_mask == 4'(exp_dead), $sformatf(
            "%s: dead %b, expected %b", name, rsp.dead_mask, 4'(exp_dead)));
      check(rsp.sat_mask == 4'(exp_sat), $sformatf(
            "%s: saturated %b, expected %b", name, rsp.sat_mask, 4'(exp_sat)));
      check(rsp.mask_cleared === exp_cleared[0], $sformatf(
            "%s: mask cleared %b, expected %0d", name, rsp.mask_cleared, exp_cleared));
      // fft_exp is free when no antenna is left in the burst mask
      if (exp_fft_exp >= 0) begin
        check(rsp.fft_exp == 4'(exp_fft_exp), $sformatf(
              "%s: fft_exp %0d, expected %0d", name, rsp.fft_exp, exp_fft_exp));
      end
      check(eps_error <= EpsTolerance, $sformatf(
            "%s: eps %0d, expected %.2f", name, rsp.eps_frac, exp_eps));
      check(rsp.eps_applied == FracWidth'(exp_applied), $sformatf(
            "%s: eps_applied %0d, expected %0d", name, rsp.eps_applied, exp_applied));
      check(rsp.cp_used == exp_cp_used[0], $sformatf(
            "%s: cp_used %0d, expected %0d", name, rsp.cp_used, exp_cp_used));
      if (exp_cp_used != 0) cp_cases++;
      if (!ramp && win == SearchCandidates) begin
        if (cycles > worst_budget) worst_budget = cycles;
        check(cycles <= BudgetCycles, $sformatf(
              "%s: %0d cycles, budget %0d", name, cycles, BudgetCycles));
      end
      $display(
          "case %2d %s win %2d: %0d cycles, timing %h, metric %0d, eps %0d (%.2f), applied %0d%s",
          index, name, win, cycles, rsp.timing_index, rsp.metric_peak, rsp.eps_frac, exp_eps,
          rsp.eps_applied, rsp.cp_used ? " with the cyclic prefix" : "");

      @(posedge clk);
      check(responses == 1, $sformatf("%s: %0d responses", name, responses));
    end

    repeat (20) @(posedge clk);
    check(bad_requests == 0, "requests outside the written samples");
    check(!busy, "idle at the end");
    $display("search cycles with SEARCH_WIN = 64 and all samples written: worst %0d", worst_budget);
    if (rsp_latency == RspLatency) begin
      check(worst_budget > 0 && worst_budget <= StatedCycles, $sformatf(
            "worst search %0d cycles, stated %0d", worst_budget, StatedCycles));
    end
    $display("worst eps error %.3f LSB", worst_eps);
    $display("%0d cases applied the cyclic-prefix estimate", cp_cases);
    check(cp_cases > 0, "no case applied the cyclic-prefix estimate");
    $display("%0d aborts, %0d of them with a capture request not yet taken", aborts, aborts_pending);
    check(aborts_pending > 0, "no abort met a capture request not yet taken");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("fine timing test failed");
    $finish;
  end

endmodule
