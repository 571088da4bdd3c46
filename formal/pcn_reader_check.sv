// =============================================================================
// pcn_reader_check.sv : symbol reader window order and margin checker
// =============================================================================

module pcn_reader_check
  import pcn_pkg::*;
#(
  parameter type cap_req_t = pcn_cap_req_t,
  parameter type cap_rsp_t = pcn_cond_rsp_t,
  parameter int  FifoDepth = 8,
  localparam int CountWidth = $clog2(FifoDepth) + 3,
  localparam int FifoIndexWidth = $clog2(FifoDepth),
  localparam int FifoCountWidth = $clog2(FifoDepth + 1),
  localparam int EntryWidth = $bits(pcn_iq_vec_t) + 1
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 burst_valid_i,
  input pcn_burst_t           burst_i,
  input logic                 burst_ready_o,
  input logic [TimeWidth-1:0] written_count_i,
  input logic                 next_due_valid_i,
  input logic [TimeWidth-1:0] next_due_i,
  input logic                 cap_req_valid_o,
  input cap_req_t             cap_req_o,
  input logic                 cap_req_ready_i,
  input logic                 cap_rsp_valid_i,
  input cap_rsp_t             cap_rsp_i,
  input logic                 out_valid_o,
  input pcn_tsample_t         out_o,
  input logic                 out_ready_i,
  input logic                 lost_event_o,
  input logic [1:0]                req_state_q,
  input logic [NsymWidth-1:0]      req_window_q,
  input logic [TimeWidth-1:0]      window_start_q,
  input logic [TimeWidth-1:0]      window_end_q,
  input logic [BinWidth-1:0]       req_position_q,
  input logic                      req_valid_q,
  input logic [TimeWidth-1:0]      req_index_q,
  input logic [FifoCountWidth-1:0] reserved_q,
  input logic [EntryWidth-1:0]     fifo_q [FifoDepth],
  input logic [FifoIndexWidth-1:0] fifo_read_q,
  input logic [FifoIndexWidth-1:0] fifo_write_q,
  input logic [FifoCountWidth-1:0] fifo_count_q,
  input logic [NsymWidth-1:0]      ctx_nsym,
  input logic [1:0]                out_state_q,
  input logic [NsymWidth-1:0]      out_window_q,
  input logic [BinWidth-1:0]       out_position_q,
  input logic [1:0]                out_antenna_q,
  input logic [TimeWidth-1:0]      own_reach_q,
  input logic [TimeWidth-1:0]      hold_by_q
);

  localparam logic [BinWidth-1:0]  LastPosition = BinWidth'(FftSize - 1);
  localparam logic [1:0]           LastAntenna = 2'(NumAnt - 1);
  localparam logic [TimeWidth-1:0] WindowLength = TimeWidth'(FftSize);
  localparam logic [TimeWidth-1:0] WindowStep = TimeWidth'(SymSamples);

  typedef enum logic [1:0] {
    MODEL_IDLE,
    MODEL_DATA,
    MODEL_AFTER,
    MODEL_FLUSH
  } model_e;

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  logic burst_take;
  logic request_take;
  logic out_take;

  assign burst_take   = burst_valid_i && burst_ready_o;
  assign request_take = cap_req_valid_o && cap_req_ready_i;
  assign out_take     = out_valid_o && out_ready_i;

  // ---------------------------------------------------------------------------
  // Request model
  // ---------------------------------------------------------------------------
  logic                  requesting_q;
  logic [NsymWidth:0]    request_window_q;
  logic [BinWidth-1:0]   request_position_q;
  logic [TimeWidth-1:0]  request_start_q;
  logic [NsymWidth-1:0]  nsym_q;
  logic                  window_written_q;
  logic                  next_written_q;
  logic [TimeWidth-1:0]  end_margin;
  logic [TimeWidth-1:0]  next_margin;
  logic                  window_written;
  logic                  next_written;
  logic [TimeWidth-1:0]  request_expected;
  logic [CountWidth-1:0] outstanding_q;

  assign end_margin       = written_count_i - (request_start_q + WindowLength);
  assign next_margin      = end_margin - WindowStep;
  assign window_written   = window_written_q || !end_margin[TimeWidth-1];
  assign next_written     = next_written_q || !next_margin[TimeWidth-1];
  assign request_expected = request_start_q + TimeWidth'(bit_reverse(request_position_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requesting_q       <= 1'b0;
      request_window_q   <= '0;
      request_position_q <= '0;
      request_start_q    <= '0;
      nsym_q             <= '0;
      window_written_q   <= 1'b0;
      next_written_q     <= 1'b0;
      outstanding_q      <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(request_take) - CountWidth'(cap_rsp_valid_i);

      if (burst_take) begin
        requesting_q       <= 1'b1;
        request_window_q   <= '0;
        request_position_q <= '0;
        request_start_q    <= burst_i.timing_index - TimeWidth'(burst_i.ctx.backoff);
        nsym_q             <= burst_i.ctx.nsym;
        window_written_q   <= 1'b0;
        next_written_q     <= 1'b0;
      end else if (request_take && request_position_q == LastPosition) begin
        request_position_q <= '0;
        request_window_q   <= request_window_q + 1'b1;
        request_start_q    <= request_start_q + WindowStep;
        window_written_q   <= next_written;
        next_written_q     <= 1'b0;
        if (request_window_q == {1'b0, nsym_q}) begin
          requesting_q <= 1'b0;
        end
      end else begin
        window_written_q <= window_written;
        next_written_q   <= next_written;
        if (request_take) begin
          request_position_q <= request_position_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output model
  // ---------------------------------------------------------------------------
  model_e                model_q;
  logic [NsymWidth-1:0]  model_window_q;
  logic [BinWidth-1:0]   model_position_q;
  logic [1:0]            model_antenna_q;
  logic                  sample_end;
  logic                  window_end;
  logic                  data_out;
  logic                  flush_out;
  pcn_sym_kind_e         kind_expected;

  assign sample_end    = out_take && model_antenna_q == LastAntenna;
  assign window_end    = sample_end && model_position_q == LastPosition;
  assign data_out      = out_take && model_q == MODEL_DATA;
  assign flush_out     = out_take && (model_q == MODEL_FLUSH || model_q == MODEL_AFTER);
  assign kind_expected = (model_window_q == '0) ? SYM_TRAINING : SYM_DATA;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q        <= MODEL_IDLE;
      model_window_q   <= '0;
      model_position_q <= '0;
      model_antenna_q  <= '0;
    end else if (burst_take) begin
      model_q        <= MODEL_DATA;
      model_window_q   <= '0;
      model_position_q <= '0;
      model_antenna_q  <= '0;
    end else if (out_take) begin
      model_antenna_q <= model_antenna_q + 1'b1;
      if (sample_end) begin
        model_position_q <= model_position_q + 1'b1;
      end
      if (model_q == MODEL_AFTER) begin
        model_q <= MODEL_FLUSH;
      end
      if (window_end) begin
        if (model_q == MODEL_DATA && model_window_q != nsym_q) begin
          model_window_q <= model_window_q + 1'b1;
        end else if (model_q == MODEL_DATA) begin
          model_q <= MODEL_AFTER;
        end else begin
          model_q <= MODEL_IDLE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample contents
  // ---------------------------------------------------------------------------
  // Responses return in request order, so response n carries the sample of
  // data sample n. Formal follows one response, chosen freely, and one bit of
  // each antenna. Simulation keeps every response.
  logic [CountWidth-1:0] response_count_q;
  logic [CountWidth-1:0] sample_count_q;
  logic                  data_ok;
  logic                  lost_ok;
  logic                  lost_end_q;

`ifdef FORMAL
  logic [CountWidth-1:0] watch_q;
  logic                  watch_valid_q;
  logic [NumAnt-1:0]     watch_bits_q;
  logic                  watch_lost_q;
  logic                  watch_out;

  // Never reset and never loaded, so its value is free and constant
  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
    end else if (cap_rsp_valid_i && response_count_q == watch_q) begin
      watch_valid_q <= 1'b1;
    end else if (sample_end && model_q == MODEL_DATA && sample_count_q == watch_q) begin
      watch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cap_rsp_valid_i && response_count_q == watch_q) begin
      for (int ant = 0; ant < NumAnt; ant++) begin
        watch_bits_q[ant] <= cap_rsp_i.sample[ant].re[0];
      end
      watch_lost_q <= cap_rsp_i.lost;
    end
  end

  assign watch_out = sample_count_q == watch_q;
  assign data_ok   = !watch_out || (watch_valid_q && out_o.data.re[0] == watch_bits_q[model_antenna_q]);
  assign lost_ok   = !watch_out || !watch_lost_q || out_o.desc.lost;
`else
  cap_rsp_t response_queue[$];
  logic     response_lost;
  logic     window_lost_q;

  // Responses still outstanding at a reset never reach the reader, so the
  // queue is emptied while reset is asserted
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      response_queue.delete();
    end else begin
      if (cap_rsp_valid_i) begin
        response_queue.push_back(cap_rsp_i);
      end
      if (data_out && sample_end && response_queue.size() != 0) begin
        void'(response_queue.pop_front());
      end
    end
  end

  always_comb begin
    response_lost = 1'b0;
    data_ok       = 1'b0;
    if (response_queue.size() != 0) begin
      response_lost = response_queue[0].lost;
      data_ok       = out_o.data == response_queue[0].sample[model_antenna_q];
    end
    lost_ok = out_o.desc.lost == (window_lost_q || response_lost);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_lost_q <= 1'b0;
    end else if (data_out && sample_end) begin
      window_lost_q <= !window_end && (window_lost_q || response_lost);
    end
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_count_q <= '0;
      sample_count_q   <= '0;
      lost_end_q       <= 1'b0;
    end else begin
      lost_end_q <= data_out && window_end && out_o.desc.lost;
      if (cap_rsp_valid_i) begin
        response_count_q <= response_count_q + 1'b1;
      end
      if (data_out && sample_end) begin
        sample_count_q <= sample_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------
  // Formal assumes what the capture buffer and the conditioning guarantee,
  // simulation checks it on them.
  logic response_owed;

  assign response_owed = !cap_rsp_valid_i || outstanding_q != '0;

`ifdef FORMAL
  always @* begin
    if (rst_ni) begin
      assume (response_owed);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Design state against the models
  // ---------------------------------------------------------------------------
  localparam logic [1:0] ReqIdle = 2'd0;
  localparam logic [1:0] ReqRead = 2'd2;
  localparam logic [1:0] OutIdle = 2'd0;
  localparam logic [1:0] OutData = 2'd1;
  localparam logic [1:0] OutHold = 2'd2;
  localparam logic [1:0] OutFlush = 2'd3;
  localparam int ProgressWidth = NsymWidth + BinWidth + 1;

  logic                     active;
  logic                     last_pending;
  logic                     request_state_ok;
  logic                     output_state_ok;
  logic [ProgressWidth-1:0] requested;
  logic [ProgressWidth-1:0] delivered;
  logic                     count_ok;

  assign active       = requesting_q || model_q != MODEL_IDLE;
  assign last_pending = req_valid_q && request_position_q == LastPosition;
  assign requested    = {request_window_q, request_position_q};
  assign delivered    = {1'b0, model_window_q, model_position_q};

  // A raised request not yet taken puts the design one position ahead
  always_comb begin
    request_state_ok = requesting_q == (req_state_q != ReqIdle || req_valid_q) &&
                       (req_state_q == ReqIdle || window_end_q == window_start_q + WindowLength) &&
                       (!requesting_q || request_window_q <= {1'b0, nsym_q}) &&
                       (req_state_q == ReqRead || req_position_q == '0);
    if (!req_valid_q) begin
      request_state_ok &= req_state_q == ReqIdle ||
          ({1'b0, req_window_q} == request_window_q && req_position_q == request_position_q &&
           window_start_q == request_start_q && (req_state_q != ReqRead || window_written));
    end else begin
      request_state_ok &= req_index_q == request_expected && requesting_q && window_written;
      if (!last_pending) begin
        request_state_ok &= req_state_q == ReqRead && {1'b0, req_window_q} == request_window_q &&
            req_position_q == request_position_q + 1'b1 && window_start_q == request_start_q &&
            window_written;
      end else if (request_window_q == {1'b0, nsym_q}) begin
        request_state_ok &= req_state_q == ReqIdle;
      end else begin
        request_state_ok &= req_state_q != ReqIdle && {1'b0, req_window_q} == request_window_q + 1'b1 &&
            req_position_q == '0 && window_start_q == request_start_q + WindowStep &&
            (req_state_q != ReqRead || next_written);
      end
    end
  end

  always_comb begin
    unique case (model_q)
      MODEL_IDLE:  output_state_ok = out_state_q == OutIdle;
      MODEL_DATA:  output_state_ok = out_state_q == OutData && out_window_q == model_window_q &&
                                     model_window_q <= nsym_q &&
                                     requesting_q == (request_window_q <= {1'b0, nsym_q}) &&
                                     (requesting_q || (request_position_q == '0 &&
                                      request_window_q == {1'b0, nsym_q} + 1'b1));
      MODEL_AFTER: output_state_ok = out_state_q == OutHold || out_state_q == OutFlush;
      default:     output_state_ok = out_state_q == OutFlush;
    endcase
    output_state_ok &= out_position_q == model_position_q && out_antenna_q == model_antenna_q;
    if (model_q != MODEL_DATA) begin
      output_state_ok &= !requesting_q && outstanding_q == '0 && fifo_count_q == '0 &&
                         !req_valid_q;
    end
    if (model_q == MODEL_IDLE || model_q == MODEL_AFTER) begin
      output_state_ok &= model_position_q == '0 && model_antenna_q == '0;
    end
  end

  assign count_ok = reserved_q <= FifoCountWidth'(FifoDepth) &&
                    CountWidth'(reserved_q) == outstanding_q + CountWidth'(fifo_count_q) +
                                               CountWidth'(req_valid_q) &&
                    CountWidth'(fifo_count_q) == response_count_q - sample_count_q &&
                    fifo_write_q == fifo_read_q + FifoIndexWidth'(fifo_count_q) &&
                    (model_q != MODEL_DATA ||
                     requested - delivered == ProgressWidth'(outstanding_q) + ProgressWidth'(fifo_count_q));

`ifdef FORMAL
  // The followed response sits in the FIFO from its arrival until its sample
  // has left.
  logic [CountWidth-1:0]     watch_ahead;
  logic                      watch_stored;
  logic [FifoIndexWidth-1:0] watch_slot;
  logic [EntryWidth-1:0]     watch_entry;
  pcn_iq_vec_t               watch_sample;
  logic                      watch_ok;

  assign watch_ahead  = watch_q - sample_count_q;
  assign watch_stored = watch_ahead < CountWidth'(fifo_count_q);
  assign watch_slot   = fifo_read_q + FifoIndexWidth'(watch_ahead);
  assign watch_entry  = fifo_q[watch_slot];
  assign watch_sample = watch_entry[EntryWidth-1:1];

  always_comb begin
    watch_ok = watch_valid_q == watch_stored;
    if (watch_stored) begin
      watch_ok &= watch_entry[0] == watch_lost_q;
      for (int ant = 0; ant < NumAnt; ant++) begin
        watch_ok &= watch_sample[ant].re[0] == watch_bits_q[ant];
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Hold after the last window
  // ---------------------------------------------------------------------------
  // The hold ends one block after the last window, and for a one-symbol burst
  // no later than its sample T0 + 3,557. It lasts while the next burst is due
  // by then and no burst is offered.
  localparam logic [TimeWidth-1:0] ReachAfterTiming = TimeWidth'(FftSize - 1 + 3557);

  logic [TimeWidth-1:0] reach_q;
  logic [TimeWidth-1:0] block_by_q;
  logic [TimeWidth-1:0] hold_limit;
  logic                 hold_checked_q;
  logic                 hold_stays_q;
  logic                 hold_ok;
  logic                 hold_state_ok;

  assign hold_limit = (nsym_q == NsymWidth'(1) && $signed(reach_q - block_by_q) < 0) ?
      reach_q : block_by_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_q        <= '0;
      block_by_q     <= '0;
      hold_checked_q <= 1'b0;
      hold_stays_q   <= 1'b0;
    end else begin
      if (burst_take) begin
        reach_q <= burst_i.timing_index + ReachAfterTiming;
      end
      if (data_out && window_end && model_window_q == nsym_q) begin
        block_by_q <= written_count_i + WindowLength;
      end
      hold_checked_q <= out_state_q == OutHold && !burst_take;
      hold_stays_q   <= next_due_valid_i && $signed(hold_limit - next_due_i) >= 0 &&
                        $signed(written_count_i - hold_limit) < 0;
    end
  end

  assign hold_ok = !hold_checked_q || out_state_q == (hold_stays_q ? OutHold : OutFlush);
  assign hold_state_ok = !active || (own_reach_q == reach_q &&
      (model_q != MODEL_AFTER || out_state_q != OutHold || hold_by_q == hold_limit));

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  logic out_fields_ok;
  logic flush_fields_ok;

  assign out_fields_ok = out_o.ant == model_antenna_q &&
      out_o.offset == bit_reverse(model_position_q) &&
      out_o.first == (model_position_q == '0 && model_antenna_q == '0) &&
      out_o.final_sample == (model_position_q == LastPosition && model_antenna_q == LastAntenna);
  assign flush_fields_ok = out_fields_ok && out_o.desc.kind == SYM_FLUSH &&
      (model_q == MODEL_FLUSH || out_o.first);

  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FORMAL
      rdr_response_owed : assert (response_owed);
`endif
      rdr_request_in_burst : assert (!request_take || requesting_q);
      rdr_request_written : assert (!request_take || window_written);
      rdr_request_index : assert (!request_take || cap_req_o.index == request_expected);
      rdr_burst_between : assert (!burst_take || model_q == MODEL_IDLE || model_q == MODEL_AFTER);
      rdr_no_stray_output : assert (!out_take || model_q != MODEL_IDLE);
      rdr_data_fields : assert (!data_out || (out_fields_ok && out_o.desc.kind == kind_expected &&
          out_o.desc.index == model_window_q && out_o.desc.last == (model_window_q == nsym_q)));
      rdr_flush_fields : assert (!flush_out || flush_fields_ok);
      rdr_data_sample : assert (!data_out || data_ok);
      rdr_data_lost : assert (!data_out || lost_ok);
      rdr_lost_event : assert (lost_event_o == lost_end_q);
      rdr_outstanding : assert (outstanding_q <= CountWidth'(FifoDepth));
      rdr_hold : assert (hold_ok);

      // induction strengthening
      rdr_context : assert (!active || ctx_nsym == nsym_q);
      rdr_request_state : assert (request_state_ok);
      rdr_output_state : assert (output_state_ok);
      rdr_counts : assert (count_ok);
      rdr_hold_state : assert (hold_state_ok);
`ifdef FORMAL
      rdr_watch : assert (watch_ok);
`endif
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (data_out && out_o.first && model_window_q == NsymWidth'(1));
      cover (flush_out && out_o.first);
      cover (burst_take && model_q == MODEL_AFTER);
      cover (hold_checked_q && hold_stays_q);
      cover (hold_checked_q && !hold_stays_q && next_due_valid_i);
      cover (data_out && watch_out && watch_lost_q);
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_rdr_request_written : assert property (request_take |-> requesting_q && window_written)
  else $error("request for sample %0d before its window was written", cap_req_o.index);

  a_rdr_request_index : assert property (request_take |-> cap_req_o.index == request_expected)
  else $error("request for sample %0d, expected %0d", cap_req_o.index, request_expected);

  a_rdr_burst_between : assert property (burst_take |-> model_q inside {MODEL_IDLE, MODEL_AFTER})
  else $error("burst taken with a window or flush block unfinished");

  a_rdr_output_order : assert property (data_out |-> out_fields_ok &&
      out_o.desc.kind == kind_expected && out_o.desc.index == model_window_q &&
      out_o.desc.last == (model_window_q == nsym_q))
  else $error("window %0d: transfer out of order at position %0d antenna %0d", model_window_q,
              model_position_q, model_antenna_q);

  a_rdr_flush_order : assert property (out_take && model_q != MODEL_DATA |->
      model_q != MODEL_IDLE && flush_fields_ok)
  else $error("flush block transfer out of order");

  a_rdr_output_sample : assert property (data_out |-> data_ok && lost_ok)
  else $error("window %0d position %0d: sample or lost flag not from its response",
              model_window_q, model_position_q);

  a_rdr_lost_event : assert property (lost_event_o == $past(data_out && window_end && out_o.desc.lost))
  else $error("overrun event does not match the lost windows");

  a_rdr_hold : assert property (out_state_q == OutHold && !burst_take |=>
      out_state_q == ($past(next_due_valid_i && $signed(hold_limit - next_due_i) >= 0 &&
                            $signed(written_count_i - hold_limit) < 0) ? OutHold : OutFlush))
  else $error("hold after the last window does not follow its limit");
`endif

endmodule
