// =============================================================================
// tb_fft.sv : FFT against the bit-true model and NumPy
// =============================================================================

module tb_fft;
  import pcn_pkg::*;

  localparam int BlockLength = FftSize * NumAnt;
  localparam int MaxBlocks = 32;
  localparam int WatchdogCycles = 400_000;
  localparam int InValidPercent = 70;
  localparam int OutReadyPercent = 80;
  localparam int StallChancePermille = 2;
  localparam int StallLength = 40;
  localparam int PauseBeforeBlock = 7;
  localparam int PauseCycles = 3000;
  localparam int InitialResetCycles = 5;
  localparam int PreludeTransfers = 6000;
  localparam int ResetCycles = 3;
  localparam int PipelineLatency = 4113;

  logic         clk;
  logic         rst_n;
  logic         in_valid;
  pcn_tsample_t in_data;
  logic         in_ready;
  logic         out_valid;
  pcn_fbin_t    out_data;
  logic         out_ready;
  logic         sat_event;

  int           cycle;
  int           passed;
  int           failed;
  string        outdir;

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

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  pcn_fft u_fft (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sleep_i    (1'b0),
      .in_valid_i (in_valid),
      .in_i       (in_data),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_data),
      .out_ready_i(out_ready),
      .sat_event_o(sat_event)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  int            num_blocks;
  pcn_sym_desc_t block_desc    [MaxBlocks];
  real           block_sqnr_min[MaxBlocks];
  bit            block_sat     [MaxBlocks];
  bit            block_event   [MaxBlocks];
  int            in_re         [       ];
  int            in_im         [       ];
  int            exp_re        [       ];
  int            exp_im        [       ];
  bit            exp_sat       [       ];
  real           ref_re        [       ];
  real           ref_im        [       ];

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  task automatic load_vectors();
    int fd_desc;
    int fd_in;
    int fd_out;
    int fields[15];
    int sat_flag;
    int event_flag;
    real sqnr_min;
    int total;

    fd_desc = $fopen({outdir, "/fft_blocks.txt"}, "r");
    fd_in   = $fopen({outdir, "/fft_in.txt"}, "r");
    fd_out  = $fopen({outdir, "/fft_out.txt"}, "r");
    if (fd_desc == 0 || fd_in == 0 || fd_out == 0) begin
      $fatal(1, "vector files missing in %s", outdir);
    end

    if ($fscanf(fd_desc, "%d", num_blocks) != 1 || num_blocks < 1 || num_blocks > MaxBlocks) begin
      $fatal(1, "fft_blocks.txt: bad block count");
    end
    for (int b = 0; b < num_blocks; b++) begin
      for (int f = 0; f < 15; f++) begin
        if ($fscanf(fd_desc, "%d", fields[f]) != 1) $fatal(1, "fft_blocks.txt: block %0d short", b);
      end
      if ($fscanf(fd_desc, "%f %d %d", sqnr_min, sat_flag, event_flag) != 3) begin
        $fatal(1, "fft_blocks.txt: block %0d short", b);
      end
      block_desc[b]                   = '0;
      block_desc[b].ctx.tag           = TagWidth'(fields[0]);
      block_desc[b].ctx.mcs           = pcn_mcs_e'(fields[1]);
      block_desc[b].ctx.nsym          = NsymWidth'(fields[2]);
      block_desc[b].ctx.ant_mask      = NumAnt'(fields[3]);
      block_desc[b].ctx.eps_applied   = FracWidth'(fields[4]);
      block_desc[b].ctx.fft_exp       = ExpWidth'(fields[5]);
      block_desc[b].ctx.backoff       = 8'(fields[6]);
      block_desc[b].ctx.ifo_range     = 10'(fields[7]);
      block_desc[b].ctx.loop_kp_shift = 4'(fields[8]);
      block_desc[b].ctx.loop_ki_shift = 4'(fields[9]);
      block_desc[b].ctx.llr_scale     = 8'(fields[10]);
      block_desc[b].index             = NsymWidth'(fields[11]);
      block_desc[b].kind              = pcn_sym_kind_e'(fields[12]);
      block_desc[b].last              = fields[13][0];
      block_desc[b].lost              = fields[14][0];
      block_sqnr_min[b]               = sqnr_min;
      block_sat[b]                    = sat_flag[0];
      block_event[b]                  = event_flag[0];
    end

    total   = num_blocks * BlockLength;
    in_re   = new[total];
    in_im   = new[total];
    exp_re  = new[total];
    exp_im  = new[total];
    exp_sat = new[total];
    ref_re  = new[total];
    ref_im  = new[total];
    for (int i = 0; i < total; i++) begin
      if ($fscanf(fd_in, "%d %d", in_re[i], in_im[i]) != 2) $fatal(1, "fft_in.txt: line %0d", i + 1);
      if ($fscanf(fd_out, "%d %d %d %f %f", exp_re[i], exp_im[i], sat_flag, ref_re[i],
                  ref_im[i]) != 5) begin
        $fatal(1, "fft_out.txt: line %0d", i + 1);
      end
      exp_sat[i] = sat_flag[0];
    end
    $fclose(fd_desc);
    $fclose(fd_in);
    $fclose(fd_out);
  endtask

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  bit vectors_loaded;
  bit source_done;
  int src_block;
  int src_pos;
  int src_pause;

  function automatic pcn_tsample_t sample (int block, int p);
    pcn_tsample_t s;
    int index;
    index          = block * BlockLength + p;
    s              = '0;
    s.data.re      = SampleWidth'(in_re[index]);
    s.data.im      = SampleWidth'(in_im[index]);
    s.ant          = 2'(p % NumAnt);
    s.offset       = bit_reverse(BinWidth'(p / NumAnt));
    s.first        = p == 0;
    s.final_sample = p == BlockLength - 1;
    s.desc         = block_desc[block];
    return s;
  endfunction

  // Every decision uses values sampled at the clock edge, and a raised valid
  // stays up with its payload until the transfer. A prelude of blocks 0 and
  // 1 is cut by a reset in mid-block, and the checked run offers its first
  // sample in the first cycle after that reset.
  int prelude_accepted;
  int reset_left;
  bit checking;
  bit just_released;
  bit released_checked;

  always @(posedge clk) begin
    if (cycle < InitialResetCycles) begin
      rst_n    <= 1'b0;
      in_valid <= 1'b0;
      in_data  <= '0;
    end else if (!vectors_loaded) begin
      rst_n    <= 1'b1;
      in_valid <= 1'b0;
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n         <= 1'b1;
        checking      <= 1'b1;
        just_released <= 1'b1;
        in_valid      <= 1'b1;
        in_data       <= sample (0, 0);
      end
    end else if (!checking && prelude_accepted >= PreludeTransfers) begin
      rst_n    <= 1'b0;
      in_valid <= 1'b0;
      in_data  <= '0;
      reset_left = ResetCycles;
      src_block  = 0;
      src_pos    = 0;
    end else if (!source_done) begin
      if (in_valid && in_ready) begin
        if (!checking) prelude_accepted++;
        if (src_pos == BlockLength - 1) begin
          src_pos = 0;
          src_block++;
          if (checking && src_block == PauseBeforeBlock) src_pause = PauseCycles;
        end else begin
          src_pos++;
        end
      end
      if (src_block == num_blocks) begin
        source_done = 1'b1;
        in_valid <= 1'b0;
        in_data  <= '0;
      end else if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else if (src_pause > 0) begin
        src_pause--;
        in_valid <= 1'b0;
      end else if ($urandom_range(99) < InValidPercent) begin
        in_valid <= 1'b1;
        in_data  <= sample (src_block, src_pos);
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sink
  // ---------------------------------------------------------------------------
  int stall_left;

  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      out_ready  <= 1'b0;
    end else if ($urandom_range(999) < StallChancePermille) begin
      stall_left <= StallLength;
      out_ready  <= 1'b0;
    end else begin
      out_ready <= $urandom_range(99) < OutReadyPercent;
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  int out_block;
  int out_pos;
  int mismatches;
  bit block_saw_sat;
  bit event_due;
  bit event_expected;
  int events_seen;
  real signal_power[NumAnt];
  real error_power[NumAnt];
  real sqnr_worst;
  bit all_done;

  task automatic close_block();
    real sqnr;
    bit  outputs_ok;
    if (block_sqnr_min[out_block] > 0.0) begin
      for (int a = 0; a < NumAnt; a++) begin
        sqnr = 10.0 * $log10(signal_power[a] / error_power[a]);
        if (sqnr < sqnr_worst) sqnr_worst = sqnr;
        $display("block %0d antenna %0d: SQNR %.2f dB (bound %.1f dB)", out_block, a, sqnr,
                 block_sqnr_min[out_block]);
        check(sqnr >= block_sqnr_min[out_block], $sformatf(
              "block %0d antenna %0d SQNR %.2f dB below bound", out_block, a, sqnr));
      end
    end
    check(block_saw_sat == block_sat[out_block], $sformatf(
          "block %0d saturation seen %0d, expected %0d",
          out_block,
          block_saw_sat,
          block_sat[out_block]
          ));
    outputs_ok = mismatches == 0;
    check(outputs_ok, $sformatf("block %0d: %0d output mismatches", out_block, mismatches));
  endtask

  always @(posedge clk) begin
    if (just_released) begin
      check(in_ready && in_valid && !out_valid,
            "first cycle after reset: sample not taken or stale output");
      released_checked = 1'b1;
      just_released <= 1'b0;
    end
    if (rst_n && checking) begin
      // saturation event, one cycle after the final transfer
      if (event_due) begin
        check(sat_event == event_expected, $sformatf(
              "sat_event_o %0d after block %0d, expected %0d",
              sat_event,
              out_block - 1,
              event_expected
              ));
        event_due <= 1'b0;
      end else if (sat_event) begin
        check(1'b0, $sformatf("sat_event_o outside a block end at cycle %0d", cycle));
      end
      if (sat_event) events_seen++;

      if (out_valid && out_ready && !all_done) begin
        automatic int  index = out_block * BlockLength + out_pos;
        automatic int  ant = out_pos % NumAnt;
        automatic int  k = out_pos / NumAnt;
        automatic bit  ok;
        automatic real d_re;
        automatic real d_im;

        ok = out_data.data.re == SampleWidth'(exp_re[index]) &&
             out_data.data.im == SampleWidth'(exp_im[index]) &&
             out_data.sat == exp_sat[index] &&
             out_data.ant == 2'(ant) && out_data.bin == BinWidth'(k) &&
             out_data.first == (out_pos == 0) &&
             out_data.final_sample == (out_pos == BlockLength - 1) &&
             out_data.desc == block_desc[out_block];
        if (!ok) begin
          if (mismatches < 8) begin
            $display(
                "mismatch block %0d pos %0d: got %0d %0d sat %0d ant %0d bin %0d first %0d final %0d desc %0d, expected %0d %0d sat %0d",
                out_block, out_pos, out_data.data.re, out_data.data.im, out_data.sat, out_data.ant,
                out_data.bin, out_data.first, out_data.final_sample,
                out_data.desc == block_desc[out_block], exp_re[index], exp_im[index],
                exp_sat[index]);
          end
          mismatches++;
        end
        if (out_data.sat) block_saw_sat = 1'b1;

        d_re = real'(out_data.data.re) - ref_re[index];
        d_im = real'(out_data.data.im) - ref_im[index];
        signal_power[ant] += ref_re[index] * ref_re[index] + ref_im[index] * ref_im[index];
        error_power[ant] += d_re * d_re + d_im * d_im;

        if (out_pos == BlockLength - 1) begin
          close_block();
          event_due      <= 1'b1;
          event_expected <= block_event[out_block];
          out_block++;
          out_pos       = 0;
          mismatches    = 0;
          block_saw_sat = 1'b0;
          for (int a = 0; a < NumAnt; a++) begin
            signal_power[a] = 0.0;
            error_power[a]  = 0.0;
          end
          if (out_block == num_blocks) all_done = 1'b1;
        end else begin
          out_pos++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latency check
  // ---------------------------------------------------------------------------
  // Steps are counted from the reset or the last restart. Output q of a block
  // that entered at step n must be pushed in step n + q + PipelineLatency.
  int step_index;
  int start_steps[$];
  int push_pos;
  int latency_errors;
  int latency_checks;

  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      step_index = 0;
      push_pos   = 0;
      start_steps.delete();
    end else begin
      if (u_fft.in_step && in_data.first && in_data.desc.kind != SYM_FLUSH) begin
        start_steps.push_back(step_index);
      end
      if (u_fft.pipe_push) begin
        latency_checks++;
        if (start_steps.size() == 0 || step_index != start_steps[0] + push_pos + PipelineLatency) begin
          if (latency_errors < 4) begin
            $display("output %0d pushed in step %0d, block entered in step %0d", push_pos,
                     step_index, start_steps.size() ? start_steps[0] : -1);
          end
          latency_errors++;
        end
        if (push_pos == BlockLength - 1) begin
          push_pos = 0;
          void'(start_steps.pop_front());
        end else begin
          push_pos++;
        end
      end
      if (u_fft.restart) begin
        step_index = 0;
      end else if (u_fft.step) begin
        step_index++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stall check
  // ---------------------------------------------------------------------------
  // Two cycles after the sink stops taking data with a full buffer, the
  // input must be held off.
  int ready_low_run;
  int stall_checks;

  always @(posedge clk) begin
    if (rst_n) begin
      ready_low_run <= out_ready ? 0 : ready_low_run + 1;
      if (ready_low_run >= 3 && out_valid) begin
        stall_checks++;
        if (in_ready && u_fft.out_count_q == 2'd2) begin
          check(1'b0, $sformatf("in_ready_o high with a full output buffer at cycle %0d", cycle));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cycle      = 0;
    passed     = 0;
    failed     = 0;
    out_block  = 0;
    out_pos    = 0;
    sqnr_worst = 1000.0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/fft/out";
    load_vectors();
    vectors_loaded = 1'b1;

    wait (all_done);
    repeat (20) @(posedge clk);
    check(source_done, "source did not finish");
    check(released_checked, "the mid-block reset did not run");
    check(latency_errors == 0 && latency_checks == count_stored_blocks() * BlockLength,
          $sformatf("%0d of %0d outputs off the latency relation", latency_errors,
                    latency_checks));
    check(!out_valid, "output left after the last block");
    check(stall_checks > 100, $sformatf("only %0d stall checks ran", stall_checks));
    check(events_seen == count_sat_blocks(), $sformatf(
          "%0d saturation events, expected %0d", events_seen, count_sat_blocks()));
    $display("worst SQNR of the checked blocks: %.2f dB", sqnr_worst);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("FFT test failed");
    $finish;
  end

  function automatic int count_sat_blocks();
    int count = 0;
    for (int b = 0; b < num_blocks; b++) count += int'(block_event[b]);
    return count;
  endfunction

  function automatic int count_stored_blocks();
    int count = 0;
    for (int b = 0; b < num_blocks; b++) count += int'(block_desc[b].kind != SYM_FLUSH);
    return count;
  endfunction

endmodule
