// =============================================================================
// tb_specbuf.sv : spectrum buffer slots, progress, reads and release
// =============================================================================

module tb_specbuf;
  import pcn_pkg::*;

  localparam int BlockLength = FftSize * NumAnt;
  localparam int NumBlocks = 12;
  localparam int WatchdogCycles = 400_000;
  localparam int ReadLatency = 2;
  localparam int InValidPercent = 85;
  localparam int ReadPercent = 60;

  // Symbols 2 and 3 are kept after their last read long enough for the
  // source to meet two held slots, once with a flush block.
  localparam int HoldCycles = 12000;

  logic                            clk;
  logic                            rst_n;
  logic                            in_valid;
  pcn_fbin_t                       in_data;
  logic                            in_ready;
  logic                            sym_valid;
  pcn_spec_sym_t                   sym;
  logic                            sym_ready;
  logic          [1:0][BinWidth:0] progress;
  logic                            rd_valid;
  pcn_spec_req_t                   rd_req;
  logic                            rd_ready;
  logic                            rsp_valid;
  pcn_spec_rsp_t                   rsp;
  logic                            release_valid;
  logic                            release_slot;

  int                              cycle;
  int                              passed;
  int                              failed;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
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
      $display("FAIL: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  pcn_specbuf u_specbuf (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sleep_i       (1'b0),
      .in_valid_i    (in_valid),
      .in_i          (in_data),
      .in_ready_o    (in_ready),
      .sym_valid_o   (sym_valid),
      .sym_o         (sym),
      .sym_ready_i   (sym_ready),
      .progress_o    (progress),
      .rd_req_valid_i(rd_valid),
      .rd_req_i      (rd_req),
      .rd_req_ready_o(rd_ready),
      .rd_rsp_valid_o(rsp_valid),
      .rd_rsp_o      (rsp),
      .release_i     (release_valid),
      .release_slot_i(release_slot)
  );

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  pcn_sym_kind_e kinds      [NumBlocks];
  pcn_sym_desc_t descs      [NumBlocks];
  pcn_iq_t       content    [NumBlocks] [BlockLength];
  int            stored_list[        $];
  bit            hold_symbol[NumBlocks];

  initial begin
    automatic
    pcn_sym_kind_e
    pattern[NumBlocks] = '{
        SYM_TRAINING,
        SYM_DATA,
        SYM_DATA,
        SYM_DATA,
        SYM_FLUSH,
        SYM_TRAINING,
        SYM_DATA,
        SYM_FLUSH,
        SYM_FLUSH,
        SYM_TRAINING,
        SYM_DATA,
        SYM_FLUSH
    };
    void'($urandom(7));
    for (int b = 0; b < NumBlocks; b++) begin
      kinds[b]              = pattern[b];
      descs[b]              = '0;
      descs[b].kind         = pattern[b];
      descs[b].index        = NsymWidth'(b);
      descs[b].ctx.tag      = TagWidth'($urandom_range(7));
      descs[b].ctx.fft_exp  = ExpWidth'($urandom_range(10));
      descs[b].ctx.eps_applied = FracWidth'($urandom);
      for (int p = 0; p < BlockLength; p++) begin
        content[b][p] = pattern[b] == SYM_FLUSH ? '0 : pcn_iq_t'($urandom);
      end
      if (pattern[b] != SYM_FLUSH) stored_list.push_back(b);
    end
    hold_symbol[2] = 1'b1;
    hold_symbol[3] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  int src_block;
  int src_pos;
  bit source_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data  <= '0;
    end else if (!source_done) begin
      if (in_valid && in_ready) begin
        if (src_pos == BlockLength - 1) begin
          src_pos = 0;
          src_block++;
        end else begin
          src_pos++;
        end
      end
      if (src_block == NumBlocks) begin
        source_done = 1'b1;
        in_valid <= 1'b0;
      end else if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else if ($urandom_range(99) < InValidPercent) begin
        in_valid             <= 1'b1;
        in_data              <= '0;
        in_data.data         <= content[src_block][src_pos];
        in_data.ant          <= 2'(src_pos % NumAnt);
        in_data.bin          <= BinWidth'(src_pos / NumAnt);
        in_data.first        <= src_pos == 0;
        in_data.final_sample <= src_pos == BlockLength - 1;
        in_data.desc         <= descs[src_block];
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot model and input checks
  // ---------------------------------------------------------------------------
  bit model_busy[2];
  bit model_next;
  int model_slot_block[2];
  int written_bins[2];
  int slot_writer;
  int full_stalls;
  int flush_accepts_while_full;

  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      automatic bit stored = in_data.desc.kind != SYM_FLUSH;
      automatic bit expect_ready = !(in_data.first && stored && model_busy[model_next]);
      if (in_ready != expect_ready) begin
        check(1'b0, $sformatf(
              "in_ready_o %0d, expected %0d at cycle %0d", in_ready, expect_ready, cycle));
      end
      if (!in_ready && in_data.first && model_busy[0] && model_busy[1]) full_stalls++;
      if (in_ready && in_data.first && !stored && model_busy[0] && model_busy[1]) begin
        flush_accepts_while_full++;
      end

      if (in_ready) begin
        if (in_data.first) begin
          slot_writer = stored ? int'(model_next) : -1;
          if (stored) begin
            model_busy[model_next]       = 1'b1;
            model_slot_block[model_next] = src_block;
            written_bins[model_next]     = 0;
            model_next                   = !model_next;
          end
        end
        if (slot_writer >= 0 && in_data.ant == 2'(NumAnt - 1)) written_bins[slot_writer]++;
      end
    end

    // the release takes effect from the next cycle on
    if (rst_n && release_valid) model_busy[release_slot] = 1'b0;

    // progress never ahead of the accepted bins and at most one behind
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (model_busy[s] && (int'(progress[s]) > written_bins[s] ||
                              int'(progress[s]) < written_bins[s] - 1)) begin
          check(1'b0, $sformatf(
                "slot %0d progress %0d with %0d bins accepted", s, progress[s], written_bins[s]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port rule
  // ---------------------------------------------------------------------------
  // Each bin is written in the cycle after its antenna 3 is accepted, and a
  // read is refused exactly when it asks for the slot of that write.
  bit write_now;
  bit write_next;
  int write_now_slot;
  int write_next_slot;
  int cross_reads;
  int same_refusals;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_now  = 1'b0;
      write_next = 1'b0;
    end else begin
      write_now       = write_next;
      write_now_slot  = write_next_slot;
      write_next      = in_valid && in_ready && in_data.ant == 2'(NumAnt - 1) && slot_writer >= 0;
      write_next_slot = slot_writer;

      if (rd_valid) begin
        automatic bit expect_ready = !(write_now && write_now_slot == int'(rd_req.slot));
        if (rd_ready != expect_ready) begin
          check(1'b0, $sformatf(
                "rd_req_ready_o %0d, expected %0d for slot %0d at cycle %0d",
                rd_ready,
                expect_ready,
                rd_req.slot,
                cycle
                ));
        end
        if (rd_ready && write_now) cross_reads++;
        if (!rd_ready) same_refusals++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  // Reads both slots at once, as the estimator does with a training slot and
  // a trailing data symbol. A training slot is read only once it is full, a
  // data slot in bin order as soon as progress shows the bin. Each slot is
  // released after its last response.
  typedef struct {
    int cycle;
    int slot;
    int block;
    int bin;
  } pending_t;

  pending_t pending        [$];
  int       sym_count;
  bit       reading        [2];
  int       read_block     [2];
  int       read_bin       [2];
  bit       wait_full      [2];
  bit       release_due    [2];
  int       hold_left      [2];
  int       responses;
  int       mismatches;
  int       overlap_cycles;

  function automatic bit readable(int slot);
    return reading[slot] && read_bin[slot] < FftSize && int'(progress[slot]) > read_bin[slot] &&
        (!wait_full[slot] || int'(progress[slot]) == FftSize);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_ready     <= 1'b0;
      rd_valid      <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      release_valid <= 1'b0;

      // announcement
      if (sym_valid && sym_ready && sym_count >= stored_list.size()) begin
        check(1'b0, $sformatf(
              "announcement %0d with only %0d stored blocks", sym_count, stored_list.size()));
      end else if (sym_valid && sym_ready) begin
        automatic int expected_block = stored_list[sym_count];
        check(sym.desc == descs[expected_block], $sformatf(
              "announcement %0d carries the wrong descriptor", sym_count));
        check(sym.slot == 1'(sym_count % 2), $sformatf(
              "announcement %0d in slot %0d", sym_count, sym.slot));
        check(progress[sym.slot] >= 1, "announcement before its first bin was written");
        check(!reading[sym.slot] && !release_due[sym.slot], $sformatf(
              "announcement %0d for slot %0d, which is still read", sym_count, sym.slot));
        reading[sym.slot]    = 1'b1;
        read_block[sym.slot] = expected_block;
        read_bin[sym.slot]   = 0;
        wait_full[sym.slot]  = sym.desc.kind == SYM_TRAINING;
        sym_count++;
      end

      // read request
      if (rd_valid && rd_ready) begin
        pending.push_back('{cycle, rd_req.slot, read_block[rd_req.slot], read_bin[rd_req.slot]});
        read_bin[rd_req.slot]++;
      end

      // response
      if (rsp_valid) begin
        automatic pending_t head;
        automatic pcn_iq_vec_t expected;
        if (pending.size() == 0) begin
          check(1'b0, "response without a request");
        end else begin
          head = pending.pop_front();
          for (int a = 0; a < NumAnt; a++) expected[a] = content[head.block][head.bin*NumAnt+a];
          if (cycle - head.cycle != ReadLatency) begin
            check(1'b0, $sformatf("read latency %0d", cycle - head.cycle));
          end
          if (rsp.y != expected) begin
            if (mismatches < 8) begin
              $display("block %0d bin %0d: got %h expected %h", head.block, head.bin, rsp.y,
                       expected);
            end
            mismatches++;
          end
          responses++;
          if (head.bin == FftSize - 1) begin
            release_due[head.slot] = 1'b1;
            hold_left[head.slot]   = hold_symbol[head.block] ? HoldCycles : $urandom_range(30);
            reading[head.slot]     = 1'b0;
          end
        end
      end

      if (reading[0] && reading[1]) overlap_cycles++;

      // release after the hold, one slot per cycle
      begin
        automatic bit released = 1'b0;
        for (int slot = 0; slot < 2; slot++) begin
          if (release_due[slot]) begin
            if (hold_left[slot] > 0) begin
              hold_left[slot]--;
            end else if (!released) begin
              release_valid <= 1'b1;
              release_slot  <= 1'(slot);
              release_due[slot] = 1'b0;
              released = 1'b1;
            end
          end
        end
      end

      sym_ready <= !(reading[0] && reading[1]) && $urandom_range(99) < 50;

      // next request, only for a bin already written, from either slot
      if (rd_valid && !rd_ready) begin
        rd_valid <= 1'b1;
      end else if ((readable(0) || readable(1)) && $urandom_range(99) < ReadPercent) begin
        automatic
        int
        slot = readable(
            0
        ) && readable(
            1
        ) ? int'($urandom_range(
            1
        )) : readable(
            1
        ) ? 1 : 0;
        rd_valid    <= 1'b1;
        rd_req.slot <= 1'(slot);
        rd_req.bin  <= BinWidth'(read_bin[slot]);
      end else begin
        rd_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End
  // ---------------------------------------------------------------------------
  initial begin
    cycle  = 0;
    passed = 0;
    failed = 0;
    wait (rst_n);
    wait (source_done && sym_count == stored_list.size() && !reading[0] && !reading[1] &&
          !release_due[0] && !release_due[1] && pending.size() == 0);
    repeat (10) @(posedge clk);
    check(responses == stored_list.size() * FftSize, $sformatf(
          "%0d responses, expected %0d", responses, stored_list.size() * FftSize));
    check(mismatches == 0, $sformatf("%0d response mismatches", mismatches));
    check(full_stalls > 0, "the source never met two held slots");
    check(flush_accepts_while_full > 0, "no flush block arrived while both slots were held");
    check(!sym_valid, "announcement of a flush block");
    check(overlap_cycles > 0, "the two slots were never read at the same time");
    check(cross_reads > 0, "no read was accepted during a write of the other slot");
    check(same_refusals > 0, "no read met a write of its own slot");
    $display("%0d stall cycles with both slots held", full_stalls);
    $display("%0d reads during a write of the other slot, %0d refused by a write of their own",
             cross_reads, same_refusals);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("spectrum buffer test failed");
    $finish;
  end

endmodule
