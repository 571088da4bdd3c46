// =============================================================================
// tb_cordic.sv : CORDIC accuracy and latency against NumPy
// =============================================================================

module tb_cordic;

  localparam int NumConfigs = 5;
  localparam int MaxVectors = 4096;
  localparam int WatchdogCycles = 200_000;
  localparam real Turn = 65536.0;
  localparam real Pi = 3.14159265358979323846;

  // width, iterations, mode and output shift of every configuration
  localparam int Widths[NumConfigs] = '{16, 18, 16, 24, 16};
  localparam int IterationCounts[NumConfigs] = '{16, 18, 16, 20, 16};
  localparam bit Modes[NumConfigs] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
  localparam int OutShifts[NumConfigs] = '{0, 0, 0, 0, 1};

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  bit config_done[NumConfigs];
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  initial begin
    cycle  = 0;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/cordic";
  end

  // ---------------------------------------------------------------------------
  // One instance per configuration
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumConfigs; c++) begin : g_config
    localparam int W = Widths[c];
    localparam int N = IterationCounts[c];
    localparam bit V = Modes[c];
    localparam int S = OutShifts[c];
    localparam int Guard = $clog2(N) + 2 + (V ? 6 : 0);
    localparam int Latency = N + 3;

    logic                in_valid;
    logic signed [W-1:0] in_x;
    logic signed [W-1:0] in_y;
    logic        [ 15:0] in_angle;
    logic                out_valid;
    logic signed [W-1:0] out_x;
    logic signed [W-1:0] out_y;
    logic        [ 15:0] out_angle;

    int                  vec_x       [MaxVectors];
    int                  vec_y       [MaxVectors];
    int                  vec_angle   [MaxVectors];
    real                 exp_x       [MaxVectors];
    real                 exp_y       [MaxVectors];
    real                 exp_angle   [MaxVectors];
    int                  count;
    int                  sent;
    int                  received;
    int                  sent_cycle  [         $];
    real                 worst_angle;
    real                 worst_xy;

    pcn_cordic #(
        .Width     (W),
        .Iterations(N),
        .Vectoring (V),
        .OutShift  (S)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_x_i     (in_x),
        .in_y_i     (in_y),
        .in_angle_i (in_angle),
        .out_valid_o(out_valid),
        .out_x_o    (out_x),
        .out_y_o    (out_y),
        .out_angle_o(out_angle)
    );

    // vectors
    initial begin
      int    fd;
      string name;
      string path;
      name = V ? $sformatf("vec%0d", W) : $sformatf("rot%0d", W);
      if (S != 0) name = $sformatf("%s_shift%0d", name, S);
      path = {outdir, "/cordic_", name, ".txt"};
      fd = $fopen(path, "r");
      count = 0;
      if (fd == 0) begin
        $error("cannot open %s", path);
        failed++;
      end else begin
        while (count < MaxVectors && $fscanf(
            fd,
            "%d %d %d %f %f %f",
            vec_x[count],
            vec_y[count],
            vec_angle[count],
            exp_x[count],
            exp_y[count],
            exp_angle[count]
        ) == 6) begin
          count++;
        end
        $fclose(fd);
        if (count == 0) begin
          $error("config %0d: no vectors in %s", c, path);
          failed++;
        end
      end
      if (u_dut.Latency != Latency) begin
        $error("config %0d: latency %0d, expected %0d", c, u_dut.Latency, Latency);
        failed++;
      end
    end

    // stimulus with random gaps
    initial begin
      int unsigned seed;
      seed     = 32'd1000 + c;
      in_valid = 1'b0;
      in_x     = '0;
      in_y     = '0;
      in_angle = '0;
      sent     = 0;
      @(posedge rst_n);
      @(posedge clk);
      while (sent < count) begin
        if ($urandom(seed) % 4 != 0 || sent < 40) begin
          in_valid <= 1'b1;
          in_x     <= W'(vec_x[sent]);
          in_y     <= W'(vec_y[sent]);
          in_angle <= 16'(vec_angle[sent]);
          sent_cycle.push_back(cycle);
          sent++;
        end else begin
          in_valid <= 1'b0;
          in_x     <= 'x;
          in_y     <= 'x;
        end
        seed = seed * 1103515245 + 12345;
        @(posedge clk);
      end
      in_valid <= 1'b0;
    end

    // checks
    initial begin
      real magnitude;
      real tol_angle;
      real tol_xy;
      real err_angle;
      real err_x;
      real err_y;
      int  start;
      received    = 0;
      worst_angle = 0.0;
      worst_xy    = 0.0;
      config_done[c] = 1'b0;
      @(posedge rst_n);
      while (received < count || count == 0) begin
        @(posedge clk);
        if (count == 0) break;
        if (out_valid) begin
          start = sent_cycle.pop_front();
          if (cycle - start != Latency + 1) begin
            $error("config %0d vector %0d: output after %0d cycles", c, received,
                   cycle - start - 1);
            failed++;
          end
          magnitude = $sqrt(real'(vec_x[received]) ** 2 + real'(vec_y[received]) ** 2);
          if (V) begin
            // Vectors of at least W/2 bits are allowed one LSB of angle. Shorter
            // ones also carry the truncation of the shifted terms against their
            // magnitude.
            if (magnitude >= 2.0 ** (W / 2)) begin
              tol_angle = 1.0;
            end else begin
              tol_angle = 1.0 + real'(N) * (2.0 ** (-Guard)) / magnitude * Turn / (2 * Pi);
            end
            tol_xy = 1.0 + real'(N) * (2.0 ** (-Guard));
            err_angle = real'($signed(out_angle)) - exp_angle[received];
            while (err_angle > Turn / 2) err_angle -= Turn;
            while (err_angle < -Turn / 2) err_angle += Turn;
            err_angle = (err_angle < 0) ? -err_angle : err_angle;
            err_x = real'(out_x) - exp_x[received];
            err_x = (err_x < 0) ? -err_x : err_x;
            if (magnitude == 0.0) err_angle = 0.0;
            if (err_angle > worst_angle && magnitude >= 2.0 ** (W / 2)) worst_angle = err_angle;
            if (err_x > worst_xy) worst_xy = err_x;
            if (err_angle <= tol_angle && err_x <= tol_xy) begin
              passed++;
            end else begin
              $error("config %0d vector %0d (%0d, %0d): angle %0d mag %0d, expected %f %f", c,
                     received, vec_x[received], vec_y[received], $signed(out_angle), out_x,
                     exp_angle[received], exp_x[received]);
              failed++;
            end
          end else begin
            tol_xy = 0.6 + (magnitude * (2.0 ** (1 - N)) + real'(N) * (2.0 ** (-Guard))) /
                (2.0 ** S);
            err_x = real'(out_x) - exp_x[received];
            err_y = real'(out_y) - exp_y[received];
            err_x = (err_x < 0) ? -err_x : err_x;
            err_y = (err_y < 0) ? -err_y : err_y;
            if (err_x > worst_xy) worst_xy = err_x;
            if (err_y > worst_xy) worst_xy = err_y;
            if (err_x <= tol_xy && err_y <= tol_xy) begin
              passed++;
            end else begin
              $error("config %0d vector %0d (%0d, %0d) by %0d: got (%0d, %0d), expected (%f, %f)",
                     c, received, vec_x[received], vec_y[received], vec_angle[received], out_x,
                     out_y, exp_x[received], exp_y[received]);
              failed++;
            end
          end
          received++;
        end
      end
      if (V) begin
        $display("vectoring, width %0d, %0d iterations: %0d vectors, worst angle %.3f LSB", W, N,
                 received, worst_angle);
        $display("  (vectors of %0d bits or more), worst magnitude %.3f LSB", W / 2, worst_xy);
      end else begin
        $display(
            "rotation, width %0d, %0d iterations, output shift %0d: %0d vectors, worst x or y %.3f LSB",
            W, N, S, received, worst_xy);
      end
      config_done[c] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  initial begin
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (config_done.and()) break;
    end
    repeat (4) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("CORDIC test failed");
    $finish;
  end

endmodule
