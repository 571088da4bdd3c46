// =============================================================================
// tb_ifo.sv : integer offset search against the specified metric
// =============================================================================

module tb_ifo;
  import pcn_pkg::*;

  localparam int WatchdogCycles = 1_000_000;
  localparam int MaxLatency = 300;
  localparam int FixedLatency = 16;
  localparam int Transfers = FftSize * NumAnt;

  logic         clk;
  logic         rst_n;
  logic         in_valid;
  pcn_fbin_t    in_bin;
  logic         rsp_valid;
  pcn_ifo_rsp_t rsp;

  localparam int PeakWidth = $bits(rsp.peak_metric);

  int    cycle;
  int    passed;
  int    failed;
  string outdir;

  pcn_ifo u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sleep_i    (1'b0),
      .in_valid_i (in_valid),
      .in_i       (in_bin),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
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

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  int responses;
  int last_bin_cycle;

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      responses <= responses + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  pcn_fbin_t block[Transfers];

  initial begin
    int fd;
    int count;
    int fields;
    int kind;
    int tag;
    int serial;
    int ifo_range;
    int charge;
    int steps;
    int expect_latency;
    int mask;
    int lost;
    int expect_shift;
    int expect_metric;
    int re;
    int im;
    int lost_at;
    int seen;
    int latency;
    int latency_of[int];
    int training_blocks;

    cycle           = 0;
    passed          = 0;
    failed          = 0;
    responses       = 0;
    training_blocks = 0;
    process::self().srandom(7);
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/ifo";

    in_valid = 1'b0;
    in_bin   = '0;
    rst_n    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fd = $fopen({outdir, "/ifo_cases.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/ifo_cases.txt", outdir);
      $finish;
    end
    if ($fscanf(fd, "%d\n", count) != 1) count = 0;
    check(count > 0, "no cases read");

    for (int index = 0; index < count; index++) begin
      fields = $fscanf(fd, "%d %d %d %d %d", kind, tag, serial, ifo_range, charge);
      fields += $fscanf(fd, "%d %d %d %d\n", mask, lost, expect_shift, expect_metric);
      if (fields != 9) begin
        check(1'b0, $sformatf("case %0d: short header line", index));
        break;
      end
      if (kind == 0) training_blocks++;
      lost_at = (lost != 0) ? $urandom_range(Transfers - 1, 1) : Transfers;
      for (int t = 0; t < Transfers; t++) begin
        if ($fscanf(fd, "%d %d\n", re, im) != 2) begin
          check(1'b0, $sformatf("case %0d: bin line %0d missing", index, t));
          re = 0;
          im = 0;
        end
        block[t]                     = '0;
        block[t].data.re             = 16'(re);
        block[t].data.im             = 16'(im);
        block[t].ant                 = 2'(t % NumAnt);
        block[t].bin                 = BinWidth'(t / NumAnt);
        block[t].first               = (t == 0);
        block[t].final_sample        = (t == Transfers - 1);
        block[t].desc.kind           = (kind == 0) ? SYM_TRAINING : SYM_DATA;
        block[t].desc.index          = (kind == 0) ? '0 : NsymWidth'(1);
        block[t].desc.ctx.tag        = TagWidth'(tag);
        block[t].desc.ctx.serial     = SerialWidth'(serial);
        block[t].desc.ctx.ifo_charge = 4'(charge);
        block[t].desc.ctx.ant_mask   = NumAnt'(mask);
        block[t].desc.ctx.ifo_range  = 10'(ifo_range);
        block[t].desc.lost           = (t >= lost_at);
      end

      // block with random gaps
      seen = responses;
      for (int t = 0; t < Transfers; t++) begin
        while ($urandom_range(
            9
        ) == 0) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        in_valid <= 1'b1;
        in_bin   <= block[t];
        @(posedge clk);
      end
      in_valid <= 1'b0;
      last_bin_cycle = cycle;

      if (kind != 0) begin
        repeat (MaxLatency + 20) @(posedge clk);
        check(responses == seen, $sformatf("case %0d: data block gave a response", index));
        continue;
      end

      // response of this block
      while (!(rsp_valid && rst_n)) @(posedge clk);
      latency = cycle - last_bin_cycle;
      steps = (ifo_range >= 512) ? 1023 : 2 * ifo_range;
      expect_latency = FixedLatency + (steps + 3) / 4;
      check(rsp.eps_int == EpsIntWidth'(expect_shift), $sformatf(
            "case %0d: eps_int %0d, model %0d", index, rsp.eps_int, expect_shift));
      check(rsp.peak_metric == PeakWidth'(expect_metric), $sformatf(
            "case %0d: peak %0d, model %0d", index, rsp.peak_metric, expect_metric));
      check(rsp.valid == (lost == 0), $sformatf(
            "case %0d: valid %0d, lost %0d", index, rsp.valid, lost));
      check(rsp.tag == TagWidth'(tag), $sformatf("case %0d: tag %0d", index, rsp.tag));
      check(rsp.serial == SerialWidth'(serial), $sformatf(
            "case %0d: serial %0d, sent %0d", index, rsp.serial, serial));
      check(latency == expect_latency, $sformatf(
            "case %0d: %0d cycles after the last bin, %0d stated", index, latency, expect_latency));
      latency_of[ifo_range] = latency;
      @(posedge clk);
      repeat ($urandom_range(40)) @(posedge clk);
    end
    $fclose(fd);

    repeat (MaxLatency) @(posedge clk);
    check(responses == training_blocks, $sformatf(
          "%0d responses for %0d training blocks", responses, training_blocks));
    foreach (latency_of[ifo_range]) begin
      $display("range %0d: response %0d cycles after the last bin", ifo_range,
               latency_of[ifo_range]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_ifo failed");
    $finish;
  end

endmodule
