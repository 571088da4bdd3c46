// =============================================================================
// pcn_job_queue_check.sv : job queue order, count and drop checker
// =============================================================================

module pcn_job_queue_check
  import pcn_pkg::*;
#(
  parameter type job_t = pcn_job_t,
  parameter int  Depth = 8,
  localparam int CountWidth = $clog2(Depth + 1),
  localparam int IndexWidth = $clog2(Depth)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  push_i,
  input job_t                  job_i,
  input logic                  pop_i,
  input logic                  valid_o,
  input job_t                  head_o,
  input logic [CountWidth-1:0] count_o,
  input logic [TagWidth-1:0]   next_tag_o,
  input logic                  full_event_o,
  input logic                  bad_event_o,
  input job_t                  entries_q   [Depth],
  input logic [IndexWidth-1:0] read_ptr_q,
  input logic [IndexWidth-1:0] write_ptr_q,
  input logic [CountWidth-1:0] count_q
);

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  // Entry 0 is the head. Entries at or above the count are never compared.
  job_t                  model_q [Depth];
  logic [CountWidth-1:0] model_count_q;
  logic [TagWidth-1:0]   model_tag_q;
  logic                  bad;
  logic                  full;
  logic                  accept;
  logic                  take;
  job_t                  stamped;

  assign bad    = (job_i.window_len == '0) || (job_i.nsym == '0);
  assign full   = model_count_q == CountWidth'(Depth);
  assign accept = push_i && !bad && !full;
  assign take   = pop_i && (model_count_q != '0);

  always_comb begin
    stamped     = job_i;
    stamped.tag = model_tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      model_tag_q   <= '0;
    end else begin
      model_count_q <= model_count_q + CountWidth'(accept) - CountWidth'(take);
      if (accept) begin
        model_tag_q <= model_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (take && i + 1 < Depth) begin
        model_q[i] <= model_q[i+1];
      end
      if (accept && (i == int'(model_count_q) - int'(take))) begin
        model_q[i] <= stamped;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  // These carry the proof and also run in simulation.
  logic [Depth-1:0] stored_match;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      stored_match[i] = (i >= int'(model_count_q)) ||
          (entries_q[IndexWidth'(read_ptr_q + IndexWidth'(i))] == model_q[i]);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      job_count : assert (count_o == model_count_q);
      job_valid : assert (valid_o == (model_count_q != '0));
      job_order : assert (!valid_o || head_o == model_q[0]);
      job_tag : assert (next_tag_o == model_tag_q);
      job_full_drop : assert (full_event_o == (push_i && !bad && full));
      job_bad_drop : assert (bad_event_o == (push_i && bad));

      // induction strengthening
      job_count_range : assert (count_q <= CountWidth'(Depth));
      job_pointer_distance : assert (IndexWidth'(write_ptr_q - read_ptr_q) == IndexWidth'(count_q));
      job_stored : assert (&stored_match);
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (full_event_o);
      cover (full && take && push_i);
      cover (bad_event_o && model_count_q == CountWidth'(Depth - 1));
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_job_count : assert property (count_o == model_count_q)
  else $error("job queue count %0d, expected %0d", count_o, model_count_q);

  a_job_valid : assert property (valid_o == (count_o != '0))
  else $error("job queue valid does not follow its count");

  a_job_order : assert property (valid_o |-> head_o == model_q[0])
  else $error("job queue head out of push order");

  a_job_tag : assert property (push_i && !bad && !full |=> next_tag_o == $past(next_tag_o) + 1'b1)
  else $error("accepted job did not advance the tag");

  a_job_tag_hold : assert property (!(push_i && !bad && !full) |=> $stable(next_tag_o))
  else $error("tag moved without an accepted job");

  a_job_full_drop : assert property (push_i && !bad && full && !pop_i |=>
      count_o == CountWidth'(Depth) && $stable(next_tag_o) && $stable(head_o))
  else $error("push into a full queue was not dropped");

  a_job_full_event : assert property (full_event_o == (push_i && !bad && full))
  else $error("queue-full event mismatch");

  a_job_bad_drop : assert property (push_i && bad |-> bad_event_o ##1 (count_o == $past(count_o) - CountWidth'($past(take))))
  else $error("bad job was not dropped");

  a_job_bad_event : assert property (bad_event_o |-> push_i && bad)
  else $error("bad-job event without a bad push");
`endif

endmodule
