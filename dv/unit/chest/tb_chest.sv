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
  localparam int FirstOutBudget = 770;
  localparam int LoopSymbols = 90;
  localparam int LoopLost = 40;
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
  // Tracking loop with a plant model
  // ---------------------------------------------------------------------------
  logic          pilot_valid;
  pcn_pilot_t    pilot;
  logic          nco_valid;
  pcn_nco_upd_t  nco;
  logic          track_slope_valid;
  pcn_pred_upd_t track_slope;

  pcn_track u_track (
      .clk_i        (clk),
      .rst_ni       (track_rst_n),
      .pilot_valid_i(pilot_valid),
      .pilot_i      (pilot),
      .nco_valid_o  (nco_valid),
      .nco_o        (nco),
      .pred_valid_o (track_slope_valid),
      .pred_o       (track_slope)
  );

  localparam real TwoPi = 6.283185307179586;
  int pilot_freqs[NumPilots];
  int pilot_signs[NumPilots];
  bit loop_done;
  real final_theta;
  real final_alpha;
  real final_freq_err;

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

  task automatic run_loop(input int serial, input int symbols, input real offset, input real phase0,
                          input real slope0, input real drift, input bit expect_zero);
    // plant state: NCO phase and frequency, estimator slope
    real nco_freq  [0:255];
    real nco_step  [0:255];
    real est_step  [0:255];
    bit  have_nco  [0:255];
    bit  have_slope[0:255];
    real phase_acc;
    real freq_now;
    real est_slope;
    real theta;
    real alpha;
    int  got_nco;
    int  got_slope;
    int  prev_freq;
    for (int m = 0; m < 256; m++) begin
      have_nco[m]   = 0;
      have_slope[m] = 0;
    end
    phase_acc = 0.0;
    freq_now  = 0.0;
    est_slope = 0.0;
    prev_freq = 0;
    for (int m = 1; m <= symbols; m++) begin
      real truth;
      bit  lost;
      lost = (m == LoopLost);
      // apply updates that are due
      if (m > 1) begin
        phase_acc += 1280.0 * freq_now;
      end
      if (have_nco[m]) begin
        freq_now = nco_freq[m];
        phase_acc += nco_step[m];
      end
      if (have_slope[m]) begin
        est_slope += est_step[m];
      end
      truth = phase0 + offset * (real'(m) + 511.5 / 1280.0);
      // The NCO adds its phase and rate to the rotation it applies
      theta = truth + phase_acc + 511.5 * freq_now;
      alpha = slope0 + drift * real'(m) - est_slope;

      for (int j = 0; j < NumPilots; j++) begin
        real angle;
        real noise_re;
        real noise_im;
        angle = TwoPi * (theta + alpha * real'(pilot_freqs[j]));
        noise_re = real'(int'(next_random() % 9) - 4);
        noise_im = real'(int'(next_random() % 9) - 4);
        @(posedge clk);
        pilot_valid <= 1'b1;
        pilot.freq <= FreqWidth'(pilot_freqs[j]);
        pilot.pilot_sign <= 1'(pilot_signs[j]);
        pilot.first <= 1'b0;
        pilot.final_bin <= 1'b0;
        pilot.desc <= '0;
        pilot.desc.ctx.serial <= SerialWidth'(serial);
        pilot.desc.ctx.loop_kp_shift <= 4'd2;
        pilot.desc.ctx.loop_ki_shift <= 4'd5;
        pilot.desc.index <= NsymWidth'(m);
        pilot.desc.kind <= SYM_DATA;
        pilot.desc.lost <= lost;
        if (lost) begin
          pilot.value <= '0;
        end else begin
          real sign;
          sign = (pilot_signs[j] != 0) ? -1.0 : 1.0;
          pilot.value.re <= 16'($rtoi(sign * 256.0 * $cos(angle) + noise_re));
          pilot.value.im <= 16'($rtoi(sign * 256.0 * $sin(angle) + noise_im));
        end
        @(posedge clk);
        pilot_valid <= 1'b0;
        repeat (2) @(posedge clk);
      end

      // exactly one update of each kind
      got_nco   = 0;
      got_slope = 0;
      repeat (80) begin
        @(posedge clk);
        if (nco_valid) begin
          got_nco++;
          check(nco.serial == SerialWidth'(serial) && nco.apply_index == NsymWidth'(m + 3),
                "NCO update serial and apply index");
          if (m + 3 < 256) begin
            have_nco[m+3] = 1;
            nco_freq[m+3] = real'(nco.freq) / 4294967296.0;
            nco_step[m+3] = real'(nco.phase) / 4294967296.0;
          end
          if (lost) begin
            check(nco.phase == '0 && int'(nco.freq) == prev_freq, "lost symbol holds the NCO");
          end
          // the previous burst left about 33,500 in the frequency
          if (expect_zero && m == 1) begin
            check(
                int'(nco.freq) < 1000 && int'(nco.freq) > -1000
                  && int'(nco.phase) < (1 << 22) && int'(nco.phase) > -(1 << 22),
                "loop state restarts at a new burst");
          end
          prev_freq = int'(nco.freq);
        end
        if (track_slope_valid) begin
          got_slope++;
          check(
              track_slope.serial == SerialWidth'(serial)
                && track_slope.apply_index == NsymWidth'(m + 2),
              "slope update serial and apply index");
          if (m + 2 < 256) begin
            have_slope[m+2] = 1;
            est_step[m+2]   = real'(track_slope.slope) / 1048576.0;
          end
          if (lost) begin
            check(track_slope.slope == '0, "no slope correction for a lost symbol");
          end
          if (expect_zero && m == 1) begin
            check(int'(track_slope.slope) <= 1 && int'(track_slope.slope) >= -1,
                  "slope restarts at a new burst");
          end
        end
      end
      check(got_nco == 1 && got_slope == 1, $sformatf("one update of each kind for symbol %0d", m));
    end
    final_theta    = theta;
    final_alpha    = alpha;
    final_freq_err = freq_now * 1280.0 + offset;
  endtask

  initial begin
    pilot_valid = 1'b0;
    pilot       = '0;
    loop_done   = 0;
    pilot_table();
    wait (rst_n);
    repeat (10) @(posedge clk);
    // residual offset of 0.01 turns per symbol, a slope of 3 x 2^-16 turns
    // per subcarrier that drifts by 0.02 x 2^-16 per symbol
    run_loop(5, LoopSymbols, 0.01, 0.1, 3.0 / 65536.0, 0.02 / 65536.0, 0);
    $display(
        "loop: residual phase %.5f turns, slope %.3f x 2^-16, frequency error %.6f turns per symbol",
        final_theta, final_alpha * 65536.0, final_freq_err);
    check(final_theta < 0.003 && final_theta > -0.003, "loop phase converged");
    check(final_alpha * 65536.0 < 1.0 && final_alpha * 65536.0 > -1.0, "loop slope converged");
    check(final_freq_err < 2.0e-4 && final_freq_err > -2.0e-4, "loop frequency converged");
    // new burst with no residual: the state must start from zero
    run_loop(6, 3, 0.0, 0.0, 0.0, 0.0, 1);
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
