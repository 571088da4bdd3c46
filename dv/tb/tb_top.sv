// =============================================================================
// tb_top.sv : top-level testbench of pcn_rx_top
// =============================================================================

module tb_top;

  import pcn_pkg::*;
  import pcn_tb_pkg::*;

  // half of 2.778 ns in the default 1 ps time unit
  localparam int              HalfPeriod      = 1389;
  localparam longint unsigned DefaultWatchdog = 64'd20_000_000;
  localparam int              DefaultLatency  = 4;
  localparam int              DrainCycles     = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and the internal reset as the block sees it
  // ---------------------------------------------------------------------------
  logic       clk;
  logic       rst_n;
  logic [1:0] reset_sync;
  logic       int_rst_n;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // Every process reads the number of the current rising edge.
  always @(posedge clk) cycle <= cycle + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync <= 2'b00;
    else reset_sync <= {reset_sync[0], 1'b1};
  end
  assign int_rst_n = reset_sync[1];

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  logic                              rf_valid;
  logic [NumAnt-1:0][RawWidth-1:0]   rf_i;
  logic [NumAnt-1:0][RawWidth-1:0]   rf_q;
  logic [GainWidth-1:0]              rf_gain;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [11:0]                       paddr;
  logic [31:0]                       pwdata;
  logic [3:0]                        pstrb;
  logic [2:0]                        pprot;
  logic                              pready;
  logic [31:0]                       prdata;
  logic                              pslverr;
  logic                              tvalid;
  logic                              tready;
  logic [63:0]                       tdata;
  logic [7:0]                        tkeep;
  logic                              tlast;
  logic [TuserWidth-1:0]             tuser;
  logic                              irq;
  logic                              rfic_run;
  logic                              packet_open;

  pcn_rx_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .test_mode_i     (1'b0),
    .rf_valid_i      (rf_valid),
    .rf_i_i          (rf_i),
    .rf_q_i          (rf_q),
    .rf_gain_o       (rf_gain),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .pready_o        (pready),
    .prdata_o        (prdata),
    .pslverr_o       (pslverr),
    .m_axis_tvalid_o (tvalid),
    .m_axis_tready_i (tready),
    .m_axis_tdata_o  (tdata),
    .m_axis_tkeep_o  (tkeep),
    .m_axis_tlast_o  (tlast),
    .m_axis_tuser_o  (tuser),
    .irq_o           (irq)
  );

  // ---------------------------------------------------------------------------
  // Outside world
  // ---------------------------------------------------------------------------
  pcn_tb_rfic u_rfic (
    .clk_i   (clk),
    .run_i   (rfic_run),
    .gain_i  (rf_gain),
    .valid_o (rf_valid),
    .i_o     (rf_i),
    .q_o     (rf_q)
  );

  pcn_tb_apb_host u_apb_host (
    .clk_i         (clk),
    .rst_no        (rst_n),
    .rfic_run_o    (rfic_run),
    .psel_o        (psel),
    .penable_o     (penable),
    .pwrite_o      (pwrite),
    .paddr_o       (paddr),
    .pwdata_o      (pwdata),
    .pstrb_o       (pstrb),
    .pprot_o       (pprot),
    .pready_i      (pready),
    .prdata_i      (prdata),
    .pslverr_i     (pslverr),
    .irq_i         (irq),
    .packet_open_i (packet_open)
  );

  pcn_tb_llr_sink u_llr_sink (
    .clk_i         (clk),
    .rst_ni        (int_rst_n),
    .tvalid_i      (tvalid),
    .tready_o      (tready),
    .tdata_i       (tdata),
    .tkeep_i       (tkeep),
    .tlast_i       (tlast),
    .tuser_i       (tuser),
    .packet_open_o (packet_open)
  );

  // ---------------------------------------------------------------------------
  // Protocol checkers
  // ---------------------------------------------------------------------------
  pcn_tb_apb_checker u_apb_checker (
    .clk_i      (clk),
    .int_rst_ni (int_rst_n),
    .psel_i     (psel),
    .penable_i  (penable),
    .pwrite_i   (pwrite),
    .paddr_i    (paddr),
    .pwdata_i   (pwdata),
    .pstrb_i    (pstrb),
    .pprot_i    (pprot),
    .pready_i   (pready),
    .prdata_i   (prdata),
    .pslverr_i  (pslverr),
    .irq_i      (irq),
    .rf_gain_i  (rf_gain)
  );

  pcn_tb_axis_checker u_axis_checker (
    .clk_i      (clk),
    .int_rst_ni (int_rst_n),
    .tvalid_i   (tvalid),
    .tready_i   (tready),
    .tdata_i    (tdata),
    .tkeep_i    (tkeep),
    .tlast_i    (tlast),
    .tuser_i    (tuser)
  );

  // ---------------------------------------------------------------------------
  // Unit monitors
  // ---------------------------------------------------------------------------
  pcn_tb_capture_monitor u_capture_monitor (
    .clk_i       (u_dut.u_capture.clk_i),
    .rst_ni      (u_dut.u_capture.rst_ni),
    .rsp_valid_i (u_dut.u_capture.reader_rsp_valid_o),
    .rsp_i       (u_dut.u_capture.reader_rsp_o)
  );

  pcn_tb_nco_monitor u_nco_monitor (
    .clk_i       (u_dut.u_nco.clk_i),
    .rst_ni      (u_dut.u_nco.rst_ni),
    .in_valid_i  (u_dut.u_nco.in_valid_i),
    .in_ready_i  (u_dut.u_nco.in_ready_o),
    .in_i        (u_dut.u_nco.in_i),
    .upd_valid_i (u_dut.u_nco.upd_valid_i),
    .upd_i       (u_dut.u_nco.upd_i),
    .out_valid_i (u_dut.u_nco.out_valid_o),
    .out_ready_i (u_dut.u_nco.out_ready_i),
    .out_i       (u_dut.u_nco.out_o)
  );

  pcn_tb_fft_monitor u_fft_monitor (
    .clk_i       (u_dut.u_fft.clk_i),
    .rst_ni      (u_dut.u_fft.rst_ni),
    .in_valid_i  (u_dut.u_fft.in_valid_i),
    .in_ready_i  (u_dut.u_fft.in_ready_o),
    .in_i        (u_dut.u_fft.in_i),
    .out_valid_i (u_dut.u_fft.out_valid_o),
    .out_ready_i (u_dut.u_fft.out_ready_i),
    .out_i       (u_dut.u_fft.out_o)
  );

  pcn_tb_mrc_monitor u_mrc_monitor (
    .clk_i        (u_dut.u_mrc.clk_i),
    .rst_ni       (u_dut.u_mrc.rst_ni),
    .data_valid_i (u_dut.u_mrc.data_valid_o),
    .data_ready_i (u_dut.u_mrc.data_ready_i),
    .data_i       (u_dut.u_mrc.data_o)
  );

  pcn_tb_backend_monitor u_backend_monitor (
    .sys_clk_i     (clk),
    .clk_i         (u_dut.u_mrc.clk_i),
    .fft_clk_i     (u_dut.u_fft.clk_i),
    .track_clk_i   (u_dut.u_track.clk_i),
    .rst_ni        (u_dut.u_mrc.rst_ni),
    .fft_valid_i   (u_dut.u_fft.out_valid_o),
    .fft_ready_i   (u_dut.u_fft.out_ready_i),
    .fft_i         (u_dut.u_fft.out_o),
    .eq_valid_i    (u_dut.u_mrc.eq_valid_i),
    .eq_ready_i    (u_dut.u_mrc.eq_ready_o),
    .eq_i          (u_dut.u_mrc.eq_i),
    .pilot_valid_i (u_dut.u_mrc.pilot_valid_o),
    .pilot_i       (u_dut.u_mrc.pilot_o),
    .nco_valid_i   (u_dut.u_track.nco_valid_o),
    .nco_i         (u_dut.u_track.nco_o),
    .pred_valid_i  (u_dut.u_track.pred_valid_o),
    .pred_i        (u_dut.u_track.pred_o)
  );

  pcn_tb_acq_monitor u_acq_monitor (
    .listen_clk_i   (u_dut.u_listen.clk_i),
    .fine_clk_i     (u_dut.u_fine.clk_i),
    .rst_ni         (u_dut.u_listen.rst_ni),
    .detect_valid_i (u_dut.u_listen.detect_valid_o),
    .detect_i       (u_dut.u_listen.detect_o),
    .req_valid_i    (u_dut.u_fine.req_valid_i),
    .req_ready_i    (u_dut.u_fine.req_ready_o),
    .req_i          (u_dut.u_fine.req_i),
    .rsp_valid_i    (u_dut.u_fine.rsp_valid_o),
    .rsp_i          (u_dut.u_fine.rsp_o)
  );

  pcn_tb_clock_monitor u_clock_monitor (
    .clk_i        (clk),
    .rst_ni       (int_rst_n),
    .acq_state_i  (u_dut.u_sequencer.live_o.acq_state),
    .listen_ant_i (u_dut.u_frontend.listen_ant_o),
    .lane_clk_i   ({u_dut.u_frontend.g_lane[3].u_lane.clk_i,
                    u_dut.u_frontend.g_lane[2].u_lane.clk_i,
                    u_dut.u_frontend.g_lane[1].u_lane.clk_i,
                    u_dut.u_frontend.g_lane[0].u_lane.clk_i}),
    .dc_track_i   (u_dut.u_frontend.dc_track_i),
    .dc_window_i  (u_dut.u_frontend.u_agc.dc_window_o),
    .dc_restart_i (u_dut.u_frontend.g_lane[0].u_lane.dc_restart_i),
    .gain_apply_i (u_dut.u_frontend.u_agc.apply_o)
  );

  // ---------------------------------------------------------------------------
  // Cover points of acquisition and burst scheduling
  // ---------------------------------------------------------------------------
  pcn_tb_cover u_cover (
    .clk_i  (clk),
    .rst_ni (int_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Samples as the block takes them
  // ---------------------------------------------------------------------------
  logic [TimeWidth-1:0] sample_index;

  always @(posedge clk) strobe_at[int'(cycle % 64'(StrobeHistory))] = sample_index;

  always @(posedge clk or negedge int_rst_n) begin
    pcn_raw_vec_t sample;
    if (!int_rst_n) begin
      sample_index <= '0;
    end else if (rf_valid) begin
      for (int a = 0; a < NumAnt; a++) begin
        sample[a].re = rf_i[a];
        sample[a].im = rf_q[a];
      end
      raw_store(sample_index, sample);
      if (sample_index == 0) dut_base = rf_strobes - 1;
      sample_index <= sample_index + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Case arguments
  // ---------------------------------------------------------------------------
  function automatic void read_args();
    int    fd;
    string line;
    string key;
    string word;
    int    count;
    int    number;
    real   value[2*NumAnt];

    for (int k = 0; k < 2 * NumAnt; k++) dc_offset[k] = 0.0;
    dc_scales_with_gain = 1'b0;
    rf_latency          = DefaultLatency;
    max_cycles          = DefaultWatchdog;

    fd = $fopen({outdir, "/tb_args.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", outdir, "/tb_args.txt"});
      return;
    end
    while ($fgets(line, fd) != 0) begin
      key   = "";
      count = $sscanf(line, "%s", key);
      if (count < 1 || key.len() == 0 || key[0] == "#") continue;
      case (key)
        "dc": begin
          count = $sscanf(line, "%s %f %f %f %f %f %f %f %f", key, value[0], value[1], value[2],
                          value[3], value[4], value[5], value[6], value[7]);
          if (count != 1 + 2 * NumAnt) tb_fail("tb_args.txt: dc needs eight values");
          else for (int k = 0; k < 2 * NumAnt; k++) dc_offset[k] = value[k];
        end
        "dc_scales_with_gain": begin
          count = $sscanf(line, "%s %s", key, word);
          if (count == 2 && (word == "1" || word == "true" || word == "True"))
            dc_scales_with_gain = 1'b1;
          else if (count == 2 && (word == "0" || word == "false" || word == "False"))
            dc_scales_with_gain = 1'b0;
          else tb_fail("tb_args.txt: dc_scales_with_gain is not a boolean");
        end
        "rf_latency": begin
          count = $sscanf(line, "%s %d", key, number);
          if (count != 2 || number < 0 || number > 15) tb_fail("tb_args.txt: bad rf_latency");
          else rf_latency = number;
        end
        "rec_fft": begin
          count = $sscanf(line, "%s %s", key, word);
          if (count == 2 && (word == "1" || word == "true" || word == "True")) rec_fft_en = 1'b1;
          else if (!(count == 2 && (word == "0" || word == "false" || word == "False")))
            tb_fail("tb_args.txt: rec_fft is not a boolean");
        end
        "max_cycles": begin
          count = $sscanf(line, "%s %d", key, max_cycles);
          if (count != 2) tb_fail("tb_args.txt: bad max_cycles");
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic int open_record(string name);
    int fd;
    fd = $fopen({outdir, "/", name}, "w");
    if (fd == 0) tb_fail({"cannot write ", outdir, "/", name});
    return fd;
  endfunction

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  function automatic void finish_run();
    $display("monitors: %0d capture reads, %0d NCO samples (%0d too small), %0d loop updates,",
             seen_capture_reads, seen_nco_samples, seen_nco_skipped, seen_nco_updates);
    $display("          %0d FFT blocks, %0d equalized symbols, %0d LLR beats, %0d jobs",
             seen_fft_blocks, seen_eq_symbols, seen_llr_beats, seen_jobs);
    $display("track clock stops after a loop update: %0d, %0d of them within six edges",
             seen_track_stops, seen_track_stops_short);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $error("%0d checks failed", fail_count);
    $fclose(fd_rf);
    $fclose(fd_gain);
    $fclose(fd_llr);
    $fclose(fd_apb);
    $fclose(fd_eq);
    $fclose(fd_reset);
    if (rec_fft_en) $fclose(fd_fft);
  endfunction

  initial begin
    longint unsigned watchdog;
    cycle        = 0;
    pass_count   = 0;
    fail_count   = 0;
    program_done = 1'b0;
    args_ready   = 1'b0;
    reset_epoch  = 0;
    dut_base     = 0;
    raw_clear();
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rec_fft_en = $test$plusargs("rec_fft");
    read_args();
    if ($value$plusargs("max_cycles=%d", watchdog)) max_cycles = watchdog;
    args_ready = 1'b1;

    fd_rf    = open_record("rec_rf.txt");
    fd_gain  = open_record("rec_gain.txt");
    fd_llr   = open_record("rec_llr.txt");
    fd_apb   = open_record("rec_apb.txt");
    fd_eq    = open_record("rec_eq.txt");
    fd_reset = open_record("rec_reset.txt");
    fd_fft   = rec_fft_en ? open_record("rec_fft.txt") : 0;
  end

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      tb_fail($sformatf("watchdog fired after %0d cycles", cycle));
      finish_run();
      $finish;
    end
  end

  initial begin
    wait (program_done);
    repeat (DrainCycles) @(posedge clk);
    finish_run();
    $finish;
  end

endmodule
