// =============================================================================
// pcn_job_queue.sv : eight-entry job FIFO with tag counter
// =============================================================================

module pcn_job_queue
  import pcn_pkg::*;
#(
  parameter type job_t = pcn_job_t,
  parameter int  Depth = 8,
  localparam int CountWidth = $clog2(Depth + 1),
  localparam int IndexWidth = $clog2(Depth)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  push_i,
  input  job_t                  job_i,
  input  logic                  pop_i,
  output logic                  valid_o,
  output job_t                  head_o,
  output logic [CountWidth-1:0] count_o,
  output logic [TagWidth-1:0]   next_tag_o,
  output logic                  full_event_o,
  output logic                  bad_event_o
);

  job_t                  entries_q [Depth];
  logic [IndexWidth-1:0] read_ptr_q;
  logic [IndexWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [TagWidth-1:0]   tag_q;
  logic                  job_bad;
  logic                  accept;
  logic                  take;

  // ---------------------------------------------------------------------------
  // Push checks
  // ---------------------------------------------------------------------------
  // A retiring job does not make room for a push in the same cycle.
  assign job_bad = (job_i.window_len == '0) || (job_i.nsym == '0);
  assign accept  = push_i && !job_bad && (count_q != CountWidth'(Depth));
  assign take    = pop_i && (count_q != '0);

  assign full_event_o = push_i && !job_bad && (count_q == CountWidth'(Depth));
  assign bad_event_o  = push_i && job_bad;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (accept) begin
      entries_q[write_ptr_q]     <= job_i;
      entries_q[write_ptr_q].tag <= tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      tag_q       <= '0;
    end else begin
      if (accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        tag_q       <= tag_q + 1'b1;
      end
      if (take) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(accept) - CountWidth'(take);
    end
  end

  assign valid_o    = (count_q != '0);
  assign head_o     = entries_q[read_ptr_q];
  assign count_o    = count_q;
  assign next_tag_o = tag_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountWidth'(Depth));

  a_no_pop_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> valid_o);

  a_pointer_distance : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == CountWidth'(Depth)) || (IndexWidth'(write_ptr_q - read_ptr_q) == IndexWidth'(count_q)));
`endif

endmodule
