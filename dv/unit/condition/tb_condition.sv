// =============================================================================
// tb_condition.sv : sample conditioning against gain-period vectors
// =============================================================================

module tb_condition;
  import pcn_pkg::*;

  localparam int NumSettings = 2;
  localparam int WatchdogCycles = 200_000;
  localparam int ErrorPrintLimit = 20;
  localparam int EarlierEntries = GainLogDepth - 1;

  // reader and search settings of the top level
  localparam int SettingSamples[NumSettings] = '{1, 2};
  localparam int SettingPasses[NumSettings] = '{1, 8};
  localparam string SettingNames[NumSettings] = '{"reader", "search"};

  logic  clk;
  logic  rst_n;
  int    cycle;
  int    passed;
  int    failed;
  bit    setting_done[NumSettings];
  string outdir;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    cycle  = 0;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/unit/condition";
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Record readers
  // ---------------------------------------------------------------------------
  function automatic int read_int(int fd);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $error("vector file ends early");
      failed++;
      return 0;
    end
    return value;
  endfunction

  function automatic pcn_iq_vec_t read_iq_vec(int fd);
    pcn_iq_vec_t vec;
    for (int ant = 0; ant < NumAnt; ant++) begin
      vec[ant].re = SampleWidth'(read_int(fd));
      vec[ant].im = SampleWidth'(read_int(fd));
    end
    return vec;
  endfunction

  function automatic pcn_cond_t read_cond(int fd);
    pcn_cond_t cond;
    cond.step_valid = 1'(read_int(fd));
    cond.step_index = TimeWidth'(read_int(fd));
    cond.step_db    = GainDbWidth'(read_int(fd));
    cond.dc         = read_iq_vec(fd);
    cond.dc_pre     = read_iq_vec(fd);
    for (int ant = 0; ant < NumAnt; ant++) begin
      cond.iq_corr[ant].gain  = 16'(read_int(fd));
      cond.iq_corr[ant].phase = 16'(read_int(fd));
    end
    for (int entry = 0; entry < EarlierEntries; entry++) begin
      cond.earlier[entry].valid   = 1'(read_int(fd));
      cond.earlier[entry].index   = TimeWidth'(read_int(fd));
      cond.earlier[entry].gain_db = GainDbWidth'(read_int(fd));
      cond.earlier[entry].dc      = read_iq_vec(fd);
    end
    return cond;
  endfunction

  // Between inputs the coefficients are noise, because the unit must take
  // them in the input cycle alone.
  function automatic pcn_cond_t noise_cond();
    logic [$bits(pcn_cond_t)-1:0] bits;
    for (int word = 0; word < $bits(pcn_cond_t); word += 32) begin
      bits[word+:32] = $urandom;
    end
    return pcn_cond_t'(bits);
  endfunction

  // ---------------------------------------------------------------------------
  // One instance per configuration
  // ---------------------------------------------------------------------------
  for (genvar setting = 0; setting < NumSettings; setting++) begin : g_setting
    localparam int Samples = SettingSamples[setting];
    localparam int Passes = SettingPasses[setting];
    localparam int Latency = 4 + Passes;

    typedef struct {
      logic [TimeWidth-1:0] index;
      logic                 lost;
      int                   re[Samples][NumAnt];
      int                   im[Samples][NumAnt];
      int                   clip[Samples][NumAnt];
      int                   sent;
    } expect_t;

    logic                         in_valid;
    pcn_cond_t                    cond;
    logic         [TimeWidth-1:0] in_index;
    logic                         in_lost;
    pcn_raw_vec_t                 in_raw      [Samples];
    logic                         out_valid;
    logic         [TimeWidth-1:0] out_index;
    logic                         out_lost;
    pcn_iq_vec_t                  out_sample  [Samples];
    logic         [   NumAnt-1:0] out_clip    [Samples];
    expect_t                      pending     [      $];
    int                           sent;
    int                           received;
    bit                           driver_done;

    // design under test and the packing of its structs
    if (Samples == 1) begin : g_dut
      pcn_cap_rsp_t  in_struct;
      pcn_cond_rsp_t out_struct;

      always_comb begin
        in_struct.index  = in_index;
        in_struct.lost   = in_lost;
        in_struct.sample = in_raw[0];
      end

      assign out_index     = out_struct.index;
      assign out_lost      = out_struct.lost;
      assign out_sample[0] = out_struct.sample;
      assign out_clip[0]   = out_struct.clip;

      pcn_condition #(
          .in_t  (pcn_cap_rsp_t),
          .out_t (pcn_cond_rsp_t),
          .Passes(Passes)
      ) u_dut (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .cond_i     (cond),
          .in_valid_i (in_valid),
          .in_i       (in_struct),
          .out_valid_o(out_valid),
          .out_o      (out_struct)
      );
    end else begin : g_dut
      pcn_cap_pair_rsp_t  in_struct;
      pcn_cond_pair_rsp_t out_struct;

      always_comb begin
        in_struct.index     = in_index;
        in_struct.lost      = in_lost;
        in_struct.sample[0] = in_raw[0];
        in_struct.sample[1] = in_raw[1];
      end

      assign out_index     = out_struct.index;
      assign out_lost      = out_struct.lost;
      assign out_sample[0] = out_struct.sample[0];
      assign out_sample[1] = out_struct.sample[1];
      assign out_clip[0]   = out_struct.clip[0];
      assign out_clip[1]   = out_struct.clip[1];

      pcn_condition #(
          .in_t  (pcn_cap_pair_rsp_t),
          .out_t (pcn_cond_pair_rsp_t),
          .Passes(Passes)
      ) u_dut (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .cond_i     (cond),
          .in_valid_i (in_valid),
          .in_i       (in_struct),
          .out_valid_o(out_valid),
          .out_o      (out_struct)
      );
    end

    // stimulus
    initial begin
      int        fd;
      int        bursts;
      int        inputs;
      int        gap;
      string     path;
      expect_t   item;
      pcn_cond_t burst_cond;

      in_valid    = 1'b0;
      in_index    = '0;
      in_lost     = 1'b0;
      cond        = noise_cond();
      sent        = 0;
      driver_done = 1'b0;
      for (int sample = 0; sample < Samples; sample ++) in_raw[sample] = '0;

      path = {outdir, "/condition_", SettingNames[setting], ".txt"};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        $error("cannot open %s", path);
        failed++;
        bursts = 0;
      end else begin
        bursts = read_int(fd);
      end
      if (bursts == 0) begin
        $error("%s: no bursts", SettingNames[setting]);
        failed++;
      end

      @(posedge rst_n);
      @(posedge clk);
      for (int burst = 0; burst < bursts; burst++) begin
        inputs     = read_int(fd);
        burst_cond = read_cond(fd);
        for (int number = 0; number < inputs; number++) begin
          gap = (Passes > 1) ? Passes - 1 + int'($urandom % 3) : int'($urandom % 3);
          if (number == 0 && burst == 0) gap = 0;
          for (int idle = 0; idle < gap; idle++) begin
            in_valid <= 1'b0;
            cond     <= noise_cond();
            @(posedge clk);
          end

          item.index = TimeWidth'(read_int(fd));
          item.lost  = 1'(read_int(fd));
          for (int sample = 0; sample < Samples; sample ++) begin
            for (int ant = 0; ant < NumAnt; ant++) begin
              in_raw[sample][ant].re <= RawWidth'(read_int(fd));
              in_raw[sample][ant].im <= RawWidth'(read_int(fd));
            end
          end
          for (int sample = 0; sample < Samples; sample ++) begin
            for (int ant = 0; ant < NumAnt; ant++) begin
              item.re[sample][ant]   = read_int(fd);
              item.im[sample][ant]   = read_int(fd);
              item.clip[sample][ant] = read_int(fd);
            end
          end
          item.sent = cycle + 1;
          pending.push_back(item);
          in_valid <= 1'b1;
          in_index <= item.index;
          in_lost  <= item.lost;
          cond     <= burst_cond;
          sent++;
          @(posedge clk);
        end
      end
      in_valid <= 1'b0;
      cond     <= noise_cond();
      if (fd != 0) $fclose(fd);
      driver_done = 1'b1;
    end

    // checks
    always @(posedge clk) begin
      expect_t item;
      bit      good;
      if (out_valid) begin
        if (pending.size() == 0) begin
          $error("%s: output with no input", SettingNames[setting]);
          failed++;
        end else begin
          item = pending.pop_front();
          good = 1'b1;
          if (cycle - item.sent != Latency) begin
            $error("%s: output %0d cycles after its input, expected %0d", SettingNames[setting],
                   cycle - item.sent, Latency);
            good = 1'b0;
          end
          if (out_index !== item.index || out_lost !== item.lost) begin
            $error("%s: index %0h lost %0b, expected %0h %0b", SettingNames[setting], out_index,
                   out_lost, item.index, item.lost);
            good = 1'b0;
          end
          for (int sample = 0; sample < Samples; sample ++) begin
            for (int ant = 0; ant < NumAnt; ant++) begin
              if (int'(out_sample[sample][ant].re) != item.re[sample][ant] ||
                  int'(out_sample[sample][ant].im) != item.im[sample][ant] ||
                  out_clip[sample][ant] !== 1'(item.clip[sample][ant]) ||
                  $isunknown(
                      out_sample[sample][ant]
                  )) begin
                if (failed < ErrorPrintLimit) begin
                  $error("%s: sample %0h antenna %0d: (%0d, %0d) clip %0b, expected (%0d, %0d) %0d",
                         SettingNames[setting], item.index + TimeWidth'(sample), ant,
                         $signed(out_sample[sample][ant].re), $signed(out_sample[sample][ant].im),
                         out_clip[sample][ant], item.re[sample][ant], item.im[sample][ant],
                         item.clip[sample][ant]);
                end
                good = 1'b0;
              end
            end
          end
          if (good) passed++;
          else failed++;
          received++;
        end
      end
    end

    initial begin
      received = 0;
      setting_done[setting] = 1'b0;
      wait (driver_done);
      repeat (Latency + 4) @(posedge clk);
      if (received != sent || pending.size() != 0) begin
        $error("%s: %0d inputs, %0d outputs", SettingNames[setting], sent, received);
        failed++;
      end
      $display("%s: %0d inputs checked", SettingNames[setting], received);
      setting_done[setting] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  initial begin
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (setting_done.and()) break;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("conditioning test failed");
    $finish;
  end

endmodule
