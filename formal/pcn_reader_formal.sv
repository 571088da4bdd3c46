// =============================================================================
// pcn_reader_formal.sv : symbol reader proof top
// =============================================================================

module pcn_reader_formal
  import pcn_pkg::*;
(
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 burst_valid_i,
  input pcn_burst_t           burst_i,
  input logic                 next_due_valid_i,
  input logic [TimeWidth-1:0] next_due_i,
  input logic [TimeWidth-1:0] written_count_i,
  input logic                 cap_req_ready_i,
  input logic                 cap_rsp_valid_i,
  input pcn_cond_rsp_t        cap_rsp_i,
  input logic                 out_ready_i
);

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

  logic          burst_ready;
  logic          cap_req_valid;
  pcn_cap_req_t  cap_req;
  pcn_cond_t     cond;
  logic          out_valid;
  pcn_tsample_t  out;
  logic          busy;
  logic          flushing;
  logic          lost_event;

  pcn_reader u_reader (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .burst_valid_i   (burst_valid_i),
    .burst_i         (burst_i),
    .burst_ready_o   (burst_ready),
    .next_due_valid_i(next_due_valid_i),
    .next_due_i      (next_due_i),
    .written_count_i (written_count_i),
    .cap_req_valid_o (cap_req_valid),
    .cap_req_o       (cap_req),
    .cap_req_ready_i (cap_req_ready_i),
    .cap_rsp_valid_i (cap_rsp_valid_i),
    .cap_rsp_i       (cap_rsp_i),
    .cond_o          (cond),
    .out_valid_o     (out_valid),
    .out_o           (out),
    .out_ready_i     (out_ready_i),
    .busy_o          (busy),
    .flushing_o      (flushing),
    .lost_event_o    (lost_event)
  );

endmodule
