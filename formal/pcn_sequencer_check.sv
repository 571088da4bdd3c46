// =============================================================================
// pcn_sequencer_check.sv : job retirement checker
// =============================================================================

module pcn_sequencer_check
  import pcn_pkg::*;
#(
  localparam int InFlightWidth = SerialWidth + 1,
  // Environment bounds in cycles, and the latest detection after a window,
  // in samples. Simulation takes the full-size latencies.
`ifdef FORMAL
  localparam int PendingLimit = 8,
  localparam int ReadyLimit = 8,
  localparam int AnswerLimit = 16,
  localparam int DetectLate = 4,
`else
  localparam int PendingLimit = 4096,
  localparam int ReadyLimit = 4096,
  localparam int AnswerLimit = 4096,
  localparam int DetectLate = 64,
`endif
  // Cycles a search request waits for the scaled estimate and the DC of the
  // burst's gain periods. The DC history proves this bound on its own side.
  localparam int LogLimit = GainLogDepth + 3,
  // Cycles to retirement from a hand-over, a listen with no peak saved, a
  // search with none saved, and from the deadline of a job
  localparam int HandoverSpan = ReadyLimit + 1,
  localparam int ListenSpan = PendingLimit + 1,
  localparam int SearchTail = 1 + ((HandoverSpan > ListenSpan) ? HandoverSpan : ListenSpan),
  localparam int SearchSpan = LogLimit + ReadyLimit + AnswerLimit + 2 + SearchTail,
  localparam int SavedSpan = ListenSpan + SearchSpan,
  localparam int RetireLimit = LogLimit + ReadyLimit + AnswerLimit + 3 +
                               ((HandoverSpan > SavedSpan) ? HandoverSpan : SavedSpan),
  localparam int WaitWidth = $clog2(RetireLimit + 2)
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     arm_i,
  input logic                     job_push_i,
  input pcn_job_t                 job_i,
  input logic [TimeWidth-1:0]     sample_count_i,
  input logic                     detect_valid_i,
  input pcn_detect_t              detect_i,
  input logic                     detect_pending_i,
  input logic                     search_req_valid_o,
  input logic                     search_req_ready_i,
  input logic                     search_abort_o,
  input logic                     search_rsp_valid_i,
  input logic                     burst_valid_o,
  input logic                     burst_ready_i,
  input logic                     job_done_valid_i,
  input pcn_events_t              events_o,
  input logic [2:0]               state_q,
  input pcn_job_t                 job_q,
  input pcn_cfg_t                 shadow_q,
  input logic                     queue_pop,
  input logic [3:0]               queue_count,
  input logic                     timeout_event,
  input logic                     preroll_bad_event,
  input logic                     handover_done,
  input logic                     queue_full_event,
  input logic                     queue_bad_event,
  input logic [InFlightWidth-1:0] in_flight_q,
  input logic                     request_pending_q,
  input logic                     saved_valid_q,
  input pcn_job_t                 queue_head
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateWait = 3'd1;
  localparam logic [2:0] StatePreroll = 3'd2;
  localparam logic [2:0] StateListen = 3'd3;
  localparam logic [2:0] StateSearch = 3'd4;
  localparam logic [2:0] StateHandover = 3'd5;
  localparam int QueueDepth = 8;

  function automatic logic reached(logic [TimeWidth-1:0] now, logic [TimeWidth-1:0] mark);
    logic [TimeWidth-1:0] difference;
    difference = now - mark;
    return !difference[TimeWidth-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  // A job is active from its pop to its retirement by a timeout, a drop at
  // PREROLL or the hand-over of its burst, which JOB_DONE later closes.
  logic                     active_q;
  logic                     retire;
  logic [2:0]               retire_kinds;
  logic                     push_bad;
  logic                     push_accept;
  logic [3:0]               count_q;
  logic [InFlightWidth-1:0] handed_q;
  logic                     timeout_q;
  logic                     bad_q;
  logic                     full_q;
  logic                     done_q;

  assign retire_kinds = {timeout_event, preroll_bad_event, handover_done};
  assign retire       = |retire_kinds;
  assign push_bad     = (job_i.window_len == '0) || (job_i.nsym == '0);
  assign push_accept  = job_push_i && !push_bad && (count_q != 4'(QueueDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      count_q   <= '0;
      handed_q  <= '0;
      timeout_q <= 1'b0;
      bad_q     <= 1'b0;
      full_q    <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      if (queue_pop) begin
        active_q <= 1'b1;
      end else if (retire) begin
        active_q <= 1'b0;
      end
      count_q   <= count_q + 4'(push_accept) - 4'(queue_pop);
      handed_q  <= handed_q + InFlightWidth'(handover_done) - InFlightWidth'(job_done_valid_i);
      timeout_q <= timeout_event;
      bad_q     <= preroll_bad_event || (job_push_i && push_bad);
      full_q    <= job_push_i && !push_bad && (count_q == 4'(QueueDepth));
      done_q    <= job_done_valid_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Deadline of the active job
  // ---------------------------------------------------------------------------
  // Past the later of its timeout mark and the last sample at which a
  // detection may still report a peak inside its window, a job retires within
  // RetireLimit cycles: at most one search running, one saved peak, and the
  // hand-over.
  logic [TimeWidth-1:0] window_end;
  logic [TimeWidth-1:0] timeout_mark;
  logic [TimeWidth-1:0] late_mark;
  logic                 overdue;
  logic [WaitWidth-1:0] overdue_q;

  assign window_end   = job_q.window_start + TimeWidth'(job_q.window_len);
  assign timeout_mark = window_end + TimeWidth'(shadow_q.holdoff);
  assign late_mark    = window_end + TimeWidth'(DetectLate);
  assign overdue      = active_q && reached(sample_count_i, late_mark) &&
                        reached(sample_count_i, timeout_mark);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overdue_q <= '0;
    end else if (!overdue || retire) begin
      overdue_q <= '0;
    end else if (overdue_q != '1) begin
      overdue_q <= overdue_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------
  // Formal assumes what the front end, the listen detector, the fine engine
  // and the receive path guarantee. Simulation checks that the back end
  // closes only handed-over bursts, and holds a job to the retirement bound
  // only while its neighbours keep their bounds.
  logic [TimeWidth-1:0] last_count_q;
  logic [WaitWidth-1:0] pending_q;
  logic [WaitWidth-1:0] request_wait_q;
  logic [WaitWidth-1:0] log_wait_q;
  logic [WaitWidth-1:0] answer_wait_q;
  logic [WaitWidth-1:0] ready_wait_q;
  logic                 searching_q;
  logic                 count_step;
  logic                 detect_fresh;
  logic                 bounds_kept;
  logic                 done_handed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_count_q   <= '0;
      pending_q      <= '0;
      request_wait_q <= '0;
      log_wait_q     <= '0;
      answer_wait_q  <= '0;
      ready_wait_q   <= '0;
      searching_q    <= 1'b0;
    end else begin
      last_count_q   <= sample_count_i;
      pending_q      <= detect_pending_i ? pending_q + 1'b1 : '0;
      request_wait_q <= (search_req_valid_o && !search_req_ready_i) ? request_wait_q + 1'b1 : '0;
      // The wait for the gain log is kept until SEARCH ends, so the budget
      // never grows when the request goes out
      if (state_q != StateSearch) begin
        log_wait_q <= '0;
      end else if (request_pending_q && !search_req_valid_o) begin
        log_wait_q <= log_wait_q + 1'b1;
      end
      ready_wait_q   <= (burst_valid_o && !burst_ready_i) ? ready_wait_q + 1'b1 : '0;
      if (search_req_valid_o && search_req_ready_i) begin
        searching_q <= 1'b1;
      end else if (search_rsp_valid_i || search_abort_o) begin
        searching_q <= 1'b0;
      end
      answer_wait_q <= (searching_q && !search_rsp_valid_i && !search_abort_o) ?
                       answer_wait_q + 1'b1 : '0;
    end
  end

  // The count moves by at most one sample per cycle, and a detection reports
  // a peak already passed, at most DetectLate samples back. The block stays
  // armed, and a job's window starts less than an eighth of the counter
  // range after its push, so no mark of a queued job wraps.
  localparam logic [TimeWidth-1:0] LeadLimit = TimeWidth'(1) << (TimeWidth - 3);
  localparam logic [TimeWidth-1:0] AgeLimit = TimeWidth'(1) << (TimeWidth - 2);

  logic job_lead;

  assign job_lead     = !job_push_i || (job_i.window_start - sample_count_i < LeadLimit);
  assign count_step   = sample_count_i - last_count_q <= TimeWidth'(1);
  assign detect_fresh = !detect_valid_i ||
      (reached(sample_count_i, detect_i.peak_index) &&
       reached(detect_i.peak_index + TimeWidth'(DetectLate), sample_count_i));
  assign bounds_kept  = pending_q < WaitWidth'(PendingLimit) &&
                        request_wait_q < WaitWidth'(ReadyLimit) &&
                        log_wait_q <= WaitWidth'(LogLimit) &&
                        answer_wait_q < WaitWidth'(AnswerLimit) &&
                        ready_wait_q < WaitWidth'(ReadyLimit) &&
                        (!search_rsp_valid_i || searching_q);
  assign done_handed  = !job_done_valid_i || handed_q != '0;

  logic excused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excused_q <= 1'b0;
    end else if (queue_pop) begin
      excused_q <= 1'b0;
    end else if (active_q && !(count_step && detect_fresh && bounds_kept)) begin
      excused_q <= 1'b1;
    end
  end

  // The bound is proved for one job at a time. The queue order and the
  // retirement of every popped job are proved without this rule, so a
  // queued job waits at most the bounds of the jobs ahead of it.
  logic one_job;

  assign one_job = !job_push_i || (!active_q && count_q == '0);

`ifdef FORMAL
  always @* begin
    if (rst_ni) begin
      assume (done_handed);
`ifdef RETIRE_BOUND
      assume (one_job);
      assume (count_step);
      assume (arm_i);
      assume (job_lead);
      assume (detect_fresh);
      assume (bounds_kept);
`endif
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Retirement budget
  // ---------------------------------------------------------------------------
  // Cycles left to retirement at most, from the state and the waits of the
  // neighbours so far. Past the deadline no peak falls into the window, so a
  // search can only follow a saved peak.
  localparam int BudgetWidth = WaitWidth + 2;

  logic [BudgetWidth-1:0] tail;
  logic [BudgetWidth-1:0] budget;
  logic                   budget_ok;
  logic                   waits_ok;

  always_comb begin
    tail = BudgetWidth'(1) + BudgetWidth'(HandoverSpan);
    if (saved_valid_q && SavedSpan > HandoverSpan) begin
      tail = BudgetWidth'(1 + SavedSpan);
    end else if (!saved_valid_q && ListenSpan > HandoverSpan) begin
      tail = BudgetWidth'(1 + ListenSpan);
    end

    unique case (state_q)
      StatePreroll: budget = BudgetWidth'(1 + ListenSpan);
      StateListen: begin
        budget = BudgetWidth'(PendingLimit + 1) - BudgetWidth'(pending_q);
        if (saved_valid_q) budget += BudgetWidth'(SearchSpan);
      end
      StateSearch: begin
        if (request_pending_q) begin
          budget = BudgetWidth'(LogLimit + ReadyLimit + AnswerLimit + 2) -
                   BudgetWidth'(log_wait_q) - BudgetWidth'(request_wait_q) + tail;
        end else begin
          budget = BudgetWidth'(AnswerLimit + 1) - BudgetWidth'(answer_wait_q) + tail;
        end
      end
      StateHandover: budget = BudgetWidth'(HandoverSpan) - BudgetWidth'(ready_wait_q);
      default: budget = '0;
    endcase
  end

  logic [TimeWidth-1:0] deadline;
  logic [TimeWidth-1:0] head_lead;
  logic [TimeWidth-1:0] job_lead_now;
  logic [TimeWidth-1:0] past_deadline;
  logic [TimeWidth-1:0] past_end;
  logic [TimeWidth-1:0] job_age;
  logic                 age_ok;

  // Every mark of the active or queued job lies within a small part of the
  // counter range, so none of the comparisons wraps.
  assign deadline      = (shadow_q.holdoff >= 8'(DetectLate)) ? timeout_mark : late_mark;
  assign head_lead     = queue_head.window_start - sample_count_i + TimeWidth'(1);
  assign job_lead_now  = job_q.window_start - sample_count_i + TimeWidth'(2);
  assign past_deadline = sample_count_i - deadline;
  assign past_end      = sample_count_i - window_end;
  assign job_age       = sample_count_i - job_q.window_start;
  assign age_ok = (count_q == '0 || (count_q == 4'(1) && !active_q && head_lead <= LeadLimit)) &&
                  (!active_q ||
                   ((job_age < AgeLimit || job_lead_now <= LeadLimit + TimeWidth'(1)) &&
                    (state_q == StateWait ? (past_end[TimeWidth-1] || past_end <= TimeWidth'(2)) :
                     (past_deadline[TimeWidth-1] || past_deadline <= TimeWidth'(overdue_q)))));

  assign budget_ok = !overdue || (BudgetWidth'(overdue_q) + budget <= BudgetWidth'(RetireLimit));
  assign waits_ok  = (state_q == StateSearch || (!searching_q && request_wait_q == '0 &&
                                                 answer_wait_q == '0)) &&
                     (!request_pending_q || search_req_valid_o || request_wait_q == '0) &&
                     (state_q != StateSearch || (request_pending_q ?
                         (!searching_q && answer_wait_q == '0) :
                         (searching_q && request_wait_q == '0))) &&
                     (state_q == StateHandover || ready_wait_q == '0) &&
                     (overdue_q == '0 || overdue);

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FORMAL
      seq_done_handed : assert (done_handed);
`endif
      seq_one_retirement : assert ((retire_kinds & (retire_kinds - 1'b1)) == '0);
      seq_retire_active : assert (!retire || active_q);
      seq_pop_idle : assert (!queue_pop || !active_q);
      seq_idle_inactive : assert ((state_q == StateIdle) == !active_q);
      seq_push_once : assert (queue_count == count_q);
      seq_full_event : assert (queue_full_event == (job_push_i && !push_bad &&
          count_q == 4'(QueueDepth)));
      seq_bad_event : assert (queue_bad_event == (job_push_i && push_bad));
      seq_events : assert (events_o.job_timeout == timeout_q && events_o.bad_job == bad_q &&
          events_o.queue_full == full_q && events_o.job_done == done_q);
      seq_in_flight : assert (in_flight_q == handed_q);
`ifdef RETIRE_BOUND
      seq_retire_bound : assert (excused_q || overdue_q <= WaitWidth'(RetireLimit));
`endif

      // induction strengthening
      seq_count_range : assert (count_q <= 4'(QueueDepth));
`ifdef RETIRE_BOUND
      seq_budget : assert (budget_ok);
      seq_waits : assert (waits_ok);
      seq_age : assert (age_ok);
`endif
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (handover_done);
      cover (timeout_event && state_q != StateWait);
      cover (preroll_bad_event);
      cover (retire && overdue_q > WaitWidth'(8));
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_seq_one_retirement : assert property ($onehot0(retire_kinds) && (!retire || active_q))
  else $error("job retired twice, or with no job active");

  a_seq_retire_idle : assert property (retire |=> state_q == StateIdle)
  else $error("retired job left the acquisition busy");

  a_seq_pop_idle : assert property (queue_pop |-> !active_q)
  else $error("job popped while another is active");

  a_seq_push_once : assert property (job_push_i |-> push_accept + queue_full_event +
      queue_bad_event == 1)
  else $error("push neither queued nor dropped once");

  a_seq_events : assert property (##1 events_o.job_timeout == $past(timeout_event) &&
      events_o.bad_job == $past(preroll_bad_event || (job_push_i && push_bad)))
  else $error("retirement event not raised");

  a_seq_done_handed : assert property (job_done_valid_i |-> handed_q != '0)
  else $error("JOB_DONE without a burst handed over");

  a_seq_retire_bound : assert property (!excused_q |-> overdue_q <= WaitWidth'(RetireLimit))
  else $error("job %0d not retired %0d cycles after its deadline", job_q.tag, RetireLimit);
`endif

endmodule
