// =============================================================================
// pcn_tb_apb_host.sv : APB4 host running the register program
// =============================================================================

module pcn_tb_apb_host
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input  logic                clk_i,
  output logic                rst_no,
  output logic                rfic_run_o,
  output logic                psel_o,
  output logic                penable_o,
  output logic                pwrite_o,
  output logic [11:0]         paddr_o,
  output logic [31:0]         pwdata_o,
  output logic [3:0]          pstrb_o,
  output logic [2:0]          pprot_o,
  input  logic                pready_i,
  input  logic [31:0]         prdata_i,
  input  logic                pslverr_i,
  input  logic                irq_i,
  input  logic                packet_open_i
);

  localparam int InitialReset = 8;
  localparam int SyncStages   = 2;
  localparam int IrqPoll      = 8;
  localparam int QueueDepth   = 8;

  // A SAMPLE_COUNT read may return the count as it stood up to two edges
  // before the completing edge (a register at the sample input and read data
  // taken in the setup cycle), so it may miss the last strobe.
  localparam int SampleCountLag = 2;

  // register map as the testbench knows it
  localparam logic [11:0] AddrRxCtrl      = 12'h004;
  localparam logic [11:0] AddrJobStart    = 12'h00C;
  localparam logic [11:0] AddrRxJob       = 12'h010;
  localparam logic [11:0] AddrQueueStatus = 12'h014;
  localparam logic [11:0] AddrIrqStatus   = 12'h018;
  localparam logic [11:0] AddrIrqEnable   = 12'h01C;
  localparam logic [11:0] AddrErrStatus   = 12'h020;
  localparam logic [11:0] AddrSampleCount = 12'h024;

  localparam logic [11:0] AddrTrackCfg    = 12'h09C;

  // TRACK_CFG refuses a write that would leave CP_WEIGHT above 16
  localparam int          CpWeightWidth = 5;
  localparam int          CpWeightMax   = 16;

  // SYNC_TIMING to SYNC_APPLIED, one snapshot
  localparam int          NumSyncReads  = 6;

  localparam int IrqSyncDone   = 0;
  localparam int IrqJobTimeout = 2;
  localparam int ErrQueueFull  = 0;

  // Writable fields of the RW registers. RX_CTRL and RX_JOB are left out,
  // because their writes arm the block and push jobs.
  localparam int          NumRw = 15;
  localparam logic [11:0] RwAddr[NumRw] = '{
    12'h008, 12'h00C, 12'h01C, 12'h080, 12'h084, 12'h088, 12'h08C,
    12'h090, 12'h094, 12'h098, 12'h09C, 12'h0A0, 12'h0A4, 12'h0A8, 12'h0AC
  };
  localparam logic [31:0] RwFields[NumRw] = '{
    32'h03FF_7F7F,  // RX_CFG
    32'hFFFF_FFFF,  // JOB_START
    32'h0000_001F,  // IRQ_ENABLE
    32'h00FF_FFFF,  // LISTEN_CFG
    32'h3FFF_FFFF,  // FINE_CFG
    32'hFFFF_7F03,  // AGC_CFG
    32'h0FFF_7F7F,  // AGC_LIMITS
    32'h0000_FFFF,  // FAULT_CFG
    32'h00FF_FFFF,  // RX_TUNE
    32'h0000_0F0F,  // ACQ_TUNE
    32'h00F3_FF1F,  // TRACK_CFG
    32'hFFFF_FFFF,  // IQ_CORR0
    32'hFFFF_FFFF,  // IQ_CORR1
    32'hFFFF_FFFF,  // IQ_CORR2
    32'hFFFF_FFFF   // IQ_CORR3
  };

  logic [TagWidth-1:0]    next_tag;
  logic [4:0]             irq_enable;
  logic [TimeWidth-1:0]   window_start;
  logic [31:0]            rx_job;
  bit                     armed;
  int unsigned            done_taken[NumTags];
  int unsigned            random_state;
  logic [1:0]             irq_history;

  // job queue model
  int unsigned            left_if_disarmed;
  int unsigned            events_seen;
  bit                     queue_known;
  bit                     full_expected;
  bit                     sync_fresh;
  logic [31:0]            last_sync_freq;

  // coverage samples
  logic [4:0]             cov_status;
  logic                   cov_pslverr;
  logic                   cov_busy;

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  covergroup cg_irq_bits;
    cp_sync_done: coverpoint cov_status[0] {bins seen = {1};}
    cp_job_done: coverpoint cov_status[1] {bins seen = {1};}
    cp_job_timeout: coverpoint cov_status[2] {bins seen = {1};}
    cp_listen_fault: coverpoint cov_status[3] {bins seen = {1};}
    cp_error: coverpoint cov_status[4] {bins seen = {1};}
  endgroup

  covergroup cg_pslverr;
    cp_pslverr: coverpoint cov_pslverr {bins seen = {1};}
  endgroup

  covergroup cg_reset;
    cp_during_job: coverpoint cov_busy {bins idle = {0}; bins during_job = {1};}
  endgroup

  cg_irq_bits cov_irq_bits = new();
  cg_pslverr  cov_pslverr_seen = new();
  cg_reset    cov_reset = new();

  // ---------------------------------------------------------------------------
  // Interrupt line history for the scoreboard
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) irq_history <= {irq_history[0], irq_i};

  function automatic logic [2:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state[2:0];
  endfunction

  // ---------------------------------------------------------------------------
  // One transfer
  // ---------------------------------------------------------------------------
  // Requests change at the falling edge so that they never race the block's
  // sampling edge. Transfers are separated by one idle cycle.
  task automatic apb_transfer(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output bit error);
    longint unsigned done_cycle;
    @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : 32'h0;
    pstrb_o   = write ? strobe : 4'h0;
    pprot_o   = next_random();
    @(negedge clk_i);
    penable_o = 1'b1;
    @(posedge clk_i);
    while (pready_i !== 1'b1) @(posedge clk_i);
    rdata      = prdata_i;
    error      = pslverr_i;
    done_cycle = cycle;
    @(negedge clk_i);
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pstrb_o   = 4'h0;

    if (write && !error) note_write(addr, wdata, strobe);
    if (!write && !error) check_read({addr[11:2], 2'b00}, rdata, done_cycle);
  endtask

  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    apb_transfer(addr, write, wdata, 4'hF, rdata, error);
  endtask

  // ---------------------------------------------------------------------------
  // Reads checked against the testbench's own state
  // ---------------------------------------------------------------------------
  task automatic check_read(logic [11:0] addr, logic [31:0] rdata, longint unsigned done_cycle);
    case (addr)
      AddrIrqStatus:   check_irq_line(rdata);
      AddrQueueStatus: check_queue_status(rdata);
      AddrErrStatus:   check_queue_full(rdata);
      AddrSampleCount: check_sample_count(rdata, done_cycle);
      default: ;
    endcase
  endtask

  function automatic void check_sample_count(logic [31:0] value, longint unsigned done_cycle);
    bit    found;
    string seen;
    found = 1'b0;
    seen  = "";
    for (int k = 0; k <= SampleCountLag; k++) begin
      logic [TimeWidth-1:0] count;
      count = strobe_at[int'((done_cycle - 64'(k)) % 64'(StrobeHistory))];
      if (value == count) found = 1'b1;
      seen = {seen, $sformatf(" %0d", count)};
    end
    tb_check(found, $sformatf("SAMPLE_COUNT read %0d, strobes taken at the last %0d edges:%s",
                              value, SampleCountLag + 1, seen));
  endfunction

  // The line may follow the status by a register stage in either direction, so
  // the level one edge before, at and after the read is accepted.
  task automatic check_irq_line(logic [31:0] status);
    bit expected;
    expected = |(status[4:0] & irq_enable);
    fork
      begin
        logic [1:0] earlier;
        earlier = irq_history;
        @(posedge clk_i);
        tb_check(earlier[0] == expected || earlier[1] == expected || irq_i == expected,
                 $sformatf("irq_o does not match IRQ_STATUS %h under IRQ_ENABLE %h", status,
                           irq_enable));
      end
    join_none
    cov_status = status[4:0];
    cov_irq_bits.sample();
  endtask

  // ---------------------------------------------------------------------------
  // Job queue model
  // ---------------------------------------------------------------------------
  // Departures are bounded from below by the tags seen on the stream and by
  // the sync and timeout events cleared here, each of which ends a distinct
  // job, and from above by ARM: while it is clear no job leaves the queue.
  function automatic int unsigned left_min();
    int unsigned left;
    left = queue_left_seen > events_seen ? queue_left_seen : events_seen;
    return left < queue_pushed ? left : queue_pushed;
  endfunction

  function automatic int unsigned left_max();
    return armed ? queue_pushed : left_if_disarmed;
  endfunction

  function automatic int unsigned queued_max();
    return queue_pushed - left_min();
  endfunction

  function automatic int unsigned queued_min();
    return queue_pushed - left_max();
  endfunction

  function automatic void push_job(logic [31:0] value);
    tb_job_t job;
    job.number       = queue_pushed;
    job.tag          = next_tag;
    job.window_len   = value[15:0];
    job.mcs          = value[17:16];
    job.nsym         = value[27:18];
    job.window_start = window_start;
    if (job.window_len == 0 || job.nsym == 0) begin
      if (queued_max() >= QueueDepth) queue_known = 1'b0;
      return;
    end
    if (!queue_known) begin
      tb_fail("push after an undecided one: the queue model has stopped");
    end else if (queued_max() < QueueDepth) begin
      job_list.push_back(job);
      next_tag++;
      queue_pushed++;
    end else if (queued_min() >= QueueDepth) begin
      full_expected = 1'b1;
    end else begin
      tb_fail($sformatf("push into a queue holding %0d to %0d jobs cannot be decided",
                        queued_min(), queued_max()));
      queue_known = 1'b0;
    end
  endfunction

  function automatic void check_queue_status(logic [31:0] value);
    int unsigned count;
    if (!queue_known) return;
    count = int'(value[3:0]);
    tb_check(count >= queued_min() && count <= queued_max() && value[6:4] == next_tag,
             $sformatf("QUEUE_STATUS COUNT %0d NEXT_TAG %0d, expected %0d to %0d and %0d", count,
                       value[6:4], queued_min(), queued_max(), next_tag));
  endfunction

  function automatic void check_queue_full(logic [31:0] value);
    if (!queue_known) return;
    tb_check(value[ErrQueueFull] == full_expected,
             $sformatf("ERR_STATUS.QUEUE_FULL %0d, expected %0d", value[ErrQueueFull],
                       full_expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Register mirror for the sink and the scoreboard
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  task automatic note_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    case ({addr[11:2], 2'b00})
      AddrRxCtrl: begin
        if (strobe[0]) begin
          if (armed && !data[0]) left_if_disarmed = queue_pushed;
          armed = data[0];
        end
      end
      AddrIrqEnable: irq_enable = 5'(merge({27'h0, irq_enable}, data, strobe));
      AddrJobStart:  window_start = merge(window_start, data, strobe);
      AddrErrStatus: if (strobe[0] && data[ErrQueueFull]) full_expected = 1'b0;
      AddrRxJob: begin
        rx_job = merge(rx_job, data, strobe);
        push_job(rx_job);
      end
      default: ;
    endcase
  endtask

  task automatic clear_mirror();
    next_tag         = '0;
    irq_enable       = '0;
    window_start     = '0;
    rx_job           = '0;
    armed            = 1'b0;
    left_if_disarmed = 0;
    events_seen      = 0;
    queue_known      = 1'b1;
    full_expected    = 1'b0;
    sync_fresh       = 1'b0;
    for (int t = 0; t < NumTags; t++) done_taken[t] = 0;
    jobs_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  task automatic do_reset(int unsigned length);
    @(negedge clk_i);
    rst_no = 1'b0;
    reset_epoch++;
    $fdisplay(fd_reset, "%0d low", cycle);
    clear_mirror();
    repeat (length) @(negedge clk_i);
    rst_no = 1'b1;
    $fdisplay(fd_reset, "%0d high", cycle);

    // The internal reset is released at the second edge after rst_ni rises,
    // and the next operation starts right after it.
    repeat (SyncStages) @(posedge clk_i);
  endtask

  task automatic do_irq(logic [31:0] mask, longint unsigned timeout);
    longint unsigned deadline;
    logic [31:0] status;
    logic [31:0] unused;
    bit error;
    deadline = cycle + timeout;
    forever begin
      while (irq_i !== 1'b1 && cycle < deadline) @(posedge clk_i);
      if (cycle >= deadline) begin
        tb_fail($sformatf("IRQ %h timed out after %0d cycles", mask, timeout));
        return;
      end
      apb_access(ApbIrqStatus[11:0], 1'b0, 32'h0, status, error);
      tb_check(!error, "IRQ_STATUS read with PSLVERR");
      if ((status & mask) != 0) begin
        $fdisplay(fd_apb, "%0d IRQ %08h", cycle, status);
        tb_pass();
        apb_access(ApbIrqStatus[11:0], 1'b1, status & mask, unused, error);
        tb_check(!error, "IRQ_STATUS clear with PSLVERR");
        if (!error) begin
          if (status[IrqSyncDone] && mask[IrqSyncDone]) sync_fresh = 1'b1;
          if (status[IrqSyncDone] && mask[IrqSyncDone]) events_seen++;
          if (status[IrqJobTimeout] && mask[IrqJobTimeout]) events_seen++;
        end
        return;
      end
      repeat (IrqPoll) @(posedge clk_i);
    end
  endtask

  task automatic do_done(logic [TagWidth-1:0] tag, longint unsigned timeout);
    longint unsigned deadline;
    deadline = cycle + timeout;
    while (done_count[tag] <= done_taken[tag] && cycle < deadline) @(posedge clk_i);
    if (done_count[tag] > done_taken[tag]) begin
      done_taken[tag]++;
      tb_pass();
    end else begin
      tb_fail($sformatf("DONE %0d timed out after %0d cycles", tag, timeout));
    end
  endtask

  task automatic do_sync();
    logic [31:0] value[NumSyncReads];
    bit error;
    longint unsigned first_cycle;
    for (int k = 0; k < NumSyncReads; k++) begin
      apb_access(12'(ApbSyncFirst + 4 * k), 1'b0, 32'h0, value[k], error);
      tb_check(!error, $sformatf("SYNC read of %03h with PSLVERR", ApbSyncFirst + 4 * k));
      if (k == 0) first_cycle = cycle;
    end
    $fdisplay(fd_apb, "%0d SYNC %08h %08h %08h %08h %08h %08h", first_cycle, value[0],
              value[1], value[2], value[3], value[4], value[5]);
    tb_check(value[5][31:29] == value[1][31:29],
             $sformatf("SYNC_APPLIED.TAG %0d, SYNC_FREQ.TAG %0d", value[5][31:29],
                       value[1][31:29]));
    last_sync_freq = value[1];
    check_sync_start(value[1], value[2]);
  endtask

  // START_SC follows from EPS_INT alone.
  function automatic void check_sync_start(logic [31:0] freq, logic [31:0] metric);
    int eps_int;
    int start_sc;
    int tag;
    if (!freq[27]) return;
    eps_int  = int'($signed(freq[26:16]));
    start_sc = int'($signed(metric[29:20]));
    tag      = int'(freq[31:29]);
    tb_check(start_sc == start_sc_of(eps_int),
             $sformatf("SYNC_METRIC.START_SC %0d for EPS_INT %0d, expected %0d", start_sc, eps_int,
                       start_sc_of(eps_int)));
    if (sync_fresh) start_of_sync(tag, start_sc);
    sync_fresh = 1'b0;
  endfunction

  function automatic bit write_refused(logic [11:0] addr, logic [31:0] merged);
    return addr == AddrTrackCfg && int'(merged[CpWeightWidth-1:0]) > CpWeightMax;
  endfunction

  // Every byte lane of every writable register on its own: lanes with a low
  // strobe keep their value, and only the specified fields take the new one.
  // A refused write keeps the whole register.
  task automatic do_strobe_walk();
    logic [31:0] original;
    logic [31:0] expected;
    logic [31:0] merged;
    logic [31:0] pattern;
    logic [31:0] rdata;
    logic [31:0] unused;
    logic [31:0] lanes;
    bit          error;
    bit          refusal;
    logic [3:0]  strobes[6];
    strobes = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h5, 4'hA};
    for (int r = 0; r < NumRw; r++) begin
      apb_access(RwAddr[r], 1'b0, 32'h0, original, error);
      tb_check(!error, $sformatf("STRB read of %03h with PSLVERR", RwAddr[r]));
      expected = original & RwFields[r];
      for (int k = 0; k < 7; k++) begin
        // the last write has no strobe at all
        logic [3:0] strobe;
        strobe  = k < 6 ? strobes[k] : 4'h0;
        pattern = ~expected;
        for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{strobe[b]}};
        merged  = expected & ~lanes | pattern & lanes;
        refusal = write_refused(RwAddr[r], merged);
        apb_transfer(RwAddr[r], 1'b1, pattern, strobe, unused, error);
        tb_check(error == refusal,
                 $sformatf("STRB write of %03h with strobe %h: PSLVERR %0d, expected %0d",
                           RwAddr[r], strobe, error, refusal));
        if (!refusal) expected = merged & RwFields[r];
        apb_access(RwAddr[r], 1'b0, 32'h0, rdata, error);
        tb_check(!error && rdata == expected,
                 $sformatf("STRB %03h strobe %h data %08h read %08h, expected %08h",
                           RwAddr[r], strobe, pattern, rdata, expected));
      end
      apb_access(RwAddr[r], 1'b1, original, unused, error);
      tb_check(!error, $sformatf("STRB restore of %03h with PSLVERR", RwAddr[r]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random job stream
  // ---------------------------------------------------------------------------
  localparam int  StreamLead     = 2000;
  localparam int  StreamMargin   = 64;
  localparam int  StreamTail     = 20000;
  localparam int  PoisonGuard    = 300;
  localparam int  ClipDb         = 20;
  localparam int  FaultMinDb     = -10;
  localparam int  NumMcs         = 4;
  localparam int  ReadChoices    = 10;

  // Lowest burst level by MCS, relative to the library level
  localparam real LevelFloorDb[NumMcs] = '{-18.0, -12.0, -6.0, -2.0};

  // Registers read at random times
  localparam logic [11:0] RandomReads[ReadChoices] = '{
    12'h014, 12'h018, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h0C0, 12'h0C8, 12'h0CC
  };

  longint unsigned stream_state;

  // schedule, one entry per job
  int    stream_library[$];
  int    stream_start[$];
  real   stream_eps[$];
  real   stream_level[$];
  int    stream_fault[$];
  int    stream_window_start[$];
  int    stream_window_len[$];
  int    stream_stall[$];
  int    stream_mask[$];
  int    stream_tag[$];

  function automatic real stream_uniform();
    longint unsigned scrambled;
    stream_state ^= stream_state >> 12;
    stream_state ^= stream_state << 25;
    stream_state ^= stream_state >> 27;
    scrambled = stream_state * 64'h2545_F491_4F6C_DD1D;
    return real'(scrambled >> 11) / 9007199254740992.0;
  endfunction

  function automatic int stream_int(int low, int high);
    return low + $rtoi($floor(stream_uniform() * real'(high - low + 1)));
  endfunction

  // A window around T0 that holds no neighbour's T0 and ends before the
  // next burst's air time
  function automatic void stream_window(int t0, int previous_t0, int nsym, int gap,
                                        output int window_len, output int offset);
    int limit;
    window_len = stream_int(1024, 4096);
    offset     = stream_int(StreamMargin, window_len - StreamMargin);
    if (offset > t0 - previous_t0 - StreamMargin) offset = t0 - previous_t0 - StreamMargin;
    limit = SymSamples * (nsym + 1) + gap - StreamMargin;
    if (window_len - offset > limit) window_len = offset + limit;
  endfunction

  // Bursts follow each other from one cyclic prefix apart upwards. Every
  // window holds its own T0 and neither neighbour's, so a job can only take
  // its own burst.
  function automatic void stream_draw(int jobs);
    int  position;
    int  previous_t0;
    int  entry;
    int  nsym;
    int  t0;
    int  gap;
    int  stall;
    int  window_len;
    int  offset;
    int  fault;
    real level;

    position    = int'(rf_strobes) + StreamLead;
    previous_t0 = -FftSize;
    for (int j = 0; j < jobs; j++) begin
      if (stream_uniform() < 0.12) begin
        window_len = stream_int(256, 2048);
        stream_library.push_back(-1);
        stream_start.push_back(0);
        stream_eps.push_back(0.0);
        stream_level.push_back(0.0);
        stream_fault.push_back(0);
        stream_window_start.push_back(position + stream_int(0, 512));
        stream_window_len.push_back(window_len);
        stream_stall.push_back(0);
        stream_mask.push_back(0);
        position = stream_window_start[j] + window_len + stream_int(CpLen, 2000);
        continue;
      end

      entry   = stream_int(0, library_mcs.size() - 1);
      nsym    = library_nsym[entry];
      t0      = position + SymSamples - 1;
      level   = LevelFloorDb[library_mcs[entry]] * (1.0 - stream_uniform());

      // one antenna but the listen antenna dead or clipping during the burst
      fault = 0;
      if (stream_uniform() < 0.2) begin
        fault = stream_int(1, NumAnt - 1) * (stream_uniform() < 0.5 ? 1 : -1);
        if (level < FaultMinDb) level = FaultMinDb;
      end

      stall = stream_uniform() < 0.12 ? stream_int(30000, 60000) : 0;
      if (stream_uniform() < 0.3) gap = CpLen + stream_int(0, StreamMargin);
      else if (stream_uniform() < 0.8) gap = stream_int(CpLen, 3000);
      else gap = stream_int(3000, 8000);
      if (stall != 0) gap += stall / CyclesPerSample + 8000;

      stream_window(t0, previous_t0, nsym, gap, window_len, offset);

      stream_library.push_back(entry);
      stream_start.push_back(position);
      stream_eps.push_back(1024.0 * stream_uniform() - 512.0);
      stream_level.push_back(level);
      stream_fault.push_back(fault);
      stream_window_start.push_back(t0 - offset);
      stream_window_len.push_back(window_len);
      stream_stall.push_back(stall);
      stream_mask.push_back(fault == 0 ? 4'hF : 4'hF & ~(1 << (fault < 0 ? -fault : fault)));
      previous_t0 = t0;
      position += SymSamples * (nsym + 1) + gap;
    end
  endfunction

  // Every burst is placed in the channel at once, and the schedule recorded.
  function automatic void stream_place(int fd);
    real gain;
    for (int j = 0; j < stream_library.size(); j++) begin
      stream_tag.push_back((int'(next_tag) + j) % NumTags);
      if (stream_library[j] < 0) begin
        $fdisplay(fd, "job %0d %0d %0d 0 1 -1 timeout %0d", j, stream_window_start[j],
                  stream_window_len[j], stream_tag[j]);
        continue;
      end
      place_library.push_back(stream_library[j]);
      place_start.push_back(stream_start[j]);
      place_eps.push_back(stream_eps[j]);
      for (int a = 0; a < NumAnt; a++) begin
        gain = 10.0 ** (stream_level[j] / 20.0);
        if (stream_fault[j] > 0 && stream_fault[j] == a) gain = 0.0;
        if (stream_fault[j] < 0 && -stream_fault[j] == a) gain = 10.0 ** (real'(ClipDb) / 20.0);
        place_gain.push_back(gain);
      end
      $fdisplay(fd, "burst %0d %0d %0d %.9f %.6f %0d", j, stream_library[j], stream_start[j],
                stream_eps[j], stream_level[j], stream_fault[j]);
      $fdisplay(fd, "job %0d %0d %0d %0d %0d %0d %s %0d", j, stream_window_start[j],
                stream_window_len[j], library_mcs[stream_library[j]],
                library_nsym[stream_library[j]], j, stream_stall[j] != 0 ? "lossy" : "burst",
                stream_tag[j]);
      $fdisplay(fd, "mask %0d %0d", j, stream_mask[j]);
    end
  endfunction

  task automatic stream_push(int j);
    logic [31:0] unused;
    bit          error;
    int          mcs;
    int          nsym;
    tb_check(int'(next_tag) == stream_tag[j] && queued_max() < QueueDepth,
             $sformatf("STREAM: job %0d pushed as tag %0d into %0d queued, drawn as tag %0d", j,
                       next_tag, queued_max(), stream_tag[j]));
    mcs  = stream_library[j] < 0 ? 0 : library_mcs[stream_library[j]];
    nsym = stream_library[j] < 0 ? 1 : library_nsym[stream_library[j]];
    apb_access(AddrJobStart, 1'b1, 32'(stream_window_start[j]), unused, error);
    tb_check(!error, "STREAM: JOB_START write with PSLVERR");
    apb_access(AddrRxJob, 1'b1, {4'h0, 10'(nsym), 2'(mcs), 16'(stream_window_len[j])}, unused,
               error);
    tb_check(!error, "STREAM: RX_JOB write with PSLVERR");
  endtask

  // Waits for the burst library and opens the run's schedule record
  task automatic stream_open(string op, string name, output int fd);
    fd = 0;
    wait (library_ready);
    if (library_mcs.size() == 0) begin
      tb_fail({op, " without a burst library in channel.txt"});
      return;
    end
    fd = $fopen({outdir, "/", name}, "w");
    if (fd == 0) tb_fail({"cannot write ", outdir, "/", name});
  endtask

  localparam int NumPoisoned = 4;

  // CP_WEIGHT swaps between 0 and 16, because a larger value would be refused
  function automatic logic [31:0] poisoned_track(logic [31:0] value);
    logic [31:0] result;
    result = value ^ 32'h0031_A500;
    result[CpWeightWidth-1:0] = (value[CpWeightWidth-1:0] == '0) ?
                                CpWeightWidth'(CpWeightMax) : '0;
    return result;
  endfunction

  // Shadowed registers are changed while a burst is received and restored
  // before the next job can enter PREROLL, so the burst must not see them.
  task automatic stream_poison(output logic [31:0] saved[NumPoisoned]);
    logic [31:0] unused;
    bit          error;
    apb_access(12'h084, 1'b0, 32'h0, saved[0], error);
    apb_access(12'h094, 1'b0, 32'h0, saved[1], error);
    apb_access(12'h098, 1'b0, 32'h0, saved[2], error);
    apb_access(AddrTrackCfg, 1'b0, 32'h0, saved[3], error);
    apb_access(12'h084, 1'b1, saved[0] | 32'h0000_FFFF, unused, error);
    apb_access(12'h094, 1'b1, saved[1] ^ 32'h00A5_3300, unused, error);
    apb_access(12'h098, 1'b1, saved[2] ^ 32'h0000_0707, unused, error);
    apb_access(AddrTrackCfg, 1'b1, poisoned_track(saved[3]), unused, error);
    tb_check(!error, "STREAM: TRACK_CFG poison with PSLVERR");
  endtask

  task automatic stream_restore(input logic [31:0] saved[NumPoisoned]);
    logic [31:0] unused;
    bit          error;
    apb_access(12'h084, 1'b1, saved[0], unused, error);
    apb_access(12'h094, 1'b1, saved[1], unused, error);
    apb_access(12'h098, 1'b1, saved[2], unused, error);
    apb_access(AddrTrackCfg, 1'b1, saved[3], unused, error);
    tb_check(!error, "STREAM: restore with PSLVERR");
  endtask

  task automatic do_stream(int jobs, int seed);
    int              fd;
    int              pushed;
    int              bursts;
    int              synced;
    int              packets;
    int              end_sample;
    int              poison_until;
    int              next_burst;
    int              remaining;
    longint unsigned deadline;
    logic [31:0]     status;
    logic [31:0]     rdata;
    logic [31:0]     unused;
    logic [31:0]     saved[NumPoisoned];
    bit              error;
    bit              poisoned;
    int unsigned     done_total;

    stream_open("STREAM", "rec_stream.txt", fd);
    if (fd == 0) return;
    stream_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD1B5_4A32_D192_ED03);
    if (stream_state == 0) stream_state = 1;
    stream_draw(jobs);
    bp_percent = stream_int(0, 50);
    $fdisplay(fd, "bp %0d", bp_percent);
    stream_place(fd);

    bursts     = 0;
    end_sample = 0;
    for (int j = 0; j < jobs; j++) begin
      if (stream_library[j] >= 0) bursts++;
      if (stream_window_start[j] + stream_window_len[j] > end_sample)
        end_sample = stream_window_start[j] + stream_window_len[j];
      if (stream_library[j] >= 0 &&
          stream_start[j] + SymSamples * (library_nsym[stream_library[j]] + 1) > end_sample)
        end_sample = stream_start[j] + SymSamples * (library_nsym[stream_library[j]] + 1);
    end

    if (end_sample + StreamTail > channel_length)
      tb_fail($sformatf("STREAM: the schedule ends at sample %0d, the channel at %0d", end_sample,
                        channel_length));

    // events until every job has ended, or well past the last window
    pushed       = 0;
    synced       = 0;
    packets      = 0;
    next_burst   = 0;
    poisoned     = 1'b0;
    poison_until = 0;
    remaining    = CyclesPerSample * (end_sample - int'(rf_strobes) + StreamTail);
    deadline     = cycle + 64'(remaining);
    forever begin
      while (pushed < jobs && queued_max() < QueueDepth) begin
        stream_push(pushed);
        pushed++;
      end
      if (!armed) begin
        apb_access(AddrRxCtrl, 1'b1, 32'h1, unused, error);
        tb_check(!error, "STREAM: ARM with PSLVERR");
      end

      if (irq_i === 1'b1) begin
        apb_access(AddrIrqStatus, 1'b0, 32'h0, status, error);
        $fdisplay(fd_apb, "%0d IRQ %08h", cycle, status);
        apb_access(AddrIrqStatus, 1'b1, status, unused, error);
        if (status[IrqSyncDone]) events_seen++;
        if (status[IrqJobTimeout]) events_seen++;
        if (status[IrqSyncDone]) begin
          sync_fresh = 1'b1;
          do_sync();
          synced++;
          while (next_burst < jobs && stream_library[next_burst] < 0) next_burst++;
          if (next_burst < jobs) begin
            if (stream_stall[next_burst] != 0) begin
              stall_from  = cycle + 2;
              stall_until = cycle + longint'(stream_stall[next_burst]) + 1;
            end
            if (!poisoned && next_burst + 1 < jobs &&
                stream_window_start[next_burst+1] - PrerollSamples - int'(rf_strobes) >
                4 * PoisonGuard) begin
              stream_poison(saved);
              poisoned     = 1'b1;
              poison_until = int'(rf_strobes) + stream_int(PoisonGuard,
                  stream_window_start[next_burst+1] - PrerollSamples - int'(rf_strobes) -
                  PoisonGuard);
              $fdisplay(fd, "poison %0d %0d %0d", next_burst, int'(rf_strobes), poison_until);
            end
            next_burst++;
          end
        end
      end

      if (poisoned && int'(rf_strobes) >= poison_until) begin
        stream_restore(saved);
        poisoned = 1'b0;
      end

      // random reads and interrupt enables
      if (stream_uniform() < 0.05) begin
        apb_access(RandomReads[stream_int(0, ReadChoices - 1)], 1'b0, 32'h0, rdata, error);
        tb_check(!error, "STREAM: read with PSLVERR");
      end
      if (stream_uniform() < 0.005) begin
        apb_access(AddrIrqEnable, 1'b1, {27'h0, 2'(stream_int(0, 3)), 3'b111}, unused, error);
        tb_check(!error, "STREAM: IRQ_ENABLE write with PSLVERR");
      end

      done_total = 0;
      for (int t = 0; t < NumTags; t++) done_total += done_count[t];
      if (pushed == jobs && done_total >= bursts && int'(rf_strobes) > end_sample) break;
      if (cycle >= deadline) begin
        tb_fail($sformatf("STREAM: %0d of %0d packets after the last window", done_total,
                          bursts));
        break;
      end
      repeat (stream_int(1, 40)) @(posedge clk_i);
    end
    if (poisoned) stream_restore(saved);
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Stress stream
  // ---------------------------------------------------------------------------
  // A job stream with the fault events of the interface specification: resets
  // and disarms in every state, windows in the past or over another job's,
  // stalls that overrun the next training symbol, dead and saturated
  // antennas, shadowed writes right after PREROLL begins, and dropped pushes.
  // The last job is a clean burst that must decode.
  localparam int StressEventTries = 40;
  localparam int StressSpacing    = 6000;
  localparam int StressSettle     = 2000;
  localparam int StressLate       = 24000;
  localparam int StressTail       = 40000;
  localparam int StressDrain      = 400000;
  localparam int RecoveryGap      = 9000;
  localparam int NumResetReads    = 37;
  localparam int AcqPreroll       = 1;
  localparam int ReaderReach      = 2200;

  // every register with a reset value, and those values (interface
  // specification, section 4.2)
  localparam logic [11:0] ResetAddr[NumResetReads] = '{
    12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020,
    12'h024, 12'h028, 12'h02C, 12'h030, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050,
    12'h054, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C,
    12'h0A0, 12'h0A4, 12'h0A8, 12'h0AC, 12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC, 12'h0D0,
    12'h0D4
  };
  localparam logic [31:0] ResetValue[NumResetReads] = '{
    32'h5043_4E01, 32'h0000_0000, 32'h0010_400F, 32'h0000_0000, 32'h0000_0000,
    32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000,
    32'h0000_0040, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000,
    32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0020_8000,
    32'h0104_4000, 32'h2890_4001, 32'h0410_7F00, 32'h0000_2030, 32'h0040_2108,
    32'h0000_0408, 32'h0002_5010, 32'h0000_4000, 32'h0000_4000, 32'h0000_4000, 32'h0000_4000, 32'h0000_0000,
    32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000
  };

  // per job, beside the stream's schedule
  string       stress_kind[$];
  string       stress_class[$];
  int          stress_span[$];
  bit          stress_shadow[$];
  int          stress_epoch[$];
  int          stress_number[$];
  bit          stress_killed[$];
  bit          stress_synced[$];

  // events
  string       event_kind[$];
  string       event_phase[$];
  int          event_job[$];
  int          event_at[$];
  int          event_length[$];

  logic [31:0] stress_config[NumRw];
  logic [4:0]  irq_union;
  int          bad_pushes;

  function automatic int burst_t0(int j);
    return stream_start[j] + SymSamples - 1;
  endfunction

  function automatic int burst_end(int j);
    return stream_start[j] + SymSamples * (library_nsym[stream_library[j]] + 1);
  endfunction

  function automatic int preroll_start(int j);
    return stream_window_start[j] - PrerollSamples;
  endfunction

  // sample by which a job has surely ended, whatever its outcome
  function automatic int stress_horizon(int j);
    int last;
    last = stream_window_start[j] + stream_window_len[j];
    if (stream_library[j] >= 0 && burst_end(j) > last) last = burst_end(j);
    return last + StressLate;
  endfunction

  function automatic void stress_job(string kind, string class_name);
    stress_kind.push_back(kind);
    stress_class.push_back(class_name);
    stress_span.push_back(-1);
    stress_shadow.push_back(1'b0);
    stress_epoch.push_back(-1);
    stress_number.push_back(-1);
    stress_killed.push_back(1'b0);
    stress_synced.push_back(1'b0);
    stream_stall.push_back(0);
    stream_mask.push_back(4'hF);
    stream_fault.push_back(0);
    stream_tag.push_back(-1);
  endfunction

  function automatic void stress_burst(int entry, int position, int previous_t0,
                                       int previous_end, int gap, int stall, real level);
    int j;
    int t0;
    int nsym;
    int window_len;
    int offset;
    j          = stream_library.size();
    nsym       = library_nsym[entry];
    t0         = position + SymSamples - 1;
    stream_window(t0, previous_t0, nsym, gap, window_len, offset);
    stream_library.push_back(entry);
    stream_start.push_back(position);
    stream_eps.push_back(1024.0 * stream_uniform() - 512.0);
    stream_level.push_back(level);
    stream_window_start.push_back(t0 - offset);
    stream_window_len.push_back(window_len);
    stress_job(entry < 0 ? "empty" : "burst", "decode");
    stream_stall[j] = stall;
  endfunction

  // Bursts come one cyclic prefix apart upwards, and no window holds a
  // neighbour's T0. Past and overlapping windows take no air time.
  function automatic void stress_draw(int jobs);
    int  position;
    int  previous_t0;
    int  previous_end;
    int  previous_burst;
    int  reader_free;
    int  reader_start;
    bit  behind;
    int  entry;
    int  gap;
    int  stall;
    int  window_len;
    int  j;
    int  span;
    int  ant;
    real level;
    real draw;

    position       = int'(rf_strobes) + StreamLead;
    previous_t0    = -FftSize;
    previous_end   = 0;
    previous_burst = -1;
    reader_free    = 0;
    behind         = 1'b0;
    for (int n = 0; n < jobs; n++) begin
      j    = stream_library.size();
      draw = stream_uniform();

      // recovery job: a clean 256QAM burst well after every event
      if (n == jobs - 1) begin
        entry = 3;
        while (entry + 4 < library_mcs.size() && library_nsym[entry] > 8) entry += 4;
        position += RecoveryGap;
        stress_burst(entry, position, previous_t0, previous_end, RecoveryGap, 0, 0.0);
        stress_kind[j] = "recovery";
        position += SymSamples * (library_nsym[entry] + 1) + CpLen;
        break;
      end

      if (draw < 0.10) begin
        window_len = stream_int(256, 2048);
        stream_library.push_back(-1);
        stream_start.push_back(0);
        stream_eps.push_back(0.0);
        stream_level.push_back(0.0);
        stream_window_start.push_back(position + stream_int(0, 512));
        stream_window_len.push_back(window_len);
        stress_job("empty", "none");
        position = stream_window_start[j] + window_len + stream_int(CpLen, 2000);
        continue;
      end

      if (draw < 0.16) begin
        stream_library.push_back(-1);
        stream_start.push_back(0);
        stream_eps.push_back(0.0);
        stream_level.push_back(0.0);
        stream_window_start.push_back(-1);
        stream_window_len.push_back(stream_int(256, 2048));
        stress_job("past", "none");
        continue;
      end

      // over the previous burst's window, ending before its first data symbol
      if (draw < 0.24 && previous_burst >= 0) begin
        stream_library.push_back(-1);
        stream_start.push_back(0);
        stream_eps.push_back(0.0);
        stream_level.push_back(0.0);
        stream_window_start.push_back(stream_int(stream_window_start[previous_burst],
                                                 previous_t0 - 1));
        stream_window_len.push_back(previous_t0 + stream_int(1, 200) -
                                    stream_window_start[j]);
        stress_job("overlap", "any");
        continue;
      end

      entry = stream_int(0, library_mcs.size() - 1);
      level = LevelFloorDb[library_mcs[entry]] * (1.0 - stream_uniform());
      stall = 0;
      if (stream_uniform() < 0.15) stall = stream_int(30000, 60000);
      if (stream_uniform() < 0.4) gap = CpLen + stream_int(0, StreamMargin);
      else if (stream_uniform() < 0.8) gap = stream_int(CpLen, 3000);
      else gap = stream_int(3000, 8000);
      stress_burst(entry, position, previous_t0, previous_end, gap, stall, level);

      // A stall leaves the receive side behind the air, and it gains only
      // 256 samples a symbol back (one FFT block of 1,024 sample periods per
      // symbol of 1,280), so the bursts after a stall may lose symbols until
      // the model's reader is again free when their training symbol is read.
      reader_start = position + ReaderReach;
      if (behind && reader_free > reader_start) stress_class[j] = "lossy";
      else behind = 1'b0;
      if (reader_free > reader_start) reader_start = reader_free;
      reader_free = reader_start + FftSize * (library_nsym[entry] + 2) + stall / CyclesPerSample;
      if (stall != 0) begin
        stress_class[j] = "lossy";
        behind          = 1'b1;
      end

      // an antenna dead or saturated from before PREROLL to the end of the burst
      if (stream_uniform() < 0.2) begin
        ant   = stream_int(0, NumAnt - 1);
        span  = span_ant.size();
        if (level < FaultMinDb) stream_level[j] = FaultMinDb;
        span_ant.push_back(ant);
        span_kind.push_back(stream_uniform() < 0.5 ? 1 : 2);
        span_from.push_back(preroll_start(j) - StreamMargin > previous_end + StreamMargin ?
                            preroll_start(j) - StreamMargin : previous_end + StreamMargin);
        span_to.push_back(burst_end(j) + StreamMargin);
        stress_span[j] = span;
        if (ant == 0) stress_class[j] = "none";
        else stream_mask[j] = 4'hF & ~(1 << ant);

        // An antenna that saturates only after PREROLL has begun may stay in
        // the search mask, and its clipped samples can then fail the search,
        // but a burst that is found must still decode.
        if (ant != 0 && span_kind[span] == 2 && stress_class[j] == "decode" &&
            span_from[span] > preroll_start(j) - StreamMargin)
          stress_class[j] = "lossy";
      end
      stress_shadow[j] = stream_uniform() < 0.25 && stress_class[j] != "none";

      previous_t0    = burst_t0(j);
      previous_end   = burst_end(j);
      previous_burst = j;
      position      += SymSamples * (library_nsym[entry] + 1) + gap;
    end
  endfunction

  // Resets and disarms, each aimed at a state of one burst's job
  function automatic void stress_events(int count, string kind, int last_at);
    int  j;
    int  at;
    int  t0;
    bit  clear;
    string phase;
    for (int tries = 0; tries < StressEventTries && count > 0; tries++) begin
      j = stream_int(0, stream_library.size() - 2);
      if (stress_kind[j] != "burst") continue;
      t0 = burst_t0(j);
      case (stream_int(0, 3))
        0: begin
          phase = "preroll";
          at    = stream_window_start[j] - stream_int(StreamMargin, PrerollSamples);
        end
        1: begin
          phase = "listen";
          at    = stream_int(stream_window_start[j], t0 - 200 > stream_window_start[j] ?
                                                     t0 - 200 : stream_window_start[j]);
        end
        2: begin
          phase = "search";
          at    = t0 + stream_int(40, 400);
        end
        default: begin
          phase = "receive";
          at    = t0 + 1500 + stream_int(0, SymSamples * library_nsym[stream_library[j]]);
        end
      endcase
      clear = at < last_at && at > int'(rf_strobes) + StreamLead;
      for (int k = 0; k < event_at.size(); k++)
        if (at > event_at[k] - StressSpacing && at < event_at[k] + StressSpacing) clear = 1'b0;
      if (!clear) continue;
      event_kind.push_back(kind);
      event_phase.push_back(phase);
      event_job.push_back(j);
      event_at.push_back(at);
      event_length.push_back(kind == "reset" ? stream_int(1, 24) : stream_int(0, 6000));
      count--;
    end
  endfunction

  function automatic void stress_sort_events();
    for (int a = 0; a < event_at.size(); a++) begin
      for (int b = a + 1; b < event_at.size(); b++) begin
        if (event_at[b] < event_at[a]) begin
          string text;
          int    value;
          value = event_at[a];     event_at[a]     = event_at[b];     event_at[b]     = value;
          value = event_job[a];    event_job[a]    = event_job[b];    event_job[b]    = value;
          value = event_length[a]; event_length[a] = event_length[b]; event_length[b] = value;
          text  = event_kind[a];   event_kind[a]   = event_kind[b];   event_kind[b]   = text;
          text  = event_phase[a];  event_phase[a]  = event_phase[b];  event_phase[b]  = text;
        end
      end
    end
  endfunction

  function automatic void stress_place(int fd);
    real gain;
    for (int j = 0; j < stream_library.size(); j++) begin
      $fdisplay(fd, "job %0d %s %s %0d %0d %0d %0d %0d %0d %0d %0d %0d", j, stress_kind[j],
                stress_class[j], stream_window_start[j], stream_window_len[j],
                stream_library[j] < 0 ? 0 : library_mcs[stream_library[j]],
                stream_library[j] < 0 ? 1 : library_nsym[stream_library[j]], stream_mask[j],
                stream_stall[j], stress_shadow[j],
                stress_span[j] < 0 ? -1 : span_ant[stress_span[j]],
                stress_span[j] < 0 ? 0 : span_kind[stress_span[j]]);
      if (stream_library[j] < 0) continue;
      place_library.push_back(stream_library[j]);
      place_start.push_back(stream_start[j]);
      place_eps.push_back(stream_eps[j]);
      gain = 10.0 ** (stream_level[j] / 20.0);
      for (int a = 0; a < NumAnt; a++) place_gain.push_back(gain);
      $fdisplay(fd, "burst %0d %0d %0d %.9f %.6f", j, stream_library[j], stream_start[j],
                stream_eps[j], stream_level[j]);
    end
    for (int k = 0; k < event_at.size(); k++)
      $fdisplay(fd, "event %0d %s %s %0d %0d %0d", k, event_kind[k], event_phase[k],
                event_job[k], event_at[k], event_length[k]);
  endfunction

  task automatic stress_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    apb_access(addr, 1'b1, data, unused, error);
    tb_check(!error, $sformatf("STRESS: write of %03h with PSLVERR", addr));
  endtask

  task automatic stress_read(logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_access(addr, 1'b0, 32'h0, data, error);
    tb_check(!error, $sformatf("STRESS: read of %03h with PSLVERR", addr));
  endtask

  task automatic stress_configure();
    for (int r = 0; r < NumRw; r++) stress_write(RwAddr[r], stress_config[r]);
    stress_write(AddrRxCtrl, 32'h1);
  endtask

  // The first access after the release comes in the first cycle the block may
  // take it, and every register must hold its reset value.
  task automatic stress_after_reset(int fd, int first);
    logic [31:0] value;
    logic [31:0] enable;
    bit          enable_written;
    enable_written = first == 1 || first == 3;
    enable         = first == 3 ? 32'h15 : 32'h1F;
    if (first == 1) stress_write(AddrIrqEnable, enable);
    else if (first != 3) stress_read(first == 0 ? 12'h000 : AddrQueueStatus, value);
    for (int k = 0; k < NumResetReads; k++) begin
      stress_read(ResetAddr[k], value);
      if (ResetAddr[k] == AddrSampleCount) continue;
      if (ResetAddr[k] == AddrIrqEnable && enable_written) begin
        tb_check(value == enable,
                 $sformatf("STRESS: IRQ_ENABLE written first after reset reads %08h", value));
        continue;
      end
      tb_check(value == ResetValue[k],
               $sformatf("STRESS: %03h reads %08h after reset, reset value %08h", ResetAddr[k],
                         value, ResetValue[k]));
    end
    $fdisplay(fd, "epoch %0d base %0d cycle %0d first %0d", reset_epoch, dut_base, cycle, first);
  endtask

  // Job number j among the pushes of this epoch with the given tag, the
  // oldest that has not finished
  function automatic int stress_owner(int tag, int after);
    for (int j = after + 1; j < stress_epoch.size(); j++)
      if (stress_epoch[j] == int'(reset_epoch) && !stress_killed[j] && stream_tag[j] == tag)
        return j;
    return -1;
  endfunction

  function automatic bit stress_closed(int j);
    for (int p = 0; p < packet_epoch.size(); p++)
      if (packet_epoch[p] == stress_epoch[j] && packet_number[p] == stress_number[j])
        return packet_closed[p];
    return 1'b0;
  endfunction

  function automatic void stress_reclass(int fd, int j, string class_name, string reason);
    if (stress_class[j] == class_name) return;
    stress_class[j] = class_name;
    $fdisplay(fd, "class %0d %s %s", j, class_name, reason);
  endfunction

  task automatic stress_push(int fd, int j);
    logic [31:0] start;
    int          block_now;
    int          window_start;
    int          window_len;
    int          mcs;
    int          nsym;

    // A bad push now and then, which must be dropped with BAD_JOB
    if (stream_uniform() < 0.05) begin
      stress_write(AddrRxJob, stream_uniform() < 0.5 ? 32'h0004_0000 : 32'h0000_0400);
      bad_pushes++;
      $fdisplay(fd, "bad %0d %0d", reset_epoch, cycle);
    end

    block_now    = int'(rf_strobes) - int'(dut_base);
    window_len   = stream_window_len[j];
    window_start = stream_window_start[j] - int'(dut_base);
    if (stress_kind[j] == "past") begin
      if (window_len > block_now - 8) window_len = block_now - 8 > 1 ? block_now - 8 : 1;
      window_start = block_now - 8 - window_len > 0 ? block_now - 8 - window_len : 0;
    end else if (window_start < 0) begin
      // The window began before the reset: its part after sample 0 is kept.
      window_len  += window_start;
      window_start = 0;
      if (window_len < 1) window_len = 1;
      stress_reclass(fd, j, stress_class[j] == "none" ? "none" : "any", "window cut by reset");
    end
    if (stress_class[j] != "none" && stress_kind[j] != "past" && reset_epoch != 0 &&
        window_start - PrerollSamples < StressSettle)
      stress_reclass(fd, j, "any", "PREROLL right after a reset");

    mcs  = stream_library[j] < 0 ? 0 : library_mcs[stream_library[j]];
    nsym = stream_library[j] < 0 ? 1 : library_nsym[stream_library[j]];
    start = 32'(window_start);
    stress_epoch[j]  = int'(reset_epoch);
    stress_number[j] = int'(queue_pushed);
    stream_tag[j]    = int'(next_tag);
    stress_write(AddrJobStart, start);
    stress_write(AddrRxJob, {4'h0, 10'(nsym), 2'(mcs), 16'(window_len)});
    $fdisplay(fd, "push %0d %0d %0d %0d %0d %0d %0d", j, reset_epoch, stress_number[j],
              stream_tag[j], window_start, window_len, cycle);
  endtask

  task automatic stress_reset(int fd, int k, inout int pushed);
    int now;
    int earliest;
    int first;
    now      = int'(rf_strobes);
    earliest = pushed;

    // Jobs of the ending epoch without a closed packet are cut off, but one
    // whose window and burst are long gone must have ended, and is judged.
    for (int j = 0; j < stress_epoch.size(); j++) begin
      if (stress_epoch[j] != int'(reset_epoch) || stress_killed[j] || stress_closed(j)) continue;
      if (stress_horizon(j) < now) continue;
      stress_killed[j] = 1'b1;
      $fdisplay(fd, "killed %0d %0d", j, reset_epoch);

      // Firmware pushes again a job whose window is still to come.
      if (preroll_start(j) > now + StressSettle) begin
        stress_killed[j] = 1'b0;
        stress_epoch[j]  = -1;
        stress_number[j] = -1;
        if (j < earliest) earliest = j;
        $fdisplay(fd, "repush %0d", j);
      end
    end
    pushed     = earliest;
    bad_pushes = 0;
    cov_busy = packet_open_i || job_list.size() != 0;
    cov_reset.sample();

    // The first access after the release is a read, a write, or a write
    // started while rst_ni is low, which must wait for PREADY and complete
    // once the block leaves reset.
    first = stream_int(0, 3);
    if (first == 3) begin
      fork
        do_reset(event_length[k]);
        begin
          wait (rst_no == 1'b0);
          stress_write(AddrIrqEnable, 32'h15);
        end
      join
    end else begin
      do_reset(event_length[k]);
    end
    stress_after_reset(fd, first);
    stress_configure();
    irq_union = '0;
  endtask

  // Jobs that may be taken while ARM is clear, or just after, lose their
  // outcome, but the job in acquisition and the receive side finish.
  function automatic void stress_disarm(int fd, int rearm_at, logic [31:0] queue_status);
    int taken;
    int tag;
    taken = -1;
    for (int j = 0; j < stress_epoch.size(); j++)
      if (stress_epoch[j] == int'(reset_epoch) && (stress_synced[j] || stress_closed(j)))
        taken = j;
    if (queue_status[10:8] != 0) begin
      tag = int'(queue_status[18:16]);
      taken = stress_owner(tag, taken);
    end
    for (int j = taken + 1; j < stream_library.size(); j++) begin
      if (stress_class[j] == "none" || stress_kind[j] == "recovery" || stress_killed[j] ||
          stress_synced[j] || stress_epoch[j] >= 0 && stress_epoch[j] != int'(reset_epoch))
        continue;
      if (preroll_start(j) < rearm_at + StressSettle)
        stress_reclass(fd, j, "any", "taken near a disarm");
    end
  endfunction

  task automatic stress_poison(int fd, int j);
    stress_write(12'h008, stress_config[0] & ~32'hF);
    stress_write(12'h080, stress_config[3] | 32'hFFFF);
    stress_write(12'h084, stress_config[4] | 32'hFFFF);
    $fdisplay(fd, "shadow %0d %0d", j, cycle);
  endtask

  task automatic stress_restore();
    stress_write(12'h008, stress_config[0]);
    stress_write(12'h080, stress_config[3]);
    stress_write(12'h084, stress_config[4]);
  endtask

  // Every job of the last epoch must have ended, the counters must account
  // for each, and the outcome of each job must be one the specification allows.
  task automatic stress_judge(int fd);
    logic [31:0] status;
    logic [31:0] done_count_read;
    logic [31:0] timeout_count;
    logic [31:0] lost_count;
    logic [31:0] errors;
    logic [31:0] done_info;
    longint unsigned deadline;
    int          closed;
    int          lost;
    int          last;
    bit          drained;
    bit          found;

    deadline = cycle + StressDrain;
    drained  = 1'b0;
    while (!drained && cycle < deadline) begin
      stress_read(AddrQueueStatus, status);
      drained = status[3:0] == 0 && status[10:8] == 0 && status[13:12] == 0 && !packet_open_i;
      if (!drained) repeat (200) @(posedge clk_i);
    end
    tb_check(drained, $sformatf("STRESS: not idle %0d cycles after the last job, QUEUE_STATUS %08h",
                                StressDrain, status));
    tb_check(!packet_open_i, "STRESS: a packet is still open after the last job");
    tb_check(status[28] == 0,
             $sformatf("STRESS: SYNC_PENDING with every status read, QUEUE_STATUS %08h", status));

    stress_read(12'h0C4, done_count_read);
    stress_read(12'h0C8, timeout_count);
    stress_read(12'h0CC, lost_count);
    stress_read(AddrErrStatus, errors);
    stress_read(12'h030, done_info);
    stress_read(AddrIrqStatus, status);
    irq_union |= status[4:0];
    closed = 0;
    lost   = 0;
    last   = -1;
    for (int p = 0; p < packet_epoch.size(); p++) begin
      if (packet_epoch[p] != reset_epoch) continue;
      tb_check(packet_closed[p], $sformatf("STRESS: packet of tag %0d open at the end",
                                           packet_tag[p]));
      if (packet_closed[p]) closed++;
      lost += int'(packet_lost[p]);
      last  = p;
    end
    tb_check(done_count_read == closed && timeout_count == queue_pushed - closed,
             $sformatf("STRESS: CNT_JOB_DONE %0d, CNT_TIMEOUT %0d, %0d jobs accepted, %0d packets",
                       done_count_read, timeout_count, queue_pushed, closed));
    tb_check(errors[2] == (lost != 0) && (lost_count != 0) == (lost != 0),
             $sformatf("STRESS: OVERRUN %0d, CNT_LOST_SYMBOL %0d, %0d lost symbols on the stream",
                       errors[2], lost_count, lost));
    tb_check(irq_union[1] == (closed != 0) && irq_union[2] == (timeout_count != 0) &&
             irq_union[4] == (errors[5:0] != 0) && !irq_union[3],
             $sformatf("STRESS: IRQ_STATUS %05b seen, %0d packets, CNT_TIMEOUT %0d, ERR %02h",
                       irq_union, closed, timeout_count, errors[5:0]));
    tb_check(errors[1] == (bad_pushes != 0),
             $sformatf("STRESS: BAD_JOB %0d after %0d bad pushes", errors[1], bad_pushes));
    if (last >= 0)
      tb_check(done_info[2:0] == packet_tag[last] && done_info[3] == (packet_lost[last] != 0),
               $sformatf("STRESS: JOB_DONE_INFO %08h, last packet tag %0d with %0d lost",
                         done_info, packet_tag[last], packet_lost[last]));

    for (int j = 0; j < stream_library.size(); j++) begin
      string seen;
      int    packet;
      packet = -1;
      for (int p = 0; p < packet_epoch.size(); p++)
        if (stress_epoch[j] >= 0 && packet_epoch[p] == stress_epoch[j] &&
            packet_number[p] == stress_number[j])
          packet = p;
      if (stress_epoch[j] < 0) seen = "unpushed";
      else if (packet < 0) seen = "none";
      else if (!packet_closed[packet]) seen = "truncated";
      else if (packet_lost[packet] != 0) seen = "lossy";
      else seen = "decode";
      $fdisplay(fd, "outcome %0d %s %s %0d %0d", j, stress_class[j], seen, stress_killed[j],
                packet);
      if (stress_killed[j]) continue;
      found = seen == "decode" || seen == "lossy";
      if (stress_class[j] == "decode")
        tb_check(seen == "decode", $sformatf("STRESS: job %0d (%s) should decode, seen %s", j,
                                             stress_kind[j], seen));
      else if (stress_class[j] == "none")
        tb_check(seen == "none", $sformatf("STRESS: job %0d (%s) should end without LLRs, seen %s",
                                           j, stress_kind[j], seen));
      else
        tb_check(found || seen == "none", $sformatf("STRESS: job %0d (%s) ended %s", j,
                                                    stress_kind[j], seen));
    end
    for (int p = 0; p < packet_epoch.size(); p++)
      $fdisplay(fd, "packet %0d %0d %0d %0d %0d %0d %0d %0d %0d", p, packet_epoch[p],
                packet_number[p], packet_tag[p], packet_first[p], packet_last[p],
                packet_llrs[p], packet_lost[p], packet_closed[p]);
  endtask

  task automatic do_stress(int jobs, int seed);
    int              fd;
    int              pushed;
    int              next_event;
    int              end_sample;
    int              rearm_at;
    int              shadow_job;
    int              restore_at;
    int              synced_upto;
    int              owner;
    int              recovery;
    longint unsigned deadline;
    logic [31:0]     status;
    logic [31:0]     rdata;
    bit              disarmed;
    bit              poisoned;

    stream_open("STRESS", "rec_stress.txt", fd);
    if (fd == 0) return;
    for (int r = 0; r < NumRw; r++) stress_read(RwAddr[r], stress_config[r]);
    stream_state = 64'hC2B2_AE3D_27D4_EB4F ^ (longint'(seed) * 64'hD1B5_4A32_D192_ED03);
    if (stream_state == 0) stream_state = 1;
    stress_draw(jobs);
    recovery = stream_library.size() - 1;
    stress_events(stream_int(2, 3), "reset", preroll_start(recovery) - StressSpacing);
    stress_events(stream_int(2, 3), "disarm", preroll_start(recovery) - StressSpacing);
    stress_sort_events();
    bp_percent = stream_int(0, 50);
    $fdisplay(fd, "bp %0d", bp_percent);
    stress_place(fd);

    end_sample = 0;
    for (int j = 0; j < jobs; j++) begin
      if (stream_window_start[j] + stream_window_len[j] > end_sample)
        end_sample = stream_window_start[j] + stream_window_len[j];
      if (stream_library[j] >= 0 && burst_end(j) > end_sample) end_sample = burst_end(j);
    end
    if (end_sample + StressTail > channel_length)
      tb_fail($sformatf("STRESS: the schedule ends at sample %0d, the channel at %0d",
                        end_sample, channel_length));

    pushed      = 0;
    next_event  = 0;
    disarmed    = 1'b0;
    poisoned    = 1'b0;
    shadow_job  = -1;
    restore_at  = 0;
    rearm_at    = 0;
    synced_upto = -1;
    bad_pushes  = 0;
    irq_union   = '0;
    deadline    = cycle + 64'(CyclesPerSample) * 64'(end_sample - int'(rf_strobes) + StressTail);
    forever begin
      // The recovery job waits for the last event.
      while (pushed < jobs && queued_max() < QueueDepth &&
             (stress_kind[pushed] != "recovery" || next_event == event_at.size())) begin
        if (stress_epoch[pushed] < 0 && !stress_killed[pushed]) stress_push(fd, pushed);
        pushed++;
      end
      if (!armed && !disarmed) stress_write(AddrRxCtrl, 32'h1);

      // resets and disarms
      if (next_event < event_at.size() && int'(rf_strobes) >= event_at[next_event]) begin
        stress_read(AddrQueueStatus, status);
        $fdisplay(fd, "fired %0d %0d %0d %0d %0d %0d", next_event, status[10:8], status[13:12],
                  status[3:0], packet_open_i, cycle);
        if (event_kind[next_event] == "reset") begin
          if (poisoned) poisoned = 1'b0;
          shadow_job  = -1;
          disarmed    = 1'b0;
          synced_upto = -1;
          stress_reset(fd, next_event, pushed);
        end else if (!disarmed) begin
          stress_write(AddrRxCtrl, 32'h0);
          disarmed = 1'b1;
          rearm_at = int'(rf_strobes) + event_length[next_event];
          stress_disarm(fd, rearm_at, status);
        end
        next_event++;
      end
      if (disarmed && int'(rf_strobes) >= rearm_at) begin
        stress_write(AddrRxCtrl, 32'h1);
        disarmed = 1'b0;
      end

      // events and status
      if (irq_i === 1'b1) begin
        stress_read(AddrIrqStatus, status);
        $fdisplay(fd_apb, "%0d IRQ %08h", cycle, status);
        stress_write(AddrIrqStatus, status);
        irq_union |= status[4:0];
        if (status[IrqSyncDone]) events_seen++;
        if (status[IrqJobTimeout]) events_seen++;
        if (status[IrqSyncDone]) begin
          sync_fresh = 1'b1;
          do_sync();
          owner = stress_owner(int'(last_sync_freq[31:29]), synced_upto);
          if (owner >= 0) begin
            stress_synced[owner] = 1'b1;
            synced_upto = owner;
            $fdisplay(fd, "sync %0d %0d %0d", owner, reset_epoch, cycle);
            if (stream_stall[owner] != 0) begin
              stall_from  = cycle + 2;
              stall_until = cycle + longint'(stream_stall[owner]) + 1;
            end
          end else begin
            $fdisplay(fd, "sync -1 %0d %0d", reset_epoch, cycle);
          end
        end
      end

      // shadowed registers changed in the first cycles of a job's PREROLL
      if (shadow_job < 0) begin
        for (int j = 0; j < pushed; j++)
          if (stress_shadow[j] && stress_epoch[j] == int'(reset_epoch) && !stress_killed[j] &&
              int'(rf_strobes) < stream_window_start[j]) begin
            shadow_job = j;
            break;
          end
      end
      if (shadow_job >= 0 && !poisoned && armed &&
          int'(rf_strobes) >= preroll_start(shadow_job) - StreamMargin) begin
        stress_read(AddrQueueStatus, status);
        if (status[10:8] == AcqPreroll && int'(status[18:16]) == stream_tag[shadow_job]) begin
          stress_poison(fd, shadow_job);
          poisoned   = 1'b1;
          restore_at = int'(rf_strobes) + stream_int(16, 100);
        end else if (int'(rf_strobes) >= stream_window_start[shadow_job]) begin
          $fdisplay(fd, "shadow_missed %0d %08h", shadow_job, status);
          stress_shadow[shadow_job] = 1'b0;
          shadow_job = -1;
        end
      end
      if (poisoned && int'(rf_strobes) >= restore_at) begin
        stress_restore();
        poisoned = 1'b0;
        stress_shadow[shadow_job] = 1'b0;
        shadow_job = -1;
      end

      if (stream_uniform() < 0.05) begin
        stress_read(RandomReads[stream_int(0, ReadChoices - 1)], rdata);
      end

      if (pushed == jobs && next_event == event_at.size() && stress_closed(recovery) &&
          int'(rf_strobes) > end_sample)
        break;
      if (cycle >= deadline) begin
        tb_fail($sformatf("STRESS: recovery job without a packet %0d samples after the last window",
                          StressTail));
        break;
      end
      if (shadow_job >= 0 && int'(rf_strobes) >= preroll_start(shadow_job) - StreamMargin)
        @(posedge clk_i);
      else repeat (stream_int(1, 40)) @(posedge clk_i);
    end
    if (poisoned) stress_restore();
    stress_judge(fd);
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  initial begin
    int          fd;
    string       line;
    string       op;
    int          count;
    int          line_number;
    logic [31:0] arg0;
    logic [31:0] arg1;
    logic [31:0] arg2;
    logic [31:0] rdata;
    longint unsigned number;
    bit          error;
    bit          ended;

    rst_no       = 1'b1;
    rfic_run_o   = 1'b0;
    psel_o       = 1'b0;
    penable_o    = 1'b0;
    pwrite_o     = 1'b0;
    paddr_o      = '0;
    pwdata_o     = '0;
    pstrb_o      = '0;
    pprot_o      = '0;
    irq_history  = '0;
    bp_percent   = 0;
    stall_from   = 1;
    stall_until  = 0;
    clear_mirror();

    // Power-on reset falls one time unit in, well before the first rising
    // edge, so every register sees it as an event.
    #1;
    random_state = seed * 32'h9E3779B9 + 32'h1234567;
    if (random_state == 0) random_state = 1;
    rst_no = 1'b0;
    $fdisplay(fd_reset, "%0d low", cycle);
    repeat (InitialReset) @(negedge clk_i);
    rst_no = 1'b1;
    $fdisplay(fd_reset, "%0d high", cycle);
    repeat (SyncStages) @(posedge clk_i);
    rfic_run_o <= 1'b1;

    fd = $fopen({outdir, "/prog.txt"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", outdir, "/prog.txt"});
      program_done = 1'b1;
    end else begin
      line_number = 0;
      ended = 1'b0;
      while (!ended && $fgets(line, fd) != 0) begin
        line_number++;
        op = "";
        count = $sscanf(line, "%s", op);
        if (count < 1 || op.len() == 0 || op[0] == "#") continue;
        case (op)
          "W": begin
            count = $sscanf(line, "%s %h %h", op, arg0, arg1);
            if (count != 3) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], 1'b1, arg1, rdata, error);
              tb_check(!error, $sformatf("W %03h %08h ended with PSLVERR", arg0, arg1));
            end
          end
          "R": begin
            count = $sscanf(line, "%s %h %h %h", op, arg0, arg1, arg2);
            if (count != 4) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], 1'b0, 32'h0, rdata, error);
              tb_check(!error && (rdata & arg2) == arg1,
                       $sformatf("R %03h read %08h err %0d, expected %08h under mask %08h", arg0,
                                 rdata, error, arg1, arg2));
            end
          end
          "E": begin
            count = $sscanf(line, "%s %h %h %h", op, arg0, arg1, arg2);
            if (count != 4) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], arg1[0], arg2, rdata, error);
              tb_check(error, $sformatf("E %03h write %0d completed without PSLVERR", arg0, arg1[0]));
              cov_pslverr = error;
              cov_pslverr_seen.sample();
            end
          end
          "RD": begin
            count = $sscanf(line, "%s %h", op, arg0);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              apb_access(arg0[11:0], 1'b0, 32'h0, rdata, error);
              tb_check(!error, $sformatf("RD %03h ended with PSLVERR", arg0));
              $fdisplay(fd_apb, "%0d RD %03h %08h", cycle, arg0[11:0], rdata);
            end
          end
          "WAIT": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else repeat (int'(number)) @(posedge clk_i);
          end
          "WAITS": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else while (longint'(rf_strobes) < number) @(posedge clk_i);
          end
          "IRQ": begin
            count = $sscanf(line, "%s %h %d", op, arg0, number);
            if (count != 3) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else do_irq(arg0, number);
          end
          "SYNC": do_sync();
          "STRB": do_strobe_walk();
          "STRESS": begin
            count = $sscanf(line, "%s %d", op, arg0);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else do_stress(int'(arg0), int'(seed));
          end
          "STREAM": begin
            // The schedule is drawn from the run's seed.
            count = $sscanf(line, "%s %d", op, arg0);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else do_stream(int'(arg0), int'(seed));
          end
          "COUNT": begin
            // Reads spaced so that they meet every phase of the strobe
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              for (int k = 0; k < int'(number); k++) begin
                apb_access(AddrSampleCount, 1'b0, 32'h0, rdata, error);
                tb_check(!error, "SAMPLE_COUNT read with PSLVERR");
                repeat (k % CyclesPerSample) @(posedge clk_i);
              end
            end
          end
          "BP": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2 || number > 100)
              tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else bp_percent = int'(number);
          end
          "STALL": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              // The window opens two edges on, which the sink reaches whichever edge
              // this operation follows.
              stall_from  = cycle + 2;
              stall_until = cycle + number + 1;
            end
          end
          "RESET": begin
            count = $sscanf(line, "%s %d", op, number);
            if (count != 2) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else begin
              cov_busy = packet_open_i || job_list.size() != 0;
              cov_reset.sample();
              do_reset(int'(number));
            end
          end
          "DONE": begin
            // DONE takes its timeout in hexadecimal, unlike IRQ.
            count = $sscanf(line, "%s %h %h", op, arg0, arg1);
            if (count != 3) tb_fail($sformatf("prog.txt line %0d malformed", line_number));
            else do_done(arg0[TagWidth-1:0], longint'(arg1));
          end
          "END": ended = 1'b1;
          default: tb_fail($sformatf("prog.txt line %0d: unknown operation %s", line_number, op));
        endcase
      end
      $fclose(fd);
      if (!ended) tb_fail("prog.txt has no END");
      program_done = 1'b1;
    end
  end

endmodule
