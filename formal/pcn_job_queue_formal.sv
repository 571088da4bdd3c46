// =============================================================================
// pcn_job_queue_formal.sv : job queue proof top
// =============================================================================

module pcn_job_queue_formal
  import pcn_pkg::*;
  import pcn_formal_pkg::*;
#(
  parameter int Depth = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic pop_i,
`ifdef FULL_SIZE
  input pcn_job_t job_i
`else
  input pcn_small_job_t job_i
`endif
);

`ifdef FULL_SIZE
  typedef pcn_job_t job_t;
`else
  typedef pcn_small_job_t job_t;
`endif

  localparam int CountWidth = $clog2(Depth + 1);

  // Start in reset
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always @* begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  logic                  valid;
  job_t                  head;
  logic [CountWidth-1:0] count;
  logic [TagWidth-1:0]   next_tag;
  logic                  full_event;
  logic                  bad_event;

  pcn_job_queue #(
    .job_t(job_t),
    .Depth(Depth)
  ) u_job_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .job_i       (job_i),
    .pop_i       (pop_i),
    .valid_o     (valid),
    .head_o      (head),
    .count_o     (count),
    .next_tag_o  (next_tag),
    .full_event_o(full_event),
    .bad_event_o (bad_event)
  );

  // Bound here so that the reduced job type is in scope
  bind pcn_job_queue pcn_job_queue_check #(
    .job_t(job_t),
    .Depth(Depth)
  ) u_job_queue_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .job_i       (job_i),
    .pop_i       (pop_i),
    .valid_o     (valid_o),
    .head_o      (head_o),
    .count_o     (count_o),
    .next_tag_o  (next_tag_o),
    .full_event_o(full_event_o),
    .bad_event_o (bad_event_o),
    .entries_q   (entries_q),
    .read_ptr_q  (read_ptr_q),
    .write_ptr_q (write_ptr_q),
    .count_q     (count_q)
  );

endmodule
