// =============================================================================
// pcn_capture.sv : raw sample buffer on a fixed 8-phase schedule
// =============================================================================

module pcn_capture
  import pcn_pkg::*;
#(
    localparam int SearchPorts = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                sleep_i,
    input  logic                                write_en_i,
    input  logic                                rf_valid_i,
    input  pcn_raw_vec_t                        rf_sample_i,
    input  logic              [            1:0] listen_ant_i,
    output logic              [  TimeWidth-1:0] sample_count_o,
    output logic              [  TimeWidth-1:0] written_count_o,
    output logic                                listen_old_valid_o,
    output pcn_raw_t                            listen_old_o,
    output logic                                listen_old_missing_o,
    output logic              [  TimeWidth-1:0] listen_old_index_o,
    input  logic              [SearchPorts-1:0] search_req_valid_i,
    input  pcn_cap_req_t      [SearchPorts-1:0] search_req_i,
    output logic              [SearchPorts-1:0] search_req_ready_o,
    output logic              [SearchPorts-1:0] search_rsp_valid_o,
    output pcn_cap_pair_rsp_t [SearchPorts-1:0] search_rsp_o,
    input  logic                                reader_req_valid_i,
    input  pcn_cap_req_t                        reader_req_i,
    output logic                                reader_req_ready_o,
    output logic                                reader_rsp_valid_o,
    output pcn_cap_rsp_t                        reader_rsp_o
);

  // ---------------------------------------------------------------------------
  // Geometry and schedule
  // ---------------------------------------------------------------------------
  localparam int Words = CaptureDepth / 2;
  localparam int AddrWidth = $clog2(Words);
  localparam int HalfBits = $bits(pcn_raw_vec_t);
  localparam int WordBits = 2 * HalfBits;
  localparam int ListenLag = FftSize;
  localparam int RunWidth = $clog2(CaptureDepth) + 1;

  localparam logic [2:0] PhaseWrite = 3'd0;
  localparam logic [2:0] PhaseListen = 3'd1;
  localparam logic [2:0] PhaseReadA = 3'd4;
  localparam logic [2:0] PhaseReadB = 3'd5;
  localparam logic [2:0] PhaseOddOut = 3'd6;

  localparam logic [SearchPorts-1:0][2:0] SearchPhase = {3'd7, 3'd6, 3'd3, 3'd2};

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_LISTEN,
    OWNER_SEARCH,
    OWNER_READER
  } owner_e;

  // ---------------------------------------------------------------------------
  // Sample counter and phase
  // ---------------------------------------------------------------------------
  logic [TimeWidth-1:0] sample_count_q;
  logic [          2:0] phase_q;
  logic                 odd_strobe;
  logic                 even_strobe;

  assign odd_strobe  = rf_valid_i && sample_count_q[0];
  assign even_strobe = rf_valid_i && !sample_count_q[0];

  // Phase 0 follows the strobe of every odd sample, so strobes that stop and
  // restart realign the schedule without a reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
      phase_q        <= PhaseWrite;
    end else begin
      if (rf_valid_i) begin
        sample_count_q <= sample_count_q + 1'b1;
      end
      phase_q <= odd_strobe ? PhaseWrite : phase_q + 1'b1;
    end
  end

  assign sample_count_o = sample_count_q;

  // ---------------------------------------------------------------------------
  // Pair assembly
  // ---------------------------------------------------------------------------
  logic [ WordBits-1:0] pair_q;
  logic                 even_held_q;
  logic                 write_pending_q;
  logic [TimeWidth-1:0] write_index_q;
  logic [TimeWidth-1:0] written_q;
  logic [ RunWidth-1:0] run_samples_q;
  logic                 run_break_q;
  logic                 write_now;

  always_ff @(posedge clk_i) begin
    if (even_strobe && write_en_i) begin
      pair_q[HalfBits-1:0] <= rf_sample_i;
    end
    if (odd_strobe && write_en_i && even_held_q) begin
      pair_q[WordBits-1:HalfBits] <= rf_sample_i;
      write_index_q               <= sample_count_q;
    end
  end

  assign write_now = write_pending_q && (phase_q == PhaseWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_held_q     <= 1'b0;
      write_pending_q <= 1'b0;
      written_q       <= '0;
      run_samples_q   <= '0;
      run_break_q     <= 1'b0;
    end else begin
      if (even_strobe) begin
        even_held_q <= write_en_i;
      end else if (odd_strobe) begin
        even_held_q <= 1'b0;
      end

      if (odd_strobe) begin
        write_pending_q <= write_en_i && even_held_q;
      end else if (write_now) begin
        write_pending_q <= 1'b0;
      end

      if (write_now && !sleep_i) begin
        written_q <= write_index_q + 1'b1;
      end

      // A strobe not written ends the run, and the next pair written starts a
      // new one. The words of the old run stay readable until then.
      if (rf_valid_i && !write_en_i) begin
        run_break_q <= 1'b1;
      end else if (write_now && !sleep_i) begin
        run_break_q <= 1'b0;
      end

      if (write_now && !sleep_i) begin
        if (run_break_q) begin
          run_samples_q <= RunWidth'(2);
        end else if (run_samples_q < RunWidth'(CaptureDepth)) begin
          run_samples_q <= run_samples_q + RunWidth'(2);
        end
      end
    end
  end

  assign written_count_o = written_q;

  // ---------------------------------------------------------------------------
  // Port arbitration by phase
  // ---------------------------------------------------------------------------
  logic                     listen_slot_q;
  logic                     listen_read;
  logic   [SearchPorts-1:0] search_accept;
  logic                     reader_accept;
  logic   [            1:0] search_port;
  logic                     ram_enable;
  logic   [  AddrWidth-1:0] ram_addr;
  logic   [   WordBits-1:0] ram_rdata;
  logic   [  TimeWidth-1:0] read_index;
  owner_e                   owner;

  for (genvar port = 0; port < SearchPorts; port++) begin : g_search_ready
    assign search_req_ready_o[port] = !sleep_i && (phase_q == SearchPhase[port]);
  end

  assign reader_req_ready_o = !sleep_i && (phase_q == PhaseReadA || phase_q == PhaseReadB);
  assign search_accept      = search_req_valid_i & search_req_ready_o;
  assign reader_accept      = reader_req_valid_i && reader_req_ready_o;
  assign listen_read        = listen_slot_q && (phase_q == PhaseListen) && !sleep_i;

  always_comb begin
    search_port = '0;
    for (int port = 0; port < SearchPorts; port++) begin
      if (search_accept[port]) search_port = 2'(port);
    end
  end

  always_comb begin
    owner      = OWNER_NONE;
    read_index = search_req_i[search_port].index;
    if (|search_accept) begin
      owner = OWNER_SEARCH;
    end else if (reader_accept) begin
      owner      = OWNER_READER;
      read_index = reader_req_i.index;
    end else if (listen_read) begin
      owner      = OWNER_LISTEN;
      read_index = written_q - TimeWidth'(ListenLag);
    end
  end

  assign ram_enable = write_now || (owner != OWNER_NONE);
  assign ram_addr   = write_now ? write_index_q[AddrWidth:1] : read_index[AddrWidth:1];

  pcn_ram_sp #(
      .Depth(Words),
      .Width(WordBits)
  ) u_ram (
      .clk_i   (clk_i),
      .sleep_i (sleep_i),
      .enable_i(ram_enable),
      .write_i (write_now),
      .addr_i  (ram_addr),
      .wdata_i (pair_q),
      .rdata_o (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  // The distance counts the write of this frame, which precedes every read.
  // A sample before the start of the run was never written or is left from
  // an earlier run, so it is lost like an overwritten one.
  logic   [TimeWidth-1:0] read_distance;
  owner_e                 owner_q;
  logic   [          1:0] port_q;
  logic   [TimeWidth-1:0] index_q;
  logic                   lost_q;
  logic                   old_zero_q;

  assign read_distance = written_q - read_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q       <= OWNER_NONE;
      listen_slot_q <= 1'b0;
    end else begin
      owner_q       <= owner;
      listen_slot_q <= write_now && !sleep_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (owner != OWNER_NONE) begin
      port_q     <= search_port;
      index_q    <= read_index;
      lost_q     <= read_distance > TimeWidth'(run_samples_q);
      old_zero_q <= run_samples_q < RunWidth'(ListenLag);
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic [ WordBits-1:0] rsp_word_q;
  logic [TimeWidth-1:0] rsp_index_q;
  logic                 rsp_lost_q;
  logic                 rsp_half_q;
  logic                 rsp_to_port;

  assign rsp_to_port = (owner_q == OWNER_SEARCH) || (owner_q == OWNER_READER);

  always_ff @(posedge clk_i) begin
    if (rsp_to_port) begin
      rsp_word_q  <= ram_rdata;
      rsp_index_q <= index_q;
      rsp_lost_q  <= lost_q;
      rsp_half_q  <= index_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_rsp_valid_o <= '0;
      reader_rsp_valid_o <= 1'b0;
    end else begin
      search_rsp_valid_o <= (owner_q == OWNER_SEARCH) ? SearchPorts'(1) << port_q : '0;
      reader_rsp_valid_o <= owner_q == OWNER_READER;
    end
  end

  for (genvar port = 0; port < SearchPorts; port++) begin : g_search_rsp
    assign search_rsp_o[port].index  = rsp_index_q;
    assign search_rsp_o[port].sample = rsp_word_q;
    assign search_rsp_o[port].lost   = rsp_lost_q;
  end

  assign reader_rsp_o.index = rsp_index_q;
  assign reader_rsp_o.sample = rsp_half_q ? rsp_word_q[WordBits-1:HalfBits] : rsp_word_q[HalfBits-1:0];
  assign reader_rsp_o.lost = rsp_lost_q;

  // ---------------------------------------------------------------------------
  // Delayed listen samples, even one in phase 3 and odd one in phase 7
  // ---------------------------------------------------------------------------
  pcn_raw_vec_t [1:0] old_word;
  pcn_raw_t           old_odd_q;
  logic               old_odd_pending_q;

  // Words not written in this run read as zero, which keeps unknown RAM
  // contents out of the detector's clip test

  assign old_word = ram_rdata;

  always_ff @(posedge clk_i) begin
    if (owner_q == OWNER_LISTEN) begin
      listen_old_o         <= old_zero_q ? '0 : old_word[0][listen_ant_i];
      old_odd_q            <= old_zero_q ? '0 : old_word[1][listen_ant_i];
      listen_old_missing_o <= old_zero_q;
      listen_old_index_o   <= index_q;
    end else if (old_odd_pending_q && phase_q == PhaseOddOut) begin
      listen_old_o       <= old_odd_q;
      listen_old_index_o <= listen_old_index_o + TimeWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listen_old_valid_o <= 1'b0;
      old_odd_pending_q  <= 1'b0;
    end else begin
      listen_old_valid_o <= (owner_q == OWNER_LISTEN) ||
                            (old_odd_pending_q && phase_q == PhaseOddOut);
      if (owner_q == OWNER_LISTEN) begin
        old_odd_pending_q <= 1'b1;
      end else if (phase_q == PhaseOddOut || phase_q == PhaseWrite) begin
        old_odd_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [TimeWidth-1:0] search_index_accepted;
  assign search_index_accepted = search_req_i[search_port].index;

  strobe_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rf_valid_i |=> !rf_valid_i);

  search_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |search_accept |-> !search_index_accepted[0]);

  search_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |search_accept |-> $signed(
      search_index_accepted + TimeWidth'(1) - written_q
  ) < 0);

  reader_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reader_accept |-> $signed(
      reader_req_i.index - written_q
  ) < 0);

  one_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {write_now, listen_read, |search_accept, reader_accept}
  ));

  no_write_asleep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_now && sleep_i));

  search_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |search_accept |-> ##2 search_rsp_valid_o == $past(
      search_accept, 2
  ));

  reader_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reader_accept |-> ##2 reader_rsp_valid_o);

  // Margins against a record of the pair last written to every word
  logic [    Words-1:0] shadow_valid_q;
  logic [TimeWidth-1:0] shadow_pair_q   [Words];
  logic [AddrWidth-1:0] read_word;
  logic [TimeWidth-1:0] read_pair;
  logic                 read_word_valid;
  logic [TimeWidth-1:0] read_word_pair;
  logic                 port_read;
  logic                 port_read_q;
  logic                 found_written_q;
  logic                 found_newer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else if (write_now && !sleep_i) begin
      shadow_valid_q[write_index_q[AddrWidth:1]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_now && !sleep_i) begin
      shadow_pair_q[write_index_q[AddrWidth:1]] <= write_index_q;
    end
  end

  assign read_word       = read_index[AddrWidth:1];
  assign read_pair       = {read_index[TimeWidth-1:1], 1'b1};
  assign read_word_valid = shadow_valid_q[read_word];
  assign read_word_pair  = shadow_pair_q[read_word];
  assign port_read       = (owner == OWNER_SEARCH) || (owner == OWNER_READER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_read_q     <= 1'b0;
      found_written_q <= 1'b0;
      found_newer_q   <= 1'b0;
    end else begin
      port_read_q     <= port_read;
      found_written_q <= read_word_valid && $signed(read_word_pair - read_pair) >= 0;
      found_newer_q   <= read_word_valid && $signed(read_word_pair - read_pair) > 0;
    end
  end

  // A read not flagged lost finds its own pair in the word, neither an older
  // one (the sample was never written) nor a newer one (it was overwritten).
  read_not_unwritten_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_read_q && !lost_q |-> found_written_q);

  overwritten_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_read_q && found_newer_q |-> lost_q);

  listen_old_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owner == OWNER_LISTEN && run_samples_q >= RunWidth'(ListenLag) |->
      read_word_valid && read_word_pair == read_pair);
`endif

endmodule
