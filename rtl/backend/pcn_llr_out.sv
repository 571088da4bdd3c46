// =============================================================================
// pcn_llr_out.sv : LLR skid buffer and AXI4-Stream port
// =============================================================================

module pcn_llr_out
  import pcn_pkg::*;
#(
    parameter type req_t = pcn_llr_beat_t,
    parameter type rsp_t = pcn_job_done_t,
    localparam int DataWidth = 64,
    localparam int LaneWidth = 8,
    localparam int KeepWidth = DataWidth / LaneWidth
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  sleep_i,
    input  logic                  in_valid_i,
    input  req_t                  in_i,
    output logic                  in_ready_o,
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic [ DataWidth-1:0] m_axis_tdata_o,
    output logic [ KeepWidth-1:0] m_axis_tkeep_o,
    output logic                  m_axis_tlast_o,
    output logic [TuserWidth-1:0] m_axis_tuser_o,
    output logic                  job_done_valid_o,
    output rsp_t                  job_done_o,
    output logic                  empty_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BeatWidth = $bits(req_t);
  localparam int RamDepth = NumData;
  localparam int RamAddrWidth = $clog2(RamDepth);
  localparam int RamCountWidth = $clog2(RamDepth + 1);
  localparam int InDepth = 2;
  localparam int OutDepth = 4;
  localparam int OutPtrWidth = $clog2(OutDepth);
  localparam int StartWidth = TuserWidth - TagWidth - 3;
  localparam int OutCountWidth = OutPtrWidth + 1;
  localparam int InCountWidth = $clog2(InDepth + 1);

  // ---------------------------------------------------------------------------
  // Input queue
  // ---------------------------------------------------------------------------
  req_t                    in_mem     [InDepth];
  logic                    in_wr_q;
  logic                    in_rd_q;
  logic [InCountWidth-1:0] in_count_q;
  logic                    in_push;
  logic                    in_pop;
  req_t                    in_head;

  assign in_ready_o = in_count_q < InCountWidth'(InDepth);
  assign in_push    = in_valid_i && in_ready_o;
  assign in_head    = in_mem[in_rd_q];

  always_ff @(posedge clk_i) begin
    if (in_push) begin
      in_mem[in_wr_q] <= in_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wr_q    <= 1'b0;
      in_rd_q    <= 1'b0;
      in_count_q <= '0;
    end else begin
      in_wr_q    <= in_wr_q ^ in_push;
      in_rd_q    <= in_rd_q ^ in_pop;
      in_count_q <= in_count_q + InCountWidth'(in_push) - InCountWidth'(in_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Access schedule
  // ---------------------------------------------------------------------------
  // One RAM access per cycle. Writes go first so that the input queue fills
  // only when the RAM is full. A beat that meets an empty RAM and nothing in
  // flight skips the RAM.
  logic [RamCountWidth-1:0] ram_count_q;
  logic [ RamAddrWidth-1:0] ram_wr_q;
  logic [ RamAddrWidth-1:0] ram_rd_q;
  logic                     read_pending_q;
  logic [OutCountWidth-1:0] out_count_q;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;
  logic                     in_avail;
  logic                     ram_empty;
  logic                     ram_full;

  assign in_avail = in_count_q != '0;
  assign ram_empty = ram_count_q == '0;
  assign ram_full = ram_count_q == RamCountWidth'(RamDepth);

  assign bypass = in_avail && ram_empty && !read_pending_q &&
      (out_count_q < OutCountWidth'(OutDepth));
  assign ram_write = in_avail && !bypass && !ram_full && !sleep_i;
  assign ram_read  = !ram_write && !ram_empty && !sleep_i &&
      (out_count_q + OutCountWidth'(read_pending_q) < OutCountWidth'(OutDepth));
  assign in_pop = bypass || ram_write;

  function automatic logic [RamAddrWidth-1:0] wrap_next(logic [RamAddrWidth-1:0] addr);
    return (addr == RamAddrWidth'(RamDepth - 1)) ? '0 : addr + RamAddrWidth'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_count_q    <= '0;
      ram_wr_q       <= '0;
      ram_rd_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      ram_count_q    <= ram_count_q + RamCountWidth'(ram_write) - RamCountWidth'(ram_read);
      read_pending_q <= ram_read;
      if (ram_write) begin
        ram_wr_q <= wrap_next(ram_wr_q);
      end
      if (ram_read) begin
        ram_rd_q <= wrap_next(ram_rd_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Skid buffer RAM
  // ---------------------------------------------------------------------------
  logic [BeatWidth-1:0] ram_rdata;

  pcn_ram_sp #(
      .Depth(RamDepth),
      .Width(BeatWidth)
  ) u_ram (
      .clk_i   (clk_i),
      .sleep_i (sleep_i),
      .enable_i(ram_write || ram_read),
      .write_i (ram_write),
      .addr_i  (ram_write ? ram_wr_q : ram_rd_q),
      .wdata_i (in_head),
      .rdata_o (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  req_t                   out_mem  [OutDepth];
  logic [OutPtrWidth-1:0] out_wr_q;
  logic [OutPtrWidth-1:0] out_rd_q;
  logic                   out_push;
  logic                   out_pop;
  req_t                   out_in;
  req_t                   out_head;

  assign out_push = bypass || read_pending_q;
  assign out_in   = read_pending_q ? req_t'(ram_rdata) : in_head;
  assign out_head = out_mem[out_rd_q];
  assign out_pop  = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_mem[out_wr_q] <= out_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
    end else begin
      if (out_push) begin
        out_wr_q <= out_wr_q + OutPtrWidth'(1);
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + OutPtrWidth'(1);
      end
      out_count_q <= out_count_q + OutCountWidth'(out_push) - OutCountWidth'(out_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream port
  // ---------------------------------------------------------------------------
  assign m_axis_tvalid_o = out_count_q != '0;
  assign m_axis_tkeep_o = out_head.keep;
  assign m_axis_tlast_o = out_head.job_last;
  // START_SC fits ten bits, because S lies within -431..+434
  assign m_axis_tuser_o = {
    StartWidth'(out_head.start_sc),
    out_head.lost,
    out_head.sym_first,
    out_head.job_first,
    out_head.tag
  };

  for (genvar lane = 0; lane < KeepWidth; lane++) begin : g_lane
    assign m_axis_tdata_o[lane*LaneWidth+:LaneWidth] = LaneWidth'($signed(out_head.llr[lane]));
  end

  // ---------------------------------------------------------------------------
  // Job completion
  // ---------------------------------------------------------------------------
  // The completion is combinational with the last transfer, so no pulse can be
  // left standing when the sequencer gates this unit's clock right after it.
  logic job_lost_q;
  logic job_lost;

  assign job_lost = (out_head.job_first ? 1'b0 : job_lost_q) || out_head.lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_lost_q <= 1'b0;
    end else if (out_pop) begin
      job_lost_q <= job_lost;
    end
  end

  always_comb begin
    job_done_o      = '0;
    job_done_o.tag  = out_head.tag;
    job_done_o.lost = job_lost;
  end

  assign job_done_valid_o = out_pop && out_head.job_last;
  assign empty_o          = !in_avail && ram_empty && !read_pending_q && (out_count_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [DataWidth+KeepWidth+TuserWidth:0] axis_payload;

  assign axis_payload = {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o};

  axis_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      axis_payload
  ))
  else $error("stream payload changed while stalled");

  in_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_count_q <= InCountWidth'(InDepth) && !(in_pop && !in_avail))
  else $error("input queue over- or underflow");

  ram_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ram_write && ram_full) && !(ram_read && ram_empty) &&
      ram_count_q <= RamCountWidth'(RamDepth))
  else $error("skid RAM over- or underflow");

  out_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(out_push && !out_pop && out_count_q == OutCountWidth'(OutDepth)) &&
      !(out_pop && out_count_q == '0))
  else $error("output queue overflow");

  not_ready_only_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_ready_o |-> $past(
      ram_full || sleep_i
  ))
  else $error("input refused while the buffer has room");
`endif

endmodule
