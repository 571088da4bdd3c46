// =============================================================================
// pcn_llr_out_check.sv : LLR stream order, count and stall checker
// =============================================================================

module pcn_llr_out_check
  import pcn_pkg::*;
#(
  parameter type req_t = pcn_llr_beat_t,
  parameter type rsp_t = pcn_job_done_t,
  localparam int DataWidth = 64,
  localparam int KeepWidth = DataWidth / 8,
  localparam int RamCountWidth = $clog2(NumData + 1),
  localparam int OutCountWidth = 3,
  localparam int SeqWidth = 10
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     in_valid_i,
  input req_t                     in_i,
  input logic                     in_ready_o,
  input logic                     m_axis_tvalid_o,
  input logic                     m_axis_tready_i,
  input logic [    DataWidth-1:0] m_axis_tdata_o,
  input logic [    KeepWidth-1:0] m_axis_tkeep_o,
  input logic                     m_axis_tlast_o,
  input logic [   TuserWidth-1:0] m_axis_tuser_o,
  input logic                     job_done_valid_o,
  input rsp_t                     job_done_o,
  input logic                     empty_o,
  input logic [              1:0] in_count_q,
  input logic [RamCountWidth-1:0] ram_count_q,
  input logic                     read_pending_q,
  input logic [OutCountWidth-1:0] out_count_q,
  input logic [              1:0] out_wr_q,
  input logic [              1:0] out_rd_q
);

  localparam int StreamWidth = DataWidth + KeepWidth + 1 + TuserWidth;

  // ---------------------------------------------------------------------------
  // Stream image of a beat
  // ---------------------------------------------------------------------------
  function automatic logic [StreamWidth-1:0] image(req_t beat);
    logic [DataWidth-1:0] data;
    for (int lane = 0; lane < KeepWidth; lane++) begin
      data[8*lane+:8] = {{(8 - LlrWidth) {beat.llr[lane][LlrWidth-1]}}, beat.llr[lane]};
    end
    return {data, beat.keep, beat.job_last,
            (TuserWidth - 6)'(beat.start_sc), beat.lost, beat.sym_first, beat.job_first, beat.tag};
  endfunction

  logic [StreamWidth-1:0] stream;
  logic                   in_fire;
  logic                   out_fire;

  assign stream   = {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o};
  assign in_fire  = in_valid_i && in_ready_o;
  assign out_fire = m_axis_tvalid_o && m_axis_tready_i;

  // ---------------------------------------------------------------------------
  // Transfer counts
  // ---------------------------------------------------------------------------
  // Both count modulo 2^10, which is above the 832 beats the unit can hold.
  logic [SeqWidth-1:0] in_seq_q;
  logic [SeqWidth-1:0] out_seq_q;
  logic [SeqWidth-1:0] held;
  logic [SeqWidth-1:0] in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      in_seq_q  <= in_seq_q + SeqWidth'(in_fire);
      out_seq_q <= out_seq_q + SeqWidth'(out_fire);
    end
  end

  assign held = SeqWidth'(in_count_q) + SeqWidth'(ram_count_q) + SeqWidth'(read_pending_q) +
      SeqWidth'(out_count_q);
  assign in_flight = in_seq_q - out_seq_q;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                   stalled_q;
  logic [StreamWidth-1:0] stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      stream_q  <= '0;
    end else begin
      stalled_q <= m_axis_tvalid_o && !m_axis_tready_i;
      stream_q  <= stream;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected head
  // ---------------------------------------------------------------------------
  // Formal runs code every input beat with its transfer number, so that the
  // head can be predicted without a model of the skid RAM. Simulation keeps
  // a queue of the accepted beats.
  logic [StreamWidth-1:0] expected;

`ifdef FORMAL
  function automatic req_t pattern(logic [SeqWidth-1:0] seq);
    return req_t'({seq, seq, seq, seq, seq, seq, seq, seq[3:0]} ^ 74'h1B7_5A3C_96E1_0F87_D24B);
  endfunction

  always @* begin
    if (rst_ni && in_valid_i) begin
      assume (in_i == pattern(in_seq_q));
    end
  end

  assign expected = image(pattern(out_seq_q));
`else
  logic [StreamWidth-1:0] accepted [$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted.delete();
    end else begin
      if (out_fire && accepted.size() != 0) begin
        void'(accepted.pop_front());
      end
      if (in_fire) begin
        accepted.push_back(image(in_i));
      end
    end
  end

  always_comb begin
    expected = '0;
    if (accepted.size() != 0) begin
      expected = accepted[0];
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Immediate assertions
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
      llr_stall_stable : assert (!stalled_q || (m_axis_tvalid_o && stream == stream_q));
      llr_count : assert (in_flight == held);
      llr_empty : assert (empty_o == (in_flight == '0));
      llr_valid : assert (!m_axis_tvalid_o || in_flight != '0);
      llr_done : assert (job_done_valid_o == (out_fire && m_axis_tlast_o));
      llr_done_tag : assert (!job_done_valid_o || job_done_o.tag == m_axis_tuser_o[TagWidth-1:0]);

      // induction strengthening
      llr_in_range : assert (in_count_q <= 2'd2);
      llr_ram_range : assert (ram_count_q <= RamCountWidth'(NumData));
      llr_out_range : assert (out_count_q <= OutCountWidth'(4));
      llr_out_space : assert (4'(out_count_q) + 4'(read_pending_q) <= 4'd4);
      llr_out_pointers : assert (2'(out_wr_q - out_rd_q) == out_count_q[1:0]);
`ifdef LLR_ORDER
      llr_order : assert (!m_axis_tvalid_o || stream == expected);
`endif
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (ram_count_q == RamCountWidth'(3) && out_fire);
      cover (read_pending_q && in_fire && stalled_q);
    end
  end
`else

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_llr_stall_stable : assert property (m_axis_tvalid_o && !m_axis_tready_i |=>
      m_axis_tvalid_o && $stable(stream))
  else $error("stream beat changed or dropped while stalled");

  a_llr_order : assert property (m_axis_tvalid_o |-> accepted.size() != 0 && stream == expected)
  else $error("stream beat out of order, lost or duplicated");

  a_llr_count : assert property (in_flight == held)
  else $error("beats in flight %0d, unit holds %0d", in_flight, held);

  a_llr_empty : assert property (empty_o == (in_flight == '0))
  else $error("empty flag with beats in flight");

  a_llr_valid : assert property (m_axis_tvalid_o |-> in_flight != '0)
  else $error("stream valid with no beat in flight");

  a_llr_done : assert property (out_fire && m_axis_tlast_o |-> job_done_valid_o &&
      job_done_o.tag == m_axis_tuser_o[TagWidth-1:0])
  else $error("last beat without its job completion");

  a_llr_done_only : assert property (job_done_valid_o |-> out_fire && m_axis_tlast_o)
  else $error("job completion without a last beat");
`endif

endmodule
