// =============================================================================
// tb_track.sv : tracking loop updates against the Python loop
// =============================================================================

module tb_track;
  import pcn_pkg::*;

  localparam int WatchdogCycles = 400_000;
  localparam int PilotInterval = 4;
  // Outputs must leave long before the symbol after next starts.
  localparam int LatencyLimit = 100;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  string outdir;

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

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic          pilot_valid;
  pcn_pilot_t    pilot;
  logic          nco_valid;
  pcn_nco_upd_t  nco;
  logic          pred_valid;
  pcn_pred_upd_t pred;

  pcn_track u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pilot_valid_i(pilot_valid),
      .pilot_i      (pilot),
      .nco_valid_o  (nco_valid),
      .nco_o        (nco),
      .pred_valid_o (pred_valid),
      .pred_o       (pred)
  );

  // ---------------------------------------------------------------------------
  // Expected updates
  // ---------------------------------------------------------------------------
  string expect_nco [$];
  string expect_pred[$];
  int    last_pilot_cycle;
  int    worst_latency;
  int    nco_seen;
  int    pred_seen;

  task automatic read_expect();
    int    fd;
    string line;
    fd = $fopen({outdir, "/track_expect.txt"}, "r");
    if (fd == 0) begin
      check(0, "cannot open track_expect.txt");
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2) continue;
      if (line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line[0] == "N") expect_nco.push_back(line.substr(2, line.len() - 1));
      else if (line[0] == "Q") expect_pred.push_back(line.substr(2, line.len() - 1));
    end
    $fclose(fd);
  endtask

  always @(posedge clk) begin
    if (rst_n && nco_valid) begin
      string seen;
      int latency;
      seen = $sformatf("%0d %0d %0d %0d", nco.serial, nco.apply_index, int'(nco.freq),
                       int'(nco.phase));
      latency = cycle - last_pilot_cycle;
      if (latency > worst_latency) worst_latency = latency;
      check(latency <= LatencyLimit, $sformatf("NCO update %0d cycles after the last pilot", latency
            ));
      if (nco_seen < expect_nco.size()) begin
        check(seen == expect_nco[nco_seen], $sformatf(
              "NCO update %0d: %s, expected %s", nco_seen, seen, expect_nco[nco_seen]));
      end else begin
        check(0, $sformatf("NCO update %0d not expected: %s", nco_seen, seen));
      end
      nco_seen++;
    end
    if (rst_n && pred_valid) begin
      string seen;
      seen = $sformatf(
          "%0d %0d %0d %0d %0d",
          pred.serial,
          pred.apply_index,
          int'(pred.phase),
          int'(pred.slope),
          pred.weighted
      );
      check(nco_valid, "prediction leaves with its NCO update");
      if (pred_seen < expect_pred.size()) begin
        check(seen == expect_pred[pred_seen], $sformatf(
              "prediction %0d: %s, expected %s", pred_seen, seen, expect_pred[pred_seen]));
      end else begin
        check(0, $sformatf("prediction %0d not expected: %s", pred_seen, seen));
      end
      pred_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot stream
  // ---------------------------------------------------------------------------
  task automatic drive_events();
    int    fd;
    string kind;
    int    serial;
    int    index;
    int    lost;
    int    nsym;
    int    kp;
    int    ki;
    int    freq;
    int    sign;
    int    re;
    int    im;
    int    count;
    fd = $fopen({outdir, "/track_events.txt"}, "r");
    if (fd == 0) begin
      check(0, "cannot open track_events.txt");
      return;
    end
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "P") begin
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d",
            serial,
            index,
            lost,
            nsym,
            kp,
            ki,
            freq,
            sign,
            re,
            im
        );
        if (count != 10) begin
          check(0, "short pilot line");
          break;
        end
        pilot_valid                  <= 1'b1;
        pilot                        <= '0;
        pilot.value.re               <= SampleWidth'(re);
        pilot.value.im               <= SampleWidth'(im);
        pilot.freq                   <= FreqWidth'(freq);
        pilot.pilot_sign             <= sign[0];
        pilot.desc.ctx.serial        <= SerialWidth'(serial);
        pilot.desc.ctx.nsym          <= NsymWidth'(nsym);
        pilot.desc.ctx.loop_kp_shift <= 4'(kp);
        pilot.desc.ctx.loop_ki_shift <= 4'(ki);
        pilot.desc.index             <= NsymWidth'(index);
        pilot.desc.kind              <= SYM_DATA;
        pilot.desc.lost              <= lost[0];
        @(posedge clk);
        last_pilot_cycle = cycle;
        pilot_valid <= 1'b0;
        repeat (PilotInterval - 1) @(posedge clk);
      end else if (kind == "G") begin
        void'($fscanf(fd, "%d", count));
        repeat (count) @(posedge clk);
      end else if (kind == "R") begin
        // Reset in the middle of a symbol, and a pilot in the first cycle
        // after it ends
        void'($fscanf(fd, "%d", count));
        rst_n <= 1'b0;
        repeat (count) @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        check(0, {"unknown event ", kind});
        break;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    cycle            = 0;
    passed           = 0;
    failed           = 0;
    nco_seen         = 0;
    pred_seen        = 0;
    worst_latency    = 0;
    last_pilot_cycle = 0;
    pilot_valid      = 1'b0;
    pilot            = '0;
    rst_n            = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/unit/track";
    read_expect();
    check(expect_nco.size() > 0 && expect_pred.size() > 0, "expected updates read");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive_events();
    repeat (LatencyLimit) @(posedge clk);
    check(nco_seen == expect_nco.size(), $sformatf(
          "%0d NCO updates, expected %0d", nco_seen, expect_nco.size()));
    check(pred_seen == expect_pred.size(), $sformatf(
          "%0d predictions, expected %0d", pred_seen, expect_pred.size()));
    $display("latency from the last pilot to the updates: %0d cycles", worst_latency);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tracking loop test failed");
    $finish;
  end

endmodule
