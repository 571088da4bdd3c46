// =============================================================================
// pcn_tb_llr_sink.sv : LLR stream sink with backpressure and checks
// =============================================================================

module pcn_tb_llr_sink
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  tvalid_i,
  output logic                  tready_o,
  input  logic [63:0]           tdata_i,
  input  logic [7:0]            tkeep_i,
  input  logic                  tlast_i,
  input  logic [TuserWidth-1:0] tuser_i,
  output logic                  packet_open_o
);

  localparam int TuserTagMsb   = 2;
  localparam int TuserJobFirst = 3;
  localparam int TuserSymFirst = 4;
  localparam int TuserLost     = 5;
  localparam int TuserStartLsb = 6;
  localparam int LlrMax        = 31;

  int unsigned random_state;

  // packet state
  bit          packet_open;
  bit          job_known;
  tb_job_t     job;
  int unsigned symbol;
  int unsigned beat;
  int unsigned llr_count;
  int          job_start_sc;
  bit          symbol_lost;
  bit          backpressure_seen;

  // coverage samples
  logic [1:0]  cov_mcs;
  logic        cov_backpressure;
  logic        cov_lost;
  int          cov_start_sc;

  assign packet_open_o = packet_open;

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  covergroup cg_job;
    cp_mcs: coverpoint cov_mcs {bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3};}
    cp_backpressure: coverpoint cov_backpressure {bins off = {0}; bins on = {1};}
    cx_mcs_backpressure: cross cp_mcs, cp_backpressure;
  endgroup

  covergroup cg_symbol;
    cp_lost: coverpoint cov_lost {bins good = {0}; bins lost = {1};}
  endgroup

  // the first LLR above an upper or a lower outer pilot
  covergroup cg_start;
    cp_start_sc: coverpoint cov_start_sc {
      bins upper = {[82 : 434]};
      bins lower = {[-431 : -79]};
    }
  endgroup

  cg_job    cov_job = new();
  cg_symbol cov_symbol = new();
  cg_start  cov_start = new();

  // ---------------------------------------------------------------------------
  // Backpressure
  // ---------------------------------------------------------------------------
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  initial begin
    tready_o          = 1'b1;
    packet_open       = 1'b0;
    job_known         = 1'b0;
    job               = '0;
    symbol            = 0;
    beat              = 0;
    llr_count         = 0;
    backpressure_seen = 1'b0;
    wait (args_ready);
    random_state = seed * 32'h85EBCA6B + 32'h27D4EB2F;
    if (random_state == 0) random_state = 1;
  end

  always @(posedge clk_i) begin
    bit stalled;
    bit dropped;
    stalled  = cycle + 1 >= stall_from && cycle + 1 <= stall_until;
    dropped  = bp_percent != 0 && next_random() % 100 < bp_percent;
    tready_o <= !(stalled || dropped);
  end

  // ---------------------------------------------------------------------------
  // Beat checks
  // ---------------------------------------------------------------------------
  function automatic string check_lanes(logic [63:0] data, logic [7:0] keep, bit lost);
    logic [7:0] lane;
    for (int i = 0; i < 8; i++) begin
      lane = data[8*i+:8];
      if (!keep[i] && lane != 0) return $sformatf("unused lane %0d is %02h", i, lane);
      if (lost && lane != 0) return $sformatf("lane %0d of a lost symbol is %02h", i, lane);
      if (lane[7:5] != {3{lane[5]}}) return $sformatf("lane %0d %02h not sign-extended", i, lane);
      if (int'($signed(lane)) < -LlrMax) return $sformatf("lane %0d %02h below -31", i, lane);
    end
    return "";
  endfunction

  function automatic void start_job(logic [TagWidth-1:0] tag);
    job_known = jobs_take(tag, job);
    if (!job_known) tb_fail($sformatf("packet with tag %0d matches no pushed job", tag));
    symbol    = 0;
    beat      = 0;
    llr_count = 0;
    packet_epoch.push_back(reset_epoch);
    packet_number.push_back(job_known ? int'(job.number) : -1);
    packet_tag.push_back(tag);
    packet_first.push_back(cycle);
    packet_last.push_back(cycle);
    packet_llrs.push_back(0);
    packet_lost.push_back(0);
    packet_closed.push_back(1'b0);
  endfunction

  function automatic void take_beat();
    string               problem;
    logic [TagWidth-1:0] tag;
    bit                  job_first;
    bit                  sym_first;
    int                  start_sc;
    bit                  lost;
    int unsigned         per_symbol;
    bit                  symbol_end;
    bit                  job_end;
    logic [7:0]          keep_expected;

    tag       = tuser_i[TuserTagMsb:0];
    job_first = tuser_i[TuserJobFirst];
    sym_first = tuser_i[TuserSymFirst];
    lost      = tuser_i[TuserLost];
    start_sc  = int'($signed(tuser_i[TuserStartLsb+:StartScWidth]));
    problem   = "";

    $fdisplay(fd_llr, "%0d %016h %02h %04h %0d", cycle, tdata_i, tkeep_i, tuser_i, tlast_i);

    if (!packet_open) begin
      if (!job_first) problem = "packet starts without JOB_FIRST";
      start_job(tag);
      packet_open  = 1'b1;
      job_start_sc = start_sc;
      cov_start_sc = start_sc;
      cov_start.sample();
      // Even a lost training symbol leaves the start of some integer offset.
      if (!start_sc_legal(start_sc))
        problem = $sformatf("START_SC %0d is not above an outer pilot", start_sc);
    end else if (job_first) begin
      problem = "JOB_FIRST inside an open packet";
      start_job(tag);
      job_start_sc = start_sc;
    end else if (job_known && tag != job.tag) begin
      problem = $sformatf("tag %0d inside the packet of tag %0d", tag, job.tag);
    end

    if (beat == 0) begin
      symbol_lost = lost;
      cov_lost    = lost;
      cov_symbol.sample();
    end
    if (problem == "" && sym_first != (beat == 0))
      problem = $sformatf("SYM_FIRST %0d on beat %0d of symbol %0d", sym_first, beat, symbol);
    if (problem == "" && start_sc != job_start_sc)
      problem = $sformatf("START_SC changes from %0d to %0d inside the job", job_start_sc,
                          start_sc);
    if (problem == "" && lost != symbol_lost) problem = "LOST changes inside the symbol";
    if (problem == "") problem = check_lanes(tdata_i, tkeep_i, lost);

    if (job_known) begin
      per_symbol    = beats_per_symbol(int'(job.mcs));
      symbol_end    = beat + 1 == per_symbol;
      job_end       = symbol_end && symbol + 1 == int'(job.nsym);
      keep_expected = symbol_end ? last_keep(int'(job.mcs)) : 8'hFF;
      if (problem == "" && tkeep_i != keep_expected)
        problem = $sformatf("TKEEP %02h on beat %0d of %0d, expected %02h", tkeep_i, beat,
                            per_symbol, keep_expected);
      if (problem == "" && tlast_i != job_end)
        problem = $sformatf("TLAST %0d on beat %0d of symbol %0d of %0d", tlast_i, beat, symbol,
                            job.nsym);
    end else begin
      symbol_end = tkeep_i != 8'hFF;
      job_end    = tlast_i;
    end
    tb_check(problem == "", problem);

    seen_llr_beats++;
    llr_count += $countones(tkeep_i);
    packet_last[$]  = cycle;
    packet_llrs[$] += $countones(tkeep_i);
    if (beat == 0 && lost) packet_lost[$]++;
    if (tlast_i) packet_closed[$] = 1'b1;
    beat++;
    if (symbol_end) begin
      beat = 0;
      symbol++;
    end

    if (tlast_i) begin
      if (job_known) begin
        tb_check(llr_count == int'(job.nsym) * NumData * llr_per_subcarrier(int'(job.mcs)),
                 $sformatf("job %0d ended with %0d LLRs, expected %0d", job.tag, llr_count,
                           int'(job.nsym) * NumData * llr_per_subcarrier(int'(job.mcs))));
        llr_start_sc[int'(job.number)] = job_start_sc;
        start_pair(int'(job.number));
        cov_mcs          = job.mcs;
        cov_backpressure = backpressure_seen;
        cov_job.sample();
      end
      backpressure_seen = 1'b0;
      done_count[tag]++;
      seen_jobs++;
      packet_open = 1'b0;
      symbol      = 0;
      beat        = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // reset truncates the open packet
      packet_open = 1'b0;
      symbol      = 0;
      beat        = 0;
    end else begin
      if (tvalid_i === 1'b1 && tready_o === 1'b0) backpressure_seen = 1'b1;
      if (tvalid_i === 1'b1 && tready_o === 1'b1) take_beat();
    end
  end

endmodule
