// =============================================================================
// pcn_tb_pkg.sv : shared state and helpers of the top-level testbench
// =============================================================================

package pcn_tb_pkg;

  import pcn_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int          RawRing      = 16384;
  localparam int          MessageLimit = 50;
  localparam int          NumTags      = 8;
  localparam int unsigned ApbIrqStatus = 32'h018;
  localparam int unsigned ApbIrqEnable = 32'h01C;
  localparam int unsigned ApbJobStart  = 32'h00C;
  localparam int unsigned ApbRxJob     = 32'h010;
  localparam int unsigned ApbSyncFirst = 32'h040;
  localparam int          StrobeHistory = 16;
  localparam int          StartScWidth = 10;

  typedef struct packed {
    logic [31:0]            number;
    logic [TagWidth-1:0]    tag;
    logic [1:0]             mcs;
    logic [NsymWidth-1:0]   nsym;
    logic [TimeWidth-1:0]   window_start;
    logic [WinLenWidth-1:0] window_len;
  } tb_job_t;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned     pass_count;
  int unsigned     fail_count;
  string           outdir;
  int unsigned     seed;
  bit              args_ready;
  bit              program_done;

  // case arguments
  real             dc_offset[2*NumAnt];
  bit              dc_scales_with_gain;
  int unsigned     rf_latency;
  longint unsigned max_cycles;

  // record files
  int              fd_rf;
  int              fd_gain;
  int              fd_llr;
  int              fd_apb;
  int              fd_eq;
  int              fd_fft;
  int              fd_reset;
  bit              rec_fft_en;

  // start subcarrier of a job's status and of its packet, by push number
  int              sync_start_sc[int];
  int              llr_start_sc[int];
  int              last_synced;

  // jobs pushed by the host and consumed by the sink
  tb_job_t         job_list[$];
  int unsigned     done_count[NumTags];
  int unsigned     bp_percent;
  longint unsigned stall_from;
  longint unsigned stall_until;
  int unsigned     rf_strobes;

  // strobes the block has taken before each edge, by cycle
  logic [TimeWidth-1:0] strobe_at[StrobeHistory];

  // burst library of a random job stream and the bursts placed from it
  bit              library_ready;
  int              channel_length;
  int              library_mcs[$];
  int              library_nsym[$];
  int              place_library[$];
  int              place_start[$];
  real             place_eps[$];
  real             place_gain[$];

  // job queue model: accepted pushes and the departures known to have happened
  int unsigned     queue_pushed;
  int unsigned     queue_left_seen;

  // resets since the run began, and the channel index of the block's sample 0
  int unsigned     reset_epoch;
  int unsigned     dut_base;

  // packets as the sink saw them, in arrival order
  int unsigned     packet_epoch[$];
  int              packet_number[$];
  int unsigned     packet_tag[$];
  longint unsigned packet_first[$];
  longint unsigned packet_last[$];
  int unsigned     packet_llrs[$];
  int unsigned     packet_lost[$];
  bit              packet_closed[$];

  // antenna faults over a span of channel samples (1 dead, 2 saturated)
  int              span_ant[$];
  int              span_kind[$];
  int              span_from[$];
  int              span_to[$];

  // monitor activity
  int unsigned     seen_capture_reads;
  int unsigned     seen_nco_samples;
  int unsigned     seen_nco_skipped;
  int unsigned     seen_nco_updates;
  int unsigned     seen_fft_blocks;
  int unsigned     seen_eq_symbols;
  int unsigned     seen_llr_beats;
  int unsigned     seen_jobs;
  int unsigned     seen_track_stops;
  int unsigned     seen_track_stops_short;

  // raw samples as the block took them, by sample index
  logic [TimeWidth-1:0] raw_index[RawRing];
  bit                   raw_valid[RawRing];
  pcn_raw_vec_t         raw_sample[RawRing];

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  function automatic void tb_pass();
    pass_count++;
  endfunction

  // Messages stop after a limit to keep logs readable; the count goes on.
  function automatic void tb_fail(string message);
    fail_count++;
    if (fail_count <= MessageLimit) begin
`ifdef VERILATOR
      // The first $error ends a Verilator run, so it is raised once at the end.
      $display("%%Error: cycle %0d: %s", cycle, message);
`else
      $error("cycle %0d: %s", cycle, message);
`endif
    end
  endfunction

  function automatic void tb_check(bit ok, string message);
    if (ok) tb_pass();
    else tb_fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream numerology
  // ---------------------------------------------------------------------------
  function automatic int unsigned llr_per_subcarrier(int unsigned mcs);
    return 2 * (mcs + 1);
  endfunction

  function automatic int unsigned beats_per_symbol(int unsigned mcs);
    return (NumData * llr_per_subcarrier(mcs) + 7) / 8;
  endfunction

  function automatic logic [7:0] last_keep(int unsigned mcs);
    int unsigned lanes;
    lanes = NumData * llr_per_subcarrier(mcs) % 8;
    if (lanes == 0) return 8'hFF;
    return 8'((1 << lanes) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Subcarrier order of the LLRs
  // ---------------------------------------------------------------------------
  function automatic bit is_pilot(int f);
    int u;
    if (f == 0 || f > UsedHalf || f < -UsedHalf) return 1'b0;
    u = f < 0 ? f + UsedHalf : f + UsedHalf - 1;
    return u % PilotSpacing == PilotOffset;
  endfunction

  function automatic bit is_outer(int f);
    return f >= TrainLow && f <= UsedHalf || f <= -TrainLow && f >= -UsedHalf;
  endfunction

  function automatic int bin_of(int f);
    return ((f % FftSize) + FftSize) % FftSize;
  endfunction

  // one above the outer pilot whose bin leaves the FFT first
  function automatic int start_sc_of(int eps_int);
    int first_bin;
    int first_pilot;
    first_bin   = FftSize;
    first_pilot = 0;
    for (int f = -UsedHalf; f <= UsedHalf; f++) begin
      if (is_outer(f) && is_pilot(f) && bin_of(f + eps_int) < first_bin) begin
        first_bin   = bin_of(f + eps_int);
        first_pilot = f;
      end
    end
    return first_pilot + 1;
  endfunction

  function automatic bit start_sc_legal(int start_sc);
    return is_outer(start_sc - 1) && is_pilot(start_sc - 1);
  endfunction

  // outer data subcarriers from the start, cyclically, then the inner ones
  function automatic void llr_order(int start_sc, output int order[NumData]);
    int count;
    int f;
    count = 0;
    for (int step = 0; step < FftSize; step++) begin
      f = bin_of(start_sc + step);
      if (f >= FftSize / 2) f -= FftSize;
      if (is_outer(f) && !is_pilot(f)) begin
        if (count < NumData) order[count] = f;
        count++;
      end
    end
    for (f = -TrainLow + 1; f < TrainLow; f++) begin
      if (f != 0 && !is_pilot(f)) begin
        if (count < NumData) order[count] = f;
        count++;
      end
    end
    if (count != NumData) $fatal(1, "LLR order holds %0d subcarriers", count);
  endfunction

  // ---------------------------------------------------------------------------
  // Raw sample record
  // ---------------------------------------------------------------------------
  function automatic void raw_clear();
    for (int i = 0; i < RawRing; i++) raw_valid[i] = 1'b0;
  endfunction

  function automatic void raw_store(logic [TimeWidth-1:0] index, pcn_raw_vec_t sample);
    int slot;
    slot = int'(index % RawRing);
    raw_index[slot]  = index;
    raw_valid[slot]  = 1'b1;
    raw_sample[slot] = sample;
  endfunction

  function automatic bit raw_lookup(logic [TimeWidth-1:0] index, output pcn_raw_vec_t sample);
    int slot;
    slot   = int'(index % RawRing);
    sample = raw_sample[slot];
    return raw_valid[slot] && raw_index[slot] == index;
  endfunction

  // ---------------------------------------------------------------------------
  // Job list
  // ---------------------------------------------------------------------------
  function automatic void jobs_reset();
    job_list.delete();
    queue_pushed    = 0;
    queue_left_seen = 0;
    for (int t = 0; t < NumTags; t++) begin
      done_count[t] = 0;
    end
    sync_start_sc.delete();
    llr_start_sc.delete();
    last_synced = -1;
  endfunction

  // The status and the packet of one job name the same start subcarrier,
  // whichever is seen first.
  function automatic void start_pair(int number);
    if (!sync_start_sc.exists(number) || !llr_start_sc.exists(number)) return;
    tb_check(sync_start_sc[number] == llr_start_sc[number],
             $sformatf("job %0d: START_SC %0d in TUSER, %0d in SYNC_METRIC", number,
                       llr_start_sc[number], sync_start_sc[number]));
    sync_start_sc.delete(number);
    llr_start_sc.delete(number);
  endfunction

  // Tags are given in push order from 0 after reset, so the status of tag t
  // belongs to the first job past the last one published that has tag t.
  function automatic void start_of_sync(int tag, int start_sc);
    int number;
    number = last_synced + 1;
    while (number % NumTags != tag) number++;
    last_synced = number;
    sync_start_sc[number] = start_sc;
    start_pair(number);
  endfunction

  // Jobs that time out leave no trace on the stream, so the first queued job
  // with the tag is taken and every older one is dropped.
  function automatic bit jobs_take(logic [TagWidth-1:0] tag, output tb_job_t job);
    for (int i = 0; i < job_list.size(); i++) begin
      if (job_list[i].tag == tag) begin
        job = job_list[i];
        if (job.number + 1 > queue_left_seen) queue_left_seen = job.number + 1;
        for (int k = 0; k <= i; k++) void'(job_list.pop_front());
        return 1'b1;
      end
    end
    job = '0;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Real helpers
  // ---------------------------------------------------------------------------
  function automatic int round_real(real value);
    if (value >= 0.0) return $rtoi($floor(value + 0.5));
    return -$rtoi($floor(-value + 0.5));
  endfunction

  function automatic real wrap_turns(real value);
    return value - $floor(value + 0.5);
  endfunction

endpackage
