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

  typedef struct packed {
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

  // jobs pushed by the host and consumed by the sink
  tb_job_t         job_list[$];
  int unsigned     done_count[NumTags];
  int unsigned     bp_percent;
  longint unsigned stall_from;
  longint unsigned stall_until;
  int unsigned     rf_strobes;

  // monitor activity
  int unsigned     seen_capture_reads;
  int unsigned     seen_nco_samples;
  int unsigned     seen_nco_skipped;
  int unsigned     seen_nco_updates;
  int unsigned     seen_fft_blocks;
  int unsigned     seen_eq_symbols;
  int unsigned     seen_llr_beats;
  int unsigned     seen_jobs;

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
    for (int t = 0; t < NumTags; t++) done_count[t] = 0;
  endfunction

  // Jobs that time out leave no trace on the stream, so the first queued job
  // with the tag is taken and every older one is dropped.
  function automatic bit jobs_take(logic [TagWidth-1:0] tag, output tb_job_t job);
    for (int i = 0; i < job_list.size(); i++) begin
      if (job_list[i].tag == tag) begin
        job = job_list[i];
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
