// =============================================================================
// pcn_capture_check.sv : capture buffer read margin checker
// =============================================================================

module pcn_capture_check
  import pcn_pkg::*;
#(
  localparam int SearchPorts = 4,
  localparam int Words = CaptureDepth / 2,
  localparam int AddrWidth = $clog2(Words),
  localparam int RunWidth = $clog2(CaptureDepth) + 1
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                sleep_i,
  input logic                                write_en_i,
  input logic                                rf_valid_i,
  input logic              [TimeWidth-1:0]   written_count_o,
  input logic              [SearchPorts-1:0] search_req_valid_i,
  input pcn_cap_req_t      [SearchPorts-1:0] search_req_i,
  input logic              [SearchPorts-1:0] search_req_ready_o,
  input logic              [SearchPorts-1:0] search_rsp_valid_o,
  input pcn_cap_pair_rsp_t [SearchPorts-1:0] search_rsp_o,
  input logic                                reader_rsp_valid_o,
  input pcn_cap_rsp_t                        reader_rsp_o,
  input logic                                write_now,
  input logic              [TimeWidth-1:0]   write_index_q,
  input logic              [AddrWidth-1:0]   ram_addr,
  input logic              [TimeWidth-1:0]   read_index,
  input logic              [1:0]             owner,
  input logic              [RunWidth-1:0]    run_samples_q,
  input logic                                run_break_q,
  input logic              [TimeWidth-1:0]   sample_count_q,
  input logic              [2:0]             phase_q,
  input logic                                even_held_q,
  input logic                                write_pending_q
);

  // Reads reach back at most four buffers, well inside half the counter range
  localparam int ReachLimit = 4 * CaptureDepth;
  localparam logic [1:0] OwnerListen = 2'd1;
  localparam logic [1:0] OwnerSearch = 2'd2;
  localparam logic [1:0] OwnerReader = 2'd3;
  localparam logic [AddrWidth:0] DepthMask = '1;

  // ---------------------------------------------------------------------------
  // Accesses
  // ---------------------------------------------------------------------------
  logic                   ram_write;
  logic                   port_read;
  logic                   listen_read;
  logic [TimeWidth-1:0]   read_pair;
  logic [TimeWidth-1:0]   read_distance;
  logic [SearchPorts-1:0] search_accept;
  logic [1:0]             search_port;

  assign ram_write     = write_now && !sleep_i;
  assign port_read     = (owner == OwnerSearch) || (owner == OwnerReader);
  assign listen_read   = owner == OwnerListen;
  assign read_pair     = {read_index[TimeWidth-1:1], 1'b1};
  assign read_distance = written_count_o - read_index;
  assign search_accept = search_req_valid_i & search_req_ready_o;

  always_comb begin
    search_port = '0;
    for (int port = 0; port < SearchPorts; port++) begin
      if (search_accept[port]) search_port = 2'(port);
    end
  end

  // ---------------------------------------------------------------------------
  // Run of written pairs
  // ---------------------------------------------------------------------------
  // A strobe not written ends the run, and the next pair written starts a new
  // one. Within the run every sample behind the written count was written.
  logic                 written_any_q;
  logic                 break_seen_q;
  logic [TimeWidth-1:0] run_length_q;
  logic                 contiguous;

  assign contiguous = written_any_q && (write_index_q == written_count_o + TimeWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_any_q <= 1'b0;
      break_seen_q  <= 1'b0;
      run_length_q  <= '0;
    end else begin
      if (rf_valid_i && !write_en_i) begin
        break_seen_q <= 1'b1;
      end else if (ram_write) begin
        break_seen_q <= 1'b0;
      end
      if (ram_write) begin
        written_any_q <= 1'b1;
        if (break_seen_q || !written_any_q) begin
          run_length_q <= TimeWidth'(2);
        end else if (run_length_q < TimeWidth'(ReachLimit)) begin
          run_length_q <= run_length_q + TimeWidth'(2);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record of the pair held by each word
  // ---------------------------------------------------------------------------
  // The proof follows one word, chosen freely and held for the whole trace.
  // Simulation keeps a record of every word.
  logic                 read_recorded;
  logic                 record_valid;
  logic [TimeWidth-1:0] record_pair;
  logic [AddrWidth-1:0] check_word;
  logic                 check_recorded;
  logic                 check_valid;
  logic [TimeWidth-1:0] check_pair;

`ifdef FORMAL
  logic [AddrWidth-1:0] watch_q;
  logic                 watch_valid_q;
  logic [TimeWidth-1:0] watch_pair_q;

  // Never reset and never loaded, so its value is free and constant
  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
    end else if (ram_write && ram_addr == watch_q) begin
      watch_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write && ram_addr == watch_q) begin
      watch_pair_q <= write_index_q;
    end
  end

  assign read_recorded  = ram_addr == watch_q;
  assign record_valid   = watch_valid_q;
  assign record_pair    = watch_pair_q;
  assign check_word     = watch_q;
  assign check_recorded = 1'b1;
  assign check_valid    = watch_valid_q;
  assign check_pair     = watch_pair_q;
`else
  logic [Words-1:0]     shadow_valid_q;
  logic [TimeWidth-1:0] shadow_pair_q [Words];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else if (ram_write) begin
      shadow_valid_q[ram_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write) begin
      shadow_pair_q[ram_addr] <= write_index_q;
    end
  end

  // The word last written stands in for the whole record between proofs
  logic [AddrWidth-1:0] last_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= '0;
    end else if (ram_write) begin
      last_word_q <= ram_addr;
    end
  end

  assign read_recorded  = 1'b1;
  assign record_valid   = shadow_valid_q[ram_addr];
  assign record_pair    = shadow_pair_q[ram_addr];
  assign check_word     = last_word_q;
  assign check_recorded = written_any_q;
  assign check_valid    = shadow_valid_q[last_word_q];
  assign check_pair     = shadow_pair_q[last_word_q];
`endif

  // ---------------------------------------------------------------------------
  // Requester rules
  // ---------------------------------------------------------------------------
  // Formal assumes what the front end, the sequencer and the requesters
  // guarantee, simulation checks it on them. A request lies behind the
  // written count, within four buffers. It may reach before the run, where
  // the sample was never written or is left from an earlier run, and the
  // response must then be flagged lost.
  logic strobe_spaced;
  logic asleep_idle;
  logic request_behind;
  logic search_even;
  logic rf_valid_q;
  logic in_run;
  logic found_written;
  logic found_newer;
  logic [TimeWidth-1:0] record_lead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_valid_q <= 1'b0;
    end else begin
      rf_valid_q <= rf_valid_i;
    end
  end

  assign strobe_spaced   = !(rf_valid_i && rf_valid_q);
  assign asleep_idle     = !(write_now && sleep_i);
  assign request_behind  = !port_read ||
                           ((read_distance != '0) && (read_distance <= TimeWidth'(ReachLimit)));
  assign search_even     = !(|search_accept) || !search_req_i[search_port].index[0];

  assign in_run        = read_distance <= run_length_q;
  assign record_lead   = record_pair - read_pair;
  assign found_written = record_valid && !record_lead[TimeWidth-1];
  assign found_newer   = found_written && (record_pair != read_pair);

`ifdef FORMAL
  always @* begin
    if (rst_ni) begin
      assume (strobe_spaced);
      assume (asleep_idle);
      assume (request_behind);
      assume (search_even);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Expected responses
  // ---------------------------------------------------------------------------
  logic                   listen_ready;
  logic [1:0]             stage_valid_q;
  logic [1:0]             stage_recorded_q;
  logic [1:0]             stage_newer_q;
  logic [1:0]             stage_exact_q;
  logic [1:0]             stage_in_run_q;
  logic [1:0]             stage_reader_q;
  logic [1:0][1:0]        stage_port_q;
  logic [1:0][TimeWidth-1:0] stage_index_q;
  logic                   response_due;
  logic [SearchPorts-1:0] search_due;

  assign listen_ready  = run_samples_q >= RunWidth'(FftSize);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], port_read};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_recorded_q <= {stage_recorded_q[0], read_recorded};
    stage_newer_q    <= {stage_newer_q[0], found_newer};
    stage_exact_q    <= {stage_exact_q[0], record_valid && (record_pair == read_pair)};
    stage_in_run_q   <= {stage_in_run_q[0], in_run};
    stage_reader_q   <= {stage_reader_q[0], owner == OwnerReader};
    stage_port_q     <= {stage_port_q[0], search_port};
    stage_index_q    <= {stage_index_q[0], read_index};
  end

  // A response is flagged lost exactly when its sample lies before the run
  // or was overwritten, and one not flagged carries its own pair.
  function automatic logic lost_ok(logic lost);
    return (lost == (stage_newer_q[1] || !stage_in_run_q[1])) && (lost || stage_exact_q[1]);
  endfunction

  logic response_lost;
  logic response_lost_ok;

  assign response_due     = stage_valid_q[1] && stage_reader_q[1];
  assign search_due       = (stage_valid_q[1] && !stage_reader_q[1]) ?
                            SearchPorts'(1) << stage_port_q[1] : '0;
  assign response_lost    = stage_reader_q[1] ? reader_rsp_o.lost : search_rsp_o[stage_port_q[1]].lost;
  assign response_lost_ok = !stage_recorded_q[1] || lost_ok(response_lost);

  // ---------------------------------------------------------------------------
  // Record invariant
  // ---------------------------------------------------------------------------
  // The word holds the newest pair that maps to it below the written count,
  // as long as that pair lies in the current run.
  logic [AddrWidth:0]   newest_offset;
  logic [TimeWidth-1:0] newest_pair;
  logic                 newest_in_run;
  logic                 record_shape;
  logic                 record_current;

  assign newest_offset  = (written_count_o[AddrWidth:0] - {check_word, 1'b1} - 1'b1) & DepthMask;
  assign newest_pair    = written_count_o - TimeWidth'(1) - TimeWidth'(newest_offset);
  assign newest_in_run  = TimeWidth'(newest_offset) + TimeWidth'(2) <= run_length_q;
  assign record_shape   = !check_recorded || !check_valid ||
                          (check_pair[0] && check_pair[AddrWidth:1] == check_word);
  assign record_current = !check_recorded || !newest_in_run ||
                          (check_valid && check_pair == newest_pair);

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FORMAL
      cap_strobe_spaced : assert (strobe_spaced);
      cap_asleep_idle : assert (asleep_idle);
      cap_request_behind : assert (request_behind);
      cap_search_even : assert (search_even);
`endif
      cap_run_contiguous : assert (!ram_write || break_seen_q || !written_any_q || contiguous);
      cap_run_read_written : assert (!port_read || !read_recorded || !in_run || found_written);
      cap_listen_lag : assert (!listen_read || read_index == written_count_o - TimeWidth'(FftSize));
      cap_listen_written : assert (!listen_read || !listen_ready || !read_recorded ||
          (record_valid && record_pair == {read_index[TimeWidth-1:1], 1'b1}));
      cap_reader_response : assert (reader_rsp_valid_o == response_due);
      cap_search_response : assert (search_rsp_valid_o == search_due);
      cap_reader_index : assert (!response_due || reader_rsp_o.index == stage_index_q[1]);
      cap_search_index : assert (!(|search_due) ||
          search_rsp_o[stage_port_q[1]].index == stage_index_q[1]);
      cap_response_lost : assert (!stage_valid_q[1] || response_lost_ok);

      // induction strengthening
      cap_written_even : assert (!written_any_q || !written_count_o[0]);
      cap_run_length : assert (run_length_q <= TimeWidth'(ReachLimit) && !run_length_q[0] &&
          (written_any_q == (run_length_q != '0)));
      cap_run_listen : assert (TimeWidth'(run_samples_q) ==
          ((run_length_q < TimeWidth'(CaptureDepth)) ? run_length_q : TimeWidth'(CaptureDepth)));
      cap_run_break : assert (run_break_q == break_seen_q);
      cap_pair_odd : assert (!(written_any_q || write_pending_q) || write_index_q[0]);
      cap_written_follows : assert (!written_any_q || write_pending_q ||
          written_count_o == write_index_q + TimeWidth'(1));
      cap_write_slot : assert (!write_pending_q || (phase_q == 3'd0 && rf_valid_q &&
          sample_count_q == write_index_q + TimeWidth'(1)));
      cap_even_held : assert (!even_held_q || sample_count_q[0]);
      cap_run_schedule : assert (break_seen_q || !written_any_q || (write_pending_q ?
          (written_any_q && write_index_q == written_count_o + TimeWidth'(1)) :
          (sample_count_q == written_count_o + TimeWidth'(even_held_q))));
      cap_run_unwritten : assert (written_any_q || (!check_valid && written_count_o == '0));
      cap_record_shape : assert (record_shape);
      cap_record_current : assert (record_current);
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (response_due && stage_recorded_q[1] && reader_rsp_o.lost);
      cover (response_due && stage_recorded_q[1] && !reader_rsp_o.lost &&
          (written_count_o - reader_rsp_o.index) >= TimeWidth'(CaptureDepth - 8));
      cover (listen_read && listen_ready && read_recorded);
      cover (|search_due && stage_recorded_q[1] && !stage_newer_q[1]);
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_cap_request_behind : assert property (port_read |->
      read_distance != '0 && read_distance <= TimeWidth'(ReachLimit))
  else $error("read of sample %0d with %0d samples written", read_index, written_count_o);

  a_cap_read_lost : assert property (port_read |-> ##2 response_lost_ok)
  else $error("read of an overwritten sample not flagged lost, or the reverse");

  a_cap_read_response : assert property (port_read |-> ##2
      (reader_rsp_valid_o || |search_rsp_valid_o) &&
      (reader_rsp_valid_o ? reader_rsp_o.index : search_rsp_o[stage_port_q[1]].index) ==
      $past(read_index, 2))
  else $error("read response missing or for another sample");

  a_cap_listen_lag : assert property (listen_read |-> read_index == written_count_o - TimeWidth'(FftSize))
  else $error("listen read of sample %0d, written count %0d", read_index, written_count_o);

  a_cap_listen_written : assert property (listen_read && listen_ready |->
      record_valid && record_pair == {read_index[TimeWidth-1:1], 1'b1})
  else $error("listen read of sample %0d finds another pair", read_index);

  a_cap_record_current : assert property (record_current)
  else $error("word %0d does not hold its newest pair", check_word);
`endif

endmodule
