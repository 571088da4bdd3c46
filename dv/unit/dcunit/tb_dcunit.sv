// =============================================================================
// tb_dcunit.sv : DC store marks, picks, discards and ageing
// =============================================================================

module tb_dcunit;
  import pcn_pkg::*;

  localparam int WatchdogCycles = 3_000_000;
  localparam int MaxRecord = 64;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic        [  TimeWidth-1:0] sample_count;
  pcn_iq_vec_t                   dc;
  logic                          step_new;
  logic        [  TimeWidth-1:0] step_index;
  logic signed [GainDbWidth-1:0] step_db;
  logic                          dc_restart;
  logic                          after_burst;
  logic                          after_reject;
  logic                          preroll;
  logic                          latch;
  logic                          searching;
  logic        [  TimeWidth-1:0] limit_peak;
  logic                          accept;
  logic        [  TimeWidth-1:0] air_end;
  logic        [  TimeWidth-1:0] freeze_until;
  logic                          reject;
  logic        [  TimeWidth-1:0] reject_end;
  pcn_iq_vec_t                   pick_dc;
  logic                          pick_valid;
  logic signed [GainDbWidth-1:0] pick_db;

  pcn_dc_store u_store (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sample_count_i(sample_count),
      .dc_i          (dc),
      .step_new_i    (step_new),
      .step_index_i  (step_index),
      .step_db_i     (step_db),
      .dc_restart_o  (dc_restart),
      .after_burst_o (after_burst),
      .after_reject_o(after_reject),
      .preroll_i     (preroll),
      .latch_i       (latch),
      .searching_i   (searching),
      .limit_peak_i  (limit_peak),
      .accept_i      (accept),
      .air_end_i     (air_end),
      .freeze_until_i(freeze_until),
      .reject_i      (reject),
      .reject_end_i  (reject_end),
      .pick_dc_o     (pick_dc),
      .pick_valid_o  (pick_valid),
      .pick_db_o     (pick_db)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int    cycle;
  int    passed;
  int    failed;
  string outdir;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s (count %08h)", cycle, what, sample_count);
    end
  endtask

  // Every estimate names the sample count it was taken at
  function automatic pcn_iq_vec_t estimate_of(logic [TimeWidth-1:0] count);
    pcn_iq_vec_t value;
    value[0].re = count[15:0];
    value[0].im = count[31:16];
    value[1].re = ~count[15:0];
    value[1].im = count[15:0] ^ 16'h5a5a;
    value[2].re = count[31:16] ^ 16'h3c3c;
    value[2].im = count[15:0] + 16'd1;
    value[3].re = {count[7:0], count[15:8]};
    value[3].im = ~count[31:16];
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Restart and window monitor
  // ---------------------------------------------------------------------------
  // The monitor samples on the rising edge, where the driver's inputs are
  // stable and the store's outputs still hold the values of the cycle before.
  localparam int Windows = 2;
  localparam int BurstWindow = 0;
  localparam int RejectWindow = 1;

  logic [TimeWidth-1:0] restart_at   [MaxRecord];
  int                   restarts;
  logic [TimeWidth-1:0] run_first    [  Windows] [MaxRecord];
  int                   run_samples  [  Windows] [MaxRecord];
  int                   runs         [  Windows];
  logic                 window_was   [  Windows];

  // A window counts the samples at whose last cycle it is high
  logic [TimeWidth-1:0] count_before;
  logic                 window_before[  Windows];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dc_restart) begin
        if (restarts < MaxRecord) restart_at[restarts] = sample_count;
        restarts++;
      end
      if (sample_count != count_before) begin
        for (int kind = 0; kind < Windows; kind++) begin
          if (window_before[kind] && !window_was[kind] && runs[kind] < MaxRecord) begin
            run_first[kind][runs[kind]]   = count_before;
            run_samples[kind][runs[kind]] = 0;
            runs[kind]++;
          end
          if (window_before[kind] && runs[kind] > 0 && runs[kind] <= MaxRecord) begin
            run_samples[kind][runs[kind]-1]++;
          end
          window_was[kind] = window_before[kind];
        end
      end
    end
    count_before                = sample_count;
    window_before[BurstWindow]  = after_burst;
    window_before[RejectWindow] = after_reject;
  end

  // Windows since the last clear against the list that follows in the file
  task automatic check_windows(int fd, int kind, string name);
    int          code;
    int          expected;
    logic [31:0] amount;
    logic [31:0] first;
    logic [31:0] size;
    code     = $fscanf(fd, "%h", amount);
    expected = int'(amount);
    check(code == 1 && runs[kind] == expected, $sformatf(
          "%s: %0d windows, expected %0d", name, runs[kind], expected));
    for (int k = 0; k < expected; k++) begin
      code = $fscanf(fd, "%h %h", first, size);
      if (k < runs[kind] && k < MaxRecord) begin
        check(code == 2 && run_first[kind][k] == first && run_samples[kind][k] == int'(size),
              $sformatf(
              "%s window %0d from %08h for %0d samples, expected %08h for %0d",
              name,
              k,
              run_first[kind][k],
              run_samples[kind][k],
              first,
              size
              ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port driver
  // ---------------------------------------------------------------------------
  // Every input is written by this one process, with blocking assignments on
  // the falling edge, and each strobe is cleared on the next falling edge.
  // Clearing by a nonblocking assignment that a set in the same time step
  // follows lost the set in Verilator after a delayed check, so no input is
  // written twice in one time step by a nonblocking assignment.
  task automatic next_cycle();
    @(negedge clk);
    step_new = 1'b0;
    latch    = 1'b0;
    accept   = 1'b0;
    reject   = 1'b0;
  endtask

  task automatic set_count(logic [TimeWidth-1:0] count);
    sample_count = count;
    dc           = estimate_of(count);
  endtask

  initial begin
    int                    fd;
    int                    code;
    int                    picks;
    string                 op;
    string                 line;
    logic  [TimeWidth-1:0] value;
    logic  [TimeWidth-1:0] expect_count;
    logic  [TimeWidth-1:0] expect_valid;
    logic  [TimeWidth-1:0] expect_db;
    logic  [TimeWidth-1:0] searching_after;
    logic  [TimeWidth-1:0] amount;
    logic  [TimeWidth-1:0] extra;
    bit                    ended;
    bit                    trace;

    cycle         = 0;
    passed        = 0;
    failed        = 0;
    picks         = 0;
    restarts      = 0;
    runs          = '{default: 0};
    window_was    = '{default: 1'b0};
    window_before = '{default: 1'b0};
    count_before  = '0;
    ended         = 1'b0;
    rst_n         = 1'b0;
    sample_count  = '0;
    dc            = '0;
    step_new      = 1'b0;
    step_index    = '0;
    step_db       = '0;
    preroll       = 1'b0;
    latch         = 1'b0;
    searching     = 1'b0;
    limit_peak    = '0;
    accept        = 1'b0;
    air_end       = '0;
    freeze_until  = '0;
    reject        = 1'b0;
    reject_end    = '0;
    trace         = $test$plusargs("trace");
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/unit/dcunit";

    fd = $fopen({outdir, "/ops.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/ops.txt", outdir);
      $display("0 passed, 1 failed");
      $finish;
    end

    while (!ended && !$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", op);
      if (code != 1) break;
      if (trace) $display("cycle %0d, count %08h: %s", cycle, sample_count, op);
      case (op)
        // Reset with the count at a given value
        // Reset with the count at 0, as the block's own count is reset with it
        "T": begin
          rst_n = 1'b0;
          set_count('0);
          preroll   = 1'b0;
          searching = 1'b0;
          repeat (4) next_cycle();
          rst_n = 1'b1;
          next_cycle();
        end

        // Samples, four cycles each
        "A": begin
          code = $fscanf(fd, "%h", amount);
          for (int unsigned sample = 0; sample < amount; sample ++) begin
            set_count(sample_count + 1'b1);
            repeat (CyclesPerSample) next_cycle();
          end
        end

        // Jump of the count, held for the given cycles
        "J": begin
          code = $fscanf(fd, "%h %h", value, amount);
          set_count(value);
          repeat (amount) next_cycle();
        end

        "P": begin
          code = $fscanf(fd, "%h", value);
          preroll = value[0];
          next_cycle();
        end

        "S": begin
          code = $fscanf(fd, "%h %h", value, amount);
          step_new   = 1'b1;
          step_index = value;
          step_db    = amount[GainDbWidth-1:0];
          next_cycle();
        end

        // Search start: the pick is checked in the latch cycle
        "L": begin
          code = $fscanf(fd, "%h %h %h %h %h", value, expect_valid, expect_count, expect_db,
                         searching_after);
          void'($fgets(line, fd));
          if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
          searching  = 1'b0;
          latch      = 1'b1;
          limit_peak = value;
          #4;
          picks++;
          if (expect_valid[0]) begin
            check(pick_valid && pick_dc == estimate_of(expect_count
                  ) && pick_db == expect_db[GainDbWidth-1:0], $sformatf(
                  "T0 %08h: pick valid %0d, estimate of %08h, steps %0d; expected %08h, %0d %s",
                  value,
                  pick_valid,
                  32'({
                    pick_dc[0].im, pick_dc[0].re
                  }),
                  pick_db,
                  expect_count,
                  $signed(
                      expect_db[GainDbWidth-1:0]
                  ),
                  line
                  ));
          end else begin
            check(!pick_valid && pick_dc == '0, $sformatf(
                  "T0 %08h: pick valid %0d, estimate of %08h; expected none %s",
                  value,
                  pick_valid,
                  32'({
                    pick_dc[0].im, pick_dc[0].re
                  }),
                  line
                  ));
          end
          next_cycle();
          searching = searching_after[0];
        end

        // End of a probe search without accept or reject
        "X": begin
          searching = 1'b0;
          next_cycle();
        end

        "C": begin
          code = $fscanf(fd, "%h %h", value, extra);
          accept = 1'b1;
          air_end = value;
          next_cycle();
          searching    = 1'b0;
          freeze_until = extra;
          repeat (CyclesPerSample - 1) next_cycle();
        end

        "R": begin
          code       = $fscanf(fd, "%h %h %h", value, searching_after, extra);
          reject     = 1'b1;
          reject_end = value;
          if (!searching_after[0]) limit_peak = extra;
          next_cycle();
          searching = 1'b0;
          repeat (CyclesPerSample - 1) next_cycle();
        end

        "Z": begin
          restarts = 0;
          runs     = '{default: 0};
        end

        // dc_restart_o pulses since the last clear
        "D": begin
          int expected;
          code = $fscanf(fd, "%h", amount);
          expected = int'(amount);
          check(restarts == expected, $sformatf("%0d restarts, expected %0d", restarts, expected));
          for (int k = 0; k < expected; k++) begin
            code = $fscanf(fd, "%h", value);
            if (k < restarts && k < MaxRecord) begin
              check(restart_at[k] == value, $sformatf(
                    "restart %0d at %08h, expected %08h", k, restart_at[k], value));
            end
          end
        end

        // Tracking windows after a burst, up to 256 samples after its air time
        "W": check_windows(fd, BurstWindow, "after_burst_o");

        // Windows of 256 samples from the end of a rejection's period
        "V": check_windows(fd, RejectWindow, "after_reject_o");

        "E": ended = 1'b1;

        default: begin
          check(1'b0, $sformatf("unknown operation %s", op));
          ended = 1'b1;
        end
      endcase
      if (op == "A" || op == "J" || op == "P" || op == "S" || op == "X" || op == "C" ||
          op == "R" || op == "T" || op == "D" || op == "W" || op == "V") begin
        void'($fgets(line, fd));
      end
    end
    $fclose(fd);

    check(ended, "operation file ended early");
    check(picks >= 90, $sformatf("%0d picks checked", picks));
    $display("%0d picks, %0d cycles", picks, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_dcunit failed");
    $finish;
  end

endmodule
