// =============================================================================
// tb_chest.sv : channel estimator and tracking loop testbench
// =============================================================================

module tb_chest;

  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int RdLatency = 3;
  localparam int MaxSymbols = 64;
  localparam int IfoDelay = 300;
  localparam int PredDelay = 150;
  localparam int Watchdog = 400_000;
  localparam int ReadyPercent = 70;
  localparam int GrantPercent = 80;
  localparam real OuterBoundDb = -27.0;
  localparam real InnerBoundDb = -26.0;
  localparam real InnerMarginDb = 3.0;
  localparam int SymbolBudget = 4096;
  localparam int LsBudget = 1500;
  // Least squares at one read per cycle, section 9.12.5 of the architecture
  // specification
  localparam int RefBudget = 765;
  localparam int FirstOutBudget = 768;
  localparam int ResetCycle = 41_000;
  localparam int StallCycles = 12_000;

  logic clk;
  logic rst_n;
  logic track_rst_n;
  int   reset_count;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int passed;
  int failed;
  int cycle;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("check failed: %s (cycle %0d)", what, cycle);
      end
    end
  endtask

  // Deterministic random numbers, the same in every simulator
  int unsigned rand_state = 32'h2545_f491;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  string outdir;
  int    num_symbols;
  int    sym_kind    [                 MaxSymbols];
  int    sym_tag     [                 MaxSymbols];
  int    sym_serial  [                 MaxSymbols];
  int    sym_index   [                 MaxSymbols];
  int    sym_nsym    [                 MaxSymbols];
  int    sym_lost    [                 MaxSymbols];
  int    sym_mask    [                 MaxSymbols];
  int    sym_backoff [                 MaxSymbols];
  int    sym_eps     [                 MaxSymbols];
  int    sym_ifo_ok  [                 MaxSymbols];
  int    sym_fast    [                 MaxSymbols];
  int    sym_timed   [                 MaxSymbols];
  int    sym_start   [                 MaxSymbols];
  int    sym_phase   [                 MaxSymbols];
  int    sym_slope   [                 MaxSymbols];
  int    sym_weighted[                 MaxSymbols];
  int    sym_stall   [                 MaxSymbols];
  int    sym_leak    [                 MaxSymbols];
  int    sym_weight  [                 MaxSymbols];
  int    spec_mem    [MaxSymbols*FftSize*2*NumAnt];
  int    expect_fd;
  int    loop_ok;

  initial begin
    int fd;
    int code;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      outdir = "build/chest/out";
    end
    fd = $fopen({outdir, "/symbols.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/symbols.txt", outdir);
    end
    code = $fscanf(fd, "%d", num_symbols);
    if (code != 1 || num_symbols < 1 || num_symbols > MaxSymbols) begin
      $fatal(1, "symbols.txt: bad symbol count");
    end
    for (int s = 0; s < num_symbols; s++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          sym_kind[s],
          sym_tag[s],
          sym_serial[s],
          sym_index[s],
          sym_nsym[s],
          sym_lost[s],
          sym_mask[s],
          sym_backoff[s],
          sym_eps[s],
          sym_ifo_ok[s],
          sym_fast[s],
          sym_timed[s],
          sym_start[s],
          sym_phase[s],
          sym_slope[s],
          sym_weighted[s],
          sym_stall[s],
          sym_leak[s],
          sym_weight[s]
      );
      if (code != 19) $fatal(1, "symbols.txt: symbol %0d short", s);
    end
    $fclose(fd);

    fd = $fopen({outdir, "/spec.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/spec.txt", outdir);
    for (int i = 0; i < num_symbols * FftSize * 2 * NumAnt; i++) begin
      if ($fscanf(fd, "%d", spec_mem[i]) != 1) $fatal(1, "spec.txt ends at value %0d", i);
    end
    $fclose(fd);

    fd = $fopen({outdir, "/loop_ok.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/loop_ok.txt", outdir);
    if ($fscanf(fd, "%d", loop_ok) != 1) loop_ok = 0;
    $fclose(fd);

    expect_fd = $fopen({outdir, "/expect.txt"}, "r");
    if (expect_fd == 0) begin
      $fatal(1, "cannot open %s/expect.txt", outdir);
    end
  end

  function automatic pcn_sym_desc_t make_desc(int s);
    pcn_sym_desc_t desc;
    desc                   = '0;
    desc.ctx.tag           = TagWidth'(sym_tag[s]);
    desc.ctx.serial        = SerialWidth'(sym_serial[s]);
    desc.ctx.mcs           = MCS_QAM16;
    desc.ctx.nsym          = NsymWidth'(sym_nsym[s]);
    desc.ctx.ant_mask      = NumAnt'(sym_mask[s]);
    desc.ctx.backoff       = 8'(sym_backoff[s]);
    desc.ctx.ifo_range     = 10'd512;
    desc.ctx.loop_kp_shift = 4'd2;
    desc.ctx.loop_ki_shift = 4'd5;
    desc.ctx.llr_scale     = 8'd64;
    desc.ctx.run_leak      = 2'(sym_leak[s]);
    desc.ctx.pred_weight   = 4'(sym_weight[s]);
    desc.index             = NsymWidth'(sym_index[s]);
    desc.kind              = (sym_kind[s] == 0) ? SYM_TRAINING : SYM_DATA;
    desc.last              = (sym_kind[s] == 1) && (sym_index[s] == sym_nsym[s]);
    desc.lost              = sym_lost[s] != 0;
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  logic                            sym_valid;
  pcn_spec_sym_t                   sym;
  logic                            sym_ready;
  logic          [1:0][BinWidth:0] progress;
  logic                            rd_req_valid;
  pcn_spec_req_t                   rd_req;
  logic                            rd_req_ready;
  logic                            rd_rsp_valid;
  pcn_spec_rsp_t                   rd_rsp;
  logic                            release_valid;
  logic                            release_slot;
  logic                            ifo_valid;
  pcn_ifo_rsp_t                    ifo;
  logic                            pred_valid;
  pcn_pred_upd_t                   pred;
  logic                            eq_valid;
  pcn_eq_req_t                     eq;
  logic                            eq_ready;

  pcn_chest u_chest (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sleep_i       (1'b0),
      .sym_valid_i   (sym_valid),
      .sym_i         (sym),
      .sym_ready_o   (sym_ready),
      .progress_i    (progress),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_i      (rd_rsp),
      .release_o     (release_valid),
      .release_slot_o(release_slot),
      .ifo_valid_i   (ifo_valid),
      .ifo_i         (ifo),
      .pred_valid_i  (pred_valid),
      .pred_i        (pred),
      .eq_valid_o    (eq_valid),
      .eq_o          (eq),
      .eq_ready_i    (eq_ready)
  );

  // ---------------------------------------------------------------------------
  // Spectrum buffer model
  // ---------------------------------------------------------------------------
  int write_sym;
  int write_div;
  bit write_active;
  bit slot_busy[2];
  int slot_sym[2];
  int present_sym;
  int release_sym;
  int ifo_timer;
  int ifo_sym;
  bit pipe_valid[RdLatency];
  int pipe_sym[RdLatency];
  int pipe_bin[RdLatency];
  int accept_cycle[MaxSymbols];
  int ifo_cycle[MaxSymbols];
  int first_bin_cycle[MaxSymbols];
  int first_bin[MaxSymbols];
  int ref_cycle[MaxSymbols];
  int first_out_cycle[MaxSymbols];
  int final_cycle[MaxSymbols];
  int train_floor;
  bit fast_sink;

  // The slow writer adds a bin in the next cycle, which takes the bank of its
  // slot
  logic grant_q;
  logic write_now_q;
  logic write_slot_q;

  assign rd_req_ready = grant_q && !(write_now_q && rd_req.slot == write_slot_q);

  function automatic bit write_next();
    return write_active && (sym_fast[write_sym] == 0) && (write_div == 2);
  endfunction

  function automatic int spec_at(int s, int bin, int ant, int part);
    return spec_mem[((s*FftSize+bin)*NumAnt+ant)*2+part];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sym    <= 0;
      write_div    <= 0;
      write_active <= 0;
      slot_busy[0] <= 0;
      slot_busy[1] <= 0;
      slot_sym[0]  <= -1;
      slot_sym[1]  <= -1;
      progress     <= '0;
      present_sym  <= 0;
      release_sym  <= 0;
      train_floor  <= 0;
      sym_valid    <= 1'b0;
      sym          <= '0;
      grant_q      <= 1'b0;
      write_now_q  <= 1'b0;
      write_slot_q <= 1'b0;
      rd_rsp_valid <= 1'b0;
      ifo_valid    <= 1'b0;
      ifo          <= '0;
      ifo_timer    <= 0;
      for (int i = 0; i < RdLatency; i++) begin
        pipe_valid[i] <= 0;
      end
    end else begin
      // writer, one bin per cycle when fast and per four cycles otherwise
      if (!write_active && write_sym < num_symbols && !slot_busy[write_sym%2]) begin
        slot_busy[write_sym%2] <= 1;
        slot_sym[write_sym%2]  <= write_sym;
        progress[write_sym%2]  <= '0;
        write_active           <= 1;
        write_div              <= 0;
      end else if (write_active) begin
        int slot;
        slot = write_sym % 2;
        if (write_div + 1 >= ((sym_fast[write_sym] != 0) ? 1 : 4)) begin
          write_div <= 0;
          if (int'(progress[slot]) == first_bin[write_sym]) begin
            first_bin_cycle[write_sym] <= cycle;
          end
          progress[slot] <= progress[slot] + 1'b1;
          if (progress[slot] == 11'(FftSize - 1)) begin
            write_active <= 0;
            write_sym    <= write_sym + 1;
            if (sym_kind[write_sym] == 0) begin
              ifo_timer <= IfoDelay;
              ifo_sym   <= write_sym;
            end
          end
        end else begin
          write_div <= write_div + 1;
        end
      end

      // integer-offset result
      ifo_valid <= 1'b0;
      if (ifo_timer > 0) begin
        ifo_timer <= ifo_timer - 1;
        if (ifo_timer == 1) begin
          ifo_valid          <= 1'b1;
          ifo.tag            <= TagWidth'(sym_tag[ifo_sym]);
          ifo.serial         <= SerialWidth'(sym_serial[ifo_sym]);
          ifo.eps_int        <= EpsIntWidth'(sym_eps[ifo_sym]);
          ifo.valid          <= sym_ifo_ok[ifo_sym] != 0;
          ifo.peak_metric    <= '0;
          ifo_cycle[ifo_sym] <= cycle + 1;
        end
      end

      // symbols in order
      if (sym_valid && sym_ready) begin
        sym_valid <= 1'b0;
        accept_cycle[present_sym] <= cycle;
        present_sym <= present_sym + 1;
        if (sym_kind[present_sym] == 0) begin
          train_floor <= present_sym;
        end
      end else if (!sym_valid && present_sym < num_symbols
                   && slot_busy[present_sym%2] && slot_sym[present_sym%2] == present_sym
                   && progress[present_sym%2] != '0) begin
        sym_valid <= 1'b1;
        sym.slot  <= 1'(present_sym % 2);
        sym.desc  <= make_desc(present_sym);
      end

      // read port, refused in the cycle of a write into the requested slot and
      // at random outside timed bursts
      write_now_q  <= write_next();
      write_slot_q <= 1'(write_sym % 2);
      if (sym_timed[(write_sym<num_symbols)?write_sym : num_symbols-1] != 0) begin
        grant_q <= 1'b1;
      end else begin
        grant_q <= (next_random() % 100) < GrantPercent;
      end
      for (int i = RdLatency - 1; i > 0; i--) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_sym[i]   <= pipe_sym[i-1];
        pipe_bin[i]   <= pipe_bin[i-1];
      end
      pipe_valid[0] <= 0;
      if (rd_req_valid && rd_req_ready) begin
        int floor_now;
        check(slot_busy[rd_req.slot] && ({1'b0, rd_req.bin} < progress[rd_req.slot]),
              "read of a written bin in a held slot");
        // A training symbol is taken only after every job of the data symbol
        // before it, so no earlier symbol is read once it has been taken.
        floor_now = (sym_valid && sym_ready && sym_kind[present_sym] == 0) ? present_sym
                                                                           : train_floor;
        check(slot_sym[rd_req.slot] >= floor_now, $sformatf(
              "read of symbol %0d after training symbol %0d was taken",
              slot_sym[rd_req.slot],
              floor_now
              ));
        pipe_valid[0] <= 1;
        pipe_sym[0]   <= slot_sym[rd_req.slot];
        pipe_bin[0]   <= int'(rd_req.bin);
      end
      rd_rsp_valid <= pipe_valid[RdLatency-1];
      for (int ant = 0; ant < NumAnt; ant++) begin
        rd_rsp.y[ant].re <= 16'(spec_at(pipe_sym[RdLatency-1], pipe_bin[RdLatency-1], ant, 0));
        rd_rsp.y[ant].im <= 16'(spec_at(pipe_sym[RdLatency-1], pipe_bin[RdLatency-1], ant, 1));
      end

      // release in symbol order
      if (release_valid) begin
        check(slot_busy[release_slot] && slot_sym[release_slot] == release_sym,
              "release of the oldest held slot");
        slot_busy[release_slot] <= 0;
        release_sym <= release_sym + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Predictions, sent some time after a symbol's last subcarrier
  // ---------------------------------------------------------------------------
  int pred_due[$];
  int pred_sym[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_valid <= 1'b0;
      pred       <= '0;
      pred_due.delete();
      pred_sym.delete();
    end else begin
      pred_valid <= 1'b0;
      if (pred_due.size() > 0 && pred_due[0] <= cycle) begin
        pred_valid       <= 1'b1;
        pred.serial      <= SerialWidth'(sym_serial[pred_sym[0]]);
        pred.apply_index <= NsymWidth'(sym_index[pred_sym[0]] + 2);
        pred.phase       <= AngleWidth'(sym_phase[pred_sym[0]]);
        pred.slope       <= AngleWidth'(sym_slope[pred_sym[0]]);
        pred.weighted    <= sym_weighted[pred_sym[0]] != 0;
        void'(pred_due.pop_front());
        void'(pred_sym.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Equalizer side
  // ---------------------------------------------------------------------------
  int  out_sym;
  int  out_count;
  int  exp_tag;
  int  exp_index;
  int  exp_lost;
  int  exp_start;
  int  exp_csi_ref;
  real outer_err;
  real outer_pow;
  real inner_err;
  real inner_pow;
  int  worst_cycles;
  int  worst_ls;
  int  symbols_seen;
  int  model_misses;
  int  timed_seen;
  int  ref_done_cycle;
  bit  ref_pending_q;
  int  stall_until;
  int  stall_sym;

  // CSI_ref of the burst becomes known
  always @(posedge clk) begin
    ref_pending_q <= u_chest.ref_pending;
    if (ref_pending_q && !u_chest.ref_pending) begin
      ref_done_cycle <= cycle;
    end
  end

  function automatic int data_symbol(int ordinal);
    int count;
    count = 0;
    for (int s = 0; s < num_symbols; s++) begin
      if (sym_kind[s] == 1) begin
        if (count == ordinal) begin
          return s;
        end
        count++;
      end
    end
    return -1;
  endfunction

  function automatic int freq_bin(int freq, int eps);
    return (freq + eps + 2 * FftSize) % FftSize;
  endfunction

  initial begin
    for (int s = 0; s < MaxSymbols; s++) begin
      first_bin[s] = -1;
    end
    #0;
    wait (num_symbols > 0);
    for (int s = 0; s < num_symbols; s++) begin
      if (sym_kind[s] == 1) begin
        first_bin[s] = freq_bin(sym_start[s], sym_eps[s]);
      end
    end
  end

  task automatic check_item(input pcn_eq_req_t item);
    int code;
    int freq;
    int pilot;
    int sign;
    int first;
    int final_bin;
    int y[8];
    int hm[8];
    real ht[8];
    int csi;
    int s;
    real err;
    real ref_pow;
    bit h_ok;

    if (out_count == 0) begin
      string tag;
      code = $fscanf(expect_fd, " %s %d %d %d %d %d", tag, exp_tag, exp_index, exp_lost, exp_start,
                     exp_csi_ref);
      check(code == 6, "expected symbol header");
    end
    code = $fscanf(expect_fd, "%d %d %d %d %d", freq, pilot, sign, first, final_bin);
    for (int i = 0; i < 8; i++) code += $fscanf(expect_fd, "%d", y[i]);
    for (int i = 0; i < 8; i++) code += $fscanf(expect_fd, "%d", hm[i]);
    for (int i = 0; i < 8; i++) code += $fscanf(expect_fd, "%f", ht[i]);
    code += $fscanf(expect_fd, "%d", csi);
    if (code != 30) check(1'b0, $sformatf("expect.txt short at subcarrier %0d", out_count));

    s = data_symbol(out_sym);

    // order, flags and descriptor
    check(int'(item.freq) == freq, $sformatf(
          "subcarrier %0d at position %0d is %0d", freq, out_count, item.freq));
    check(item.pilot == 1'(pilot) && item.pilot_sign == 1'(sign), "pilot flag and sign");
    check(item.first == 1'(first) && item.final_bin == 1'(final_bin), "first and final_bin");
    check(int'(item.start_sc) == exp_start, $sformatf(
          "start subcarrier %0d against %0d", item.start_sc, exp_start));
    check(
        item.desc.ctx.tag == TagWidth'(exp_tag) && item.desc.index == NsymWidth'(exp_index)
          && item.desc.kind == SYM_DATA,
        "descriptor tag, index and kind");
    check(item.desc.lost == 1'(exp_lost), "lost flag");

    if (exp_lost != 0) begin
      check(item.h == '0 && item.csi == '0 && item.csi_ref == '0 && item.y == '0,
            "lost symbol carries no estimate");
    end else begin
      bit y_ok;
      y_ok = 1;
      for (int ant = 0; ant < NumAnt; ant++) begin
        y_ok &= (int'(item.y[ant].re) == y[2*ant]) && (int'(item.y[ant].im) == y[2*ant+1]);
      end
      check(y_ok, $sformatf("y of subcarrier %0d", freq));

      // Estimate against the exact model, which holds the prediction and the
      // running phase, and against the true channel
      err     = 0.0;
      ref_pow = 0.0;
      h_ok    = 1;
      for (int ant = 0; ant < NumAnt; ant++) begin
        real dre;
        real dim;
        dre = real'(item.h[ant].re) - ht[2*ant];
        dim = real'(item.h[ant].im) - ht[2*ant+1];
        err += dre * dre + dim * dim;
        ref_pow += ht[2*ant] * ht[2*ant] + ht[2*ant+1] * ht[2*ant+1];
        h_ok &= (int'(item.h[ant].re) == hm[2*ant]) && (int'(item.h[ant].im) == hm[2*ant+1]);
      end
      if ((freq >= 72) || (freq <= -72)) begin
        outer_err += err;
        outer_pow += ref_pow;
      end else begin
        inner_err += err;
        inner_pow += ref_pow;
      end
      if (!h_ok) begin
        model_misses++;
        if (model_misses < 10) begin
          $display(
              "estimate of f = %0d (symbol %0d of tag %0d, position %0d) differs from the model",
              freq, exp_index, exp_tag, out_count);
          for (int ant = 0; ant < NumAnt; ant++) begin
            $display("  antenna %0d: %0d %0d against %0d %0d", ant, item.h[ant].re, item.h[ant].im,
                     hm[2*ant], hm[2*ant+1]);
          end
        end
      end
      check(h_ok, $sformatf("estimate of f = %0d", freq));
      check(item.csi == CsiWidth'(csi), $sformatf(
            "CSI of f = %0d: %0d against %0d", freq, item.csi, csi));
      check(item.csi_ref == CsiWidth'(exp_csi_ref), $sformatf(
            "CSI_ref %0d against %0d", item.csi_ref, exp_csi_ref));
    end

    out_count++;
    if (item.final_bin) begin
      check(out_count == NumUsed, $sformatf("symbol carries %0d subcarriers", out_count));
      final_cycle[s] = cycle;
      // the prediction for two symbols on, as the tracking loop would send it
      pred_due.push_back(cycle + PredDelay);
      pred_sym.push_back(s);
      // The first data symbol starts while the least squares runs, so its
      // time counts from CSI_ref
      if (sym_fast[s] != 0) begin
        int took;
        int start;
        start = accept_cycle[s];
        if (sym_index[s] == 1 && ref_done_cycle > start) start = ref_done_cycle;
        took = cycle - start;
        if (took > worst_cycles) worst_cycles = took;
        $display("fast burst %0d symbol %0d (running phase %s): %0d cycles", sym_tag[s],
                 sym_index[s], (sym_leak[s] != 0) ? "on" : "off", took);
        check(took <= SymbolBudget, $sformatf("symbol took %0d cycles", took));
      end
      out_count = 0;
      out_sym++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_ready <= 1'b0;
      out_sym     = 0;
      out_count   = 0;
      stall_until = 0;
      stall_sym   = -1;
      if (expect_fd != 0) begin
        $fclose(expect_fd);
        expect_fd = $fopen({outdir, "/expect.txt"}, "r");
      end
    end else begin
      int s;
      s = data_symbol(out_sym);
      fast_sink = (s >= 0) && (sym_fast[s] != 0);
      eq_ready <= (fast_sink || ((next_random() % 100) < ReadyPercent)) && (cycle >= stall_until);
      if (eq_valid && eq_ready) begin
        // output stall from the first subcarrier of a stalled burst's last symbol
        if (eq.first && s >= 0 && sym_stall[s] != 0 && sym_index[s] == sym_nsym[s]) begin
          stall_until = cycle + StallCycles;
          stall_sym   = s;
        end
        if (eq.first && eq.desc.index == NsymWidth'(1) && !eq.desc.lost && s >= 0) begin
          int start;
          int took;
          start = (ifo_cycle[s-1] > first_bin_cycle[s]) ? ifo_cycle[s-1] : first_bin_cycle[s];
          // after a stall the least squares waits for the last output before it
          if (s >= 2 && sym_stall[s-2] != 0 && final_cycle[s-2] > start) begin
            start = final_cycle[s-2];
          end
          took = cycle - start;
          if (took > worst_ls) worst_ls = took;
          check(took <= LsBudget, $sformatf("first subcarrier %0d cycles after its inputs", took));
          if (sym_timed[s] != 0) begin
            int to_ref;
            int to_out;
            to_ref = ref_done_cycle - ifo_cycle[s-1];
            to_out = cycle - ifo_cycle[s-1];
            $display(
                "timed burst %0d (eps %0d): CSI_ref %0d, first output %0d cycles after the offset",
                sym_tag[s], sym_eps[s], to_ref, to_out);
            check(to_ref > 0 && to_ref <= RefBudget, $sformatf(
                  "CSI_ref %0d cycles after the integer offset", to_ref));
            check(to_out > to_ref && to_out <= FirstOutBudget, $sformatf(
                  "first output %0d cycles after the integer offset", to_out));
            timed_seen++;
          end
        end
        check_item(eq);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking loop against a plant
  // ---------------------------------------------------------------------------
  localparam real TwoPi         = 6.283185307179586;
  localparam real Turns16       = 65536.0;
  localparam real Turns20       = 1048576.0;
  localparam real Turns32       = 4294967296.0;
  localparam real SymbolRatio   = 1.25;
  localparam real PilotLevel    = 256.0;
  localparam real PilotNoise    = 1.0;
  localparam real NoiseSigmas   = 5.0;
  localparam real TransientLeft = 1.0e-4;
  localparam int BandEdge       = 440;
  localparam int OuterPilots    = 46;
  localparam int OuterPairs     = 44;
  localparam int FreqGain       = 52429;
  localparam int UpdateWait     = 80;
  localparam int MaxBurst       = 128;
  localparam int LongBurst      = 100;
  localparam int ShortBurst     = 40;

  logic          pilot_valid;
  pcn_pilot_t    pilot;
  logic          nco_valid;
  pcn_nco_upd_t  nco;
  logic          track_pred_valid;
  pcn_pred_upd_t track_pred;

  pcn_track u_track (
      .clk_i        (clk),
      .rst_ni       (track_rst_n),
      .pilot_valid_i(pilot_valid),
      .pilot_i      (pilot),
      .nco_valid_o  (nco_valid),
      .nco_o        (nco),
      .pred_valid_o (track_pred_valid),
      .pred_o       (track_pred)
  );

  int pilot_freqs    [NumPilots];
  int pilot_signs    [NumPilots];
  bit loop_done;
  int nco_total;
  int pred_total;

  // Plant state of one burst, indexed by symbol or window
  bit plant_lost     [MaxBurst+4];
  int plant_base     [MaxBurst+4];
  int plant_measured [MaxBurst+4];
  bit plant_has_freq [MaxBurst+4];
  int plant_freq     [MaxBurst+4];
  int window_freq    [MaxBurst+4];
  int window_phase   [MaxBurst+4];
  int windows_known;
  bit plant_has_pred [MaxBurst+4];
  int plant_thp      [MaxBurst+4];
  int plant_sgp      [MaxBurst+4];
  int plant_pred_from[MaxBurst+4];

  // The plant draws its own numbers, so the estimator sees the same read
  // grants and output stalls as without the loop.
  int unsigned plant_state = 32'h9e37_79b9;

  function automatic real plant_noise();
    plant_state ^= plant_state << 13;
    plant_state ^= plant_state >> 17;
    plant_state ^= plant_state << 5;
    return PilotNoise * (real'(plant_state % 65536) / 32768.0 - 1.0);
  endfunction

  always @(posedge clk or negedge track_rst_n) begin
    if (!track_rst_n) begin
      nco_total  <= 0;
      pred_total <= 0;
    end else begin
      if (nco_valid) nco_total <= nco_total + 1;
      if (track_pred_valid) pred_total <= pred_total + 1;
    end
  end

  function automatic void pilot_table();
    int j;
    int order_freqs[$];
    int used;
    logic [8:0] state;
    int bits[424];
    state = 9'h1ff;
    for (int i = 0; i < 424; i++) begin
      bits[i] = int'(state[8]);
      state   = {state[7:0], state[8] ^ state[4]};
    end
    // positive outer, negative outer, inner, each in increasing frequency
    for (int pass = 0; pass < 3; pass++) begin
      for (int u = 8; u < NumUsed; u += PilotSpacing) begin
        int freq;
        freq = (u < 440) ? u - 440 : u - 439;
        if ((pass == 0 && freq >= 72) || (pass == 1 && freq <= -72)
            || (pass == 2 && freq > -72 && freq < 72)) begin
          order_freqs.push_back(freq);
        end
      end
    end
    for (j = 0; j < NumPilots; j++) begin
      pilot_freqs[j] = order_freqs[j];
      used = (pilot_freqs[j] < 0) ? pilot_freqs[j] + 440 : pilot_freqs[j] + 439;
      pilot_signs[j] = bits[369+used/16];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Plant arithmetic
  // ---------------------------------------------------------------------------
  function automatic real wrap_turns(real turns, real span);
    return turns - span * $floor(turns / span + 0.5);
  endfunction

  function automatic int wrap16(int value);
    int low;
    low = value & 32'hffff;
    return (low >= 32768) ? low - 65536 : low;
  endfunction

  // Estimator's rotation of a subcarrier, 2^-16 turns
  function automatic int angle_of(int freq, int slope);
    return ((freq * slope + 8) >>> 4) & 32'hffff;
  endfunction

  // A(n), the phase that the NCO loop frequency adds to the mean of window n
  function automatic int window_at(int n);
    while (windows_known < n) begin
      int     k;
      longint step;
      k = windows_known + 1;
      window_freq[k] = plant_has_freq[k] ? plant_freq[k] : window_freq[k-1];
      step = 1280 * longint'(window_freq[k-1])
           + ((1023 * (longint'(window_freq[k]) - longint'(window_freq[k-1]))) >>> 1);
      window_phase[k] = int'(longint'(window_phase[k-1]) + step);
      windows_known = k;
    end
    return window_phase[n];
  endfunction

  function automatic real gain_of(int shift);
    return 1.0 / real'(1 << shift);
  endfunction

  // rms error of the prediction k symbols ahead, or of the rate for k = 0,
  // per unit of white measurement noise
  function automatic real noise_gain(int kp_shift, int ki_shift, int k);
    real phase;
    real rate;
    real innovation;
    real error;
    real sum;
    phase = 0.0;
    rate  = 0.0;
    sum   = 0.0;
    for (int t = 0; t < 4000; t++) begin
      innovation = ((t == 0) ? 1.0 : 0.0) - (phase + rate);
      phase += rate + gain_of(kp_shift) * innovation;
      rate  += gain_of(ki_shift) * innovation;
      error = (k == 0) ? rate : phase + real'(k) * rate;
      sum += error * error;
    end
    return $sqrt(sum);
  endfunction

  // Steady lag of the prediction k symbols ahead under a constant drift
  function automatic real prediction_lag(int kp_shift, int ki_shift, int k, real accel);
    return accel * real'(k * (k - 1)) / 2.0
         + (1.0 + real'(k - 1) * gain_of(kp_shift)) * accel / gain_of(ki_shift);
  endfunction

  // Steady lag of a window's loop frequency, j windows after the base of the
  // state that sent it
  function automatic real rate_lag(int kp_shift, int ki_shift, int j, real accel);
    return real'(j - 1) * accel + gain_of(kp_shift) / gain_of(ki_shift) * accel;
  endfunction

  // ---------------------------------------------------------------------------
  // One burst
  // ---------------------------------------------------------------------------
  // The truth is a carrier residual eps (spacings) and a sampling offset ppm,
  // each with a drift per symbol. Symbol m is presented as the estimator
  // would: turned by the NCO's window phase A(m) and against the prediction
  // sent for it, with updates taken by their apply index as the NCO and the
  // estimator take them.
  task automatic run_burst(input int serial, input int nsym, input int kp_shift,
                           input int ki_shift, input int settle, input real eps,
                           input real eps_drift, input real ppm, input real ppm_drift);
    real sigma_pilot;
    real sigma_phase;
    real sigma_edge;
    real phase_lag;
    real edge_lag;
    real carrier_lag;
    real worst_phase;
    real worst_edge;
    real worst_carrier;
    real worst_phase_bound;
    real worst_edge_bound;
    real worst_carrier_bound;
    int  gap;
    int  longest_gap;
    int  last_freq;
    int  checked;

    // measured symbols and the longest gap after the first
    plant_base[0] = 0;
    plant_measured[0] = 0;
    gap = 0;
    longest_gap = 0;
    for (int n = 1; n < MaxBurst + 4; n++) begin
      plant_base[n] = (n <= nsym && !plant_lost[n]) ? n : plant_base[n-1];
      plant_measured[n] = plant_measured[n-1] + ((n <= nsym && !plant_lost[n]) ? 1 : 0);
      gap = (plant_base[n] != n && plant_base[n] != 0) ? gap + 1 : 0;
      if (n <= nsym && gap > longest_gap) longest_gap = gap;
    end

    // windows 1 to 3 run without loop frequency
    for (int n = 0; n < MaxBurst + 4; n++) begin
      plant_has_freq[n] = 0;
      plant_has_pred[n] = 0;
      window_freq[n]    = 0;
      window_phase[n]   = 0;
    end
    windows_known = 1;
    last_freq = 0;
    checked = 0;

    // Bounds. A pilot part carries the uniform noise and its rounding. The
    // common phase averages 46 pilots, and the pair angle of each half
    // telescopes to its two end pilots, so the slope noise is that of four
    // pilots over 44 pairs of 16 subcarriers, plus the rounding of alpha.
    sigma_pilot = $sqrt(PilotNoise * PilotNoise / 3.0 + 1.0 / 12.0) / PilotLevel / TwoPi;
    sigma_phase = sigma_pilot / $sqrt(real'(OuterPilots));
    sigma_edge = 2.0 * sigma_pilot * BandEdge / (OuterPairs * PilotSpacing);
    sigma_edge = $sqrt(sigma_edge * sigma_edge + BandEdge * BandEdge / (12.0 * Turns20 * Turns20));
    // A gap leaves its extra lag for some symbols after it, so the lag of the
    // longest horizon holds for the whole burst.
    phase_lag = prediction_lag(kp_shift, ki_shift, longest_gap + 2, SymbolRatio * eps_drift);
    edge_lag = BandEdge * prediction_lag(kp_shift, ki_shift, longest_gap + 2,
                                         SymbolRatio * 1.0e-6 * ppm_drift);
    carrier_lag = rate_lag(kp_shift, ki_shift, longest_gap + 3, SymbolRatio * eps_drift);
    if (phase_lag < 0.0) phase_lag = -phase_lag;
    if (edge_lag < 0.0) edge_lag = -edge_lag;
    if (carrier_lag < 0.0) carrier_lag = -carrier_lag;
    worst_phase   = 0.0;
    worst_edge    = 0.0;
    worst_carrier = 0.0;
    worst_phase_bound   = 0.0;
    worst_edge_bound    = 0.0;
    worst_carrier_bound = 0.0;

    for (int m = 1; m <= nsym; m++) begin
      real truth_phase;
      real truth_slope;
      int  applied;
      int  thp;
      int  sgp;
      int  got_nco;
      int  got_pred;
      bit  lost;
      lost = plant_lost[m];

      // prediction and window phase of the symbol
      applied = window_at(m);
      thp = 0;
      sgp = 0;
      if (m >= 3) begin
        check(plant_has_pred[m], $sformatf("burst %0d: prediction for symbol %0d", serial, m));
        if (plant_has_pred[m]) begin
          thp = plant_thp[m];
          sgp = plant_sgp[m];
        end
      end
      truth_phase = SymbolRatio * (eps * m + eps_drift * m * (m + 1) / 2.0);
      truth_slope = SymbolRatio * 1.0e-6 * (ppm * m + ppm_drift * m * (m + 1) / 2.0);

      // residuals against the truth once settled
      if (m >= settle && plant_has_pred[m] && plant_base[plant_pred_from[m]] != 0) begin
        real phase_left;
        real edge_left;
        real carrier_left;
        real phase_bound;
        real edge_bound;
        real carrier_bound;
        real spread;
        int  horizon;
        horizon = m - plant_base[plant_pred_from[m]];
        phase_left = wrap_turns(truth_phase + real'(applied) / Turns32 - real'(thp) / Turns16, 1.0);
        edge_left = BandEdge * (truth_slope - real'(sgp) / Turns20);
        carrier_left = eps + eps_drift * m + 1024.0 * real'(window_freq[m]) / Turns32;
        spread = NoiseSigmas * noise_gain(kp_shift, ki_shift, horizon);
        phase_bound = phase_lag + spread * sigma_phase + 1.0 / Turns16 + TransientLeft;
        edge_bound = edge_lag + spread * sigma_edge + 0.5 * BandEdge / Turns20 + TransientLeft;
        spread = NoiseSigmas * noise_gain(kp_shift, ki_shift, 0);
        carrier_bound = (carrier_lag + spread * sigma_phase + TransientLeft) / SymbolRatio;
        checked++;
        if (phase_left < 0.0) phase_left = -phase_left;
        if (edge_left < 0.0) edge_left = -edge_left;
        if (carrier_left < 0.0) carrier_left = -carrier_left;
        check(phase_left <= phase_bound, $sformatf(
              "burst %0d symbol %0d: phase left %.2e turns, bound %.2e", serial, m, phase_left,
              phase_bound));
        check(edge_left <= edge_bound, $sformatf(
              "burst %0d symbol %0d: band-edge phase left %.2e turns, bound %.2e", serial, m,
              edge_left, edge_bound));
        check(carrier_left <= carrier_bound, $sformatf(
              "burst %0d window %0d: carrier left %.2e spacings, bound %.2e", serial, m,
              carrier_left, carrier_bound));
        if (phase_left > worst_phase) begin
          worst_phase = phase_left;
          worst_phase_bound = phase_bound;
        end
        if (edge_left > worst_edge) begin
          worst_edge = edge_left;
          worst_edge_bound = edge_bound;
        end
        if (carrier_left > worst_carrier) begin
          worst_carrier = carrier_left;
          worst_carrier_bound = carrier_bound;
        end
      end

      // pilots
      for (int j = 0; j < NumPilots; j++) begin
        real turns;
        real sign;
        turns = truth_phase + real'(applied) / Turns32 + truth_slope * real'(pilot_freqs[j])
              - real'(thp + angle_of(pilot_freqs[j], sgp)) / Turns16;
        sign = (pilot_signs[j] != 0) ? -1.0 : 1.0;
        @(posedge clk);
        pilot_valid <= 1'b1;
        pilot.freq <= FreqWidth'(pilot_freqs[j]);
        pilot.pilot_sign <= 1'(pilot_signs[j]);
        pilot.first <= 1'b0;
        pilot.final_bin <= 1'b0;
        pilot.desc <= '0;
        pilot.desc.ctx.serial <= SerialWidth'(serial);
        pilot.desc.ctx.nsym <= NsymWidth'(nsym);
        pilot.desc.ctx.loop_kp_shift <= 4'(kp_shift);
        pilot.desc.ctx.loop_ki_shift <= 4'(ki_shift);
        pilot.desc.index <= NsymWidth'(m);
        pilot.desc.kind <= SYM_DATA;
        pilot.desc.lost <= lost;
        if (lost) begin
          pilot.value <= '0;
        end else begin
          pilot.value.re <= 16'(int'(sign * PilotLevel * $cos(TwoPi * turns) + plant_noise()));
          pilot.value.im <= 16'(int'(sign * PilotLevel * $sin(TwoPi * turns) + plant_noise()));
        end
        @(posedge clk);
        pilot_valid <= 1'b0;
        repeat (2) @(posedge clk);
      end

      // updates of the symbol
      got_nco  = 0;
      got_pred = 0;
      repeat (UpdateWait) begin
        @(posedge clk);
        if (nco_valid) begin
          int index;
          index = int'(nco.apply_index);
          got_nco++;
          check(nco.serial == SerialWidth'(serial) && index == m + 3, $sformatf(
                "burst %0d symbol %0d: NCO update for window %0d", serial, m, index));
          check(nco.phase == '0, "NCO update without phase step");
          if (plant_base[m] == 0) begin
            check(nco.freq == '0, $sformatf("burst %0d symbol %0d: F restarts at zero", serial, m));
          end else if (lost) begin
            check(int'(nco.freq) == last_freq, $sformatf(
                  "burst %0d lost symbol %0d holds F", serial, m));
          end
          if (nco.serial == SerialWidth'(serial) && index <= nsym && index > m) begin
            plant_has_freq[index] = 1;
            plant_freq[index]     = int'(nco.freq);
          end
          last_freq = int'(nco.freq);
        end
        if (track_pred_valid) begin
          int index;
          index = int'(track_pred.apply_index);
          got_pred++;
          check(track_pred.serial == SerialWidth'(serial) && index == m + 2, $sformatf(
                "burst %0d symbol %0d: prediction for symbol %0d", serial, m, index));
          // weighted from the second measured symbol on
          check(track_pred.weighted == (plant_measured[m] >= 2), $sformatf(
                "burst %0d symbol %0d: weighted %0d", serial, m, track_pred.weighted));
          if (plant_base[m] == 0) begin
            check(track_pred.phase == '0 && track_pred.slope == '0, $sformatf(
                  "burst %0d symbol %0d: prediction from the cleared state", serial, m));
          end
          if (track_pred.serial == SerialWidth'(serial) && index <= nsym) begin
            plant_has_pred[index]  = 1;
            plant_thp[index]       = int'(track_pred.phase);
            plant_sgp[index]       = int'(track_pred.slope);
            plant_pred_from[index] = m;
          end
        end
      end
      check(got_nco == 1, $sformatf("burst %0d symbol %0d: %0d NCO updates", serial, m, got_nco));
      check(got_pred == ((m + 2 <= nsym) ? 1 : 0), $sformatf(
            "burst %0d symbol %0d: %0d predictions with NSYM %0d", serial, m, got_pred, nsym));

      // A lost symbol predicts from the state of the symbol before, one symbol
      // further on. F gives Omega to within 1,280 (2^-32 turns), a fiftieth of
      // the prediction's step.
      if (lost && m >= 2 && plant_base[m] != 0 && m + 2 <= nsym
          && plant_has_pred[m+1] && plant_has_pred[m+2]) begin
        real omega;
        real advance;
        real step_error;
        omega = (0.5 - real'(last_freq)) * real'(1 << 26) / real'(FreqGain);
        advance = (omega + real'(window_at(m + 2) - window_at(m + 1))) / Turns16;
        step_error = wrap_turns(real'(plant_thp[m+2] - plant_thp[m+1]) - advance, Turns16);
        check(step_error < 1.02 && step_error > -1.02, $sformatf(
              "burst %0d lost symbol %0d: phase advances %0d against %.1f", serial, m,
              wrap16(plant_thp[m+2] - plant_thp[m+1]), advance));
        // two lost in a row: three predictions on one straight line
        if (m >= 3 && plant_lost[m-1] && plant_has_pred[m]) begin
          real bend;
          int  slope_bend;
          bend = wrap_turns(
              real'(plant_thp[m+2] - 2 * plant_thp[m+1] + plant_thp[m])
              - real'(window_at(m + 2) - 2 * window_at(m + 1) + window_at(m)) / Turns16, Turns16);
          slope_bend = plant_sgp[m+2] - 2 * plant_sgp[m+1] + plant_sgp[m];
          check(bend <= 2.0 && bend >= -2.0 && slope_bend <= 1 && slope_bend >= -1, $sformatf(
                "burst %0d lost symbols %0d and %0d: predictions bend by %.1f and %0d", serial,
                m - 1, m, bend, slope_bend));
        end
      end
    end

    $display(
        "loop burst %0d (KP_SHIFT %0d, KI_SHIFT %0d) from symbol %0d: phase %.2e turns (bound %.2e), band edge %.2e turns (%.2e), carrier %.2e spacings (%.2e)",
        serial, kp_shift, ki_shift, settle, worst_phase, worst_phase_bound, worst_edge,
        worst_edge_bound, worst_carrier, worst_carrier_bound);
    check(checked == nsym - settle + 1, $sformatf(
          "burst %0d: %0d symbols checked against the truth", serial, checked));
  endtask

  function automatic void set_lost(int first, int last);
    for (int m = first; m <= last; m++) plant_lost[m] = 1;
  endfunction

  function automatic void clear_lost();
    for (int m = 0; m < MaxBurst + 4; m++) plant_lost[m] = 0;
  endfunction

  // Register defaults first, then a new serial with KP_SHIFT 1 and KI_SHIFT 2
  // whose first two symbols are lost. The transient shrinks by the pole radius
  // per symbol, 0.87 and 0.71, and is below 10^-4 turns by symbols 50 and 24.
  initial begin
    pilot_valid = 1'b0;
    pilot       = '0;
    loop_done   = 0;
    pilot_table();
    wait (rst_n);
    repeat (10) @(posedge clk);

    clear_lost();
    set_lost(6, 6);
    set_lost(9, 10);
    set_lost(64, 64);
    set_lost(80, 81);
    set_lost(99, 99);
    run_burst(5, LongBurst, 2, 5, 50, 0.014, 2.0e-5, 20.0, 0.02);

    clear_lost();
    set_lost(1, 2);
    set_lost(7, 7);
    set_lost(28, 28);
    set_lost(33, 34);
    run_burst(6, ShortBurst, 1, 2, 24, -0.012, -2.0e-5, -15.0, -0.03);

    repeat (UpdateWait) @(posedge clk);
    check(nco_total == LongBurst + ShortBurst && pred_total == LongBurst + ShortBurst - 4,
          $sformatf("%0d NCO updates and %0d predictions in all", nco_total, pred_total));
    loop_done = 1;
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    passed       = 0;
    failed       = 0;
    cycle        = 0;
    out_sym      = 0;
    out_count    = 0;
    outer_err    = 0.0;
    outer_pow    = 0.0;
    inner_err    = 0.0;
    inner_pow    = 0.0;
    worst_cycles = 0;
    worst_ls     = 0;
    model_misses = 0;
    timed_seen   = 0;
    reset_count  = 0;
    rst_n        = 1'b0;
    track_rst_n  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n       = 1'b1;
    track_rst_n = 1'b1;

    // reset in mid-traffic, after which the whole sequence runs again
    wait (cycle >= ResetCycle);
    @(posedge clk);
    $display("reset at cycle %0d, data symbol %0d, subcarrier %0d", cycle, out_sym, out_count);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_count = 1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  int data_symbols;

  initial begin
    real outer_db;
    real inner_db;
    wait (num_symbols > 0);
    data_symbols = 0;
    for (int s = 0; s < num_symbols; s++) begin
      if (sym_kind[s] == 1) data_symbols++;
    end
    wait (rst_n);
    while ((out_sym < data_symbols || !loop_done || release_sym < num_symbols || reset_count == 0)
           && cycle < Watchdog) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(cycle < Watchdog, "finished before the watchdog");
    check(out_sym == data_symbols, $sformatf("%0d of %0d data symbols sent", out_sym, data_symbols
          ));
    check(release_sym == num_symbols, "every slot released");
    check(model_misses == 0, $sformatf("%0d estimates away from the model", model_misses));
    outer_db = 10.0 * $log10(outer_err / outer_pow);
    inner_db = 10.0 * $log10(inner_err / inner_pow);
    $display(
        "estimate error: outer %.1f dB, inner %.1f dB; worst symbol %0d cycles; first subcarrier %0d cycles after its inputs",
        outer_db, inner_db, worst_cycles, worst_ls);
    check(outer_db < OuterBoundDb, "outer estimate error bound");
    check(inner_db < InnerBoundDb, "inner estimate error bound");
    check(inner_db < outer_db + InnerMarginDb, "inner region within a few dB of the outer");
    check(loop_ok == 1, "loop stability script");
    check(timed_seen >= 3, $sformatf("%0d timed bursts measured", timed_seen));
    check(stall_sym >= 0 && stall_sym + 1 < num_symbols && sym_kind[stall_sym+1] == 0,
          "stall before a training symbol");
    if (stall_sym >= 0 && stall_sym + 1 < num_symbols) begin
      int train;
      train = stall_sym + 1;
      $display("stall until cycle %0d: integer offset at %0d, training taken at %0d", stall_until,
               ifo_cycle[train], accept_cycle[train]);
      check(ifo_cycle[train] < stall_until, "integer offset held during the stall");
      check(accept_cycle[train] > stall_until, "training symbol waits for the stalled symbol");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_chest failed");
    end
    $finish;
  end

endmodule
