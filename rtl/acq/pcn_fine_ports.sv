// =============================================================================
// pcn_fine_ports.sv : search port requests and response routing
// =============================================================================

module pcn_fine_ports #(
    parameter int StreamDepth = 16,
    localparam int NumPorts  = 4,
    localparam int NumAnt    = pcn_pkg::NumAnt,
    localparam int TimeWidth = pcn_pkg::TimeWidth,
    localparam int SlotWidth = $clog2(StreamDepth),
    localparam int FreeWidth = $clog2(StreamDepth + 1)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    abort_i,
    input  logic                                                    running_i,
    input  logic                        [TimeWidth-1:0]             written_count_i,
    // forward sequence
    input  logic                                                    fwd_seq_has_i,
    input  logic                        [TimeWidth-1:0]             fwd_seq_pair_i,
    input  logic                        [FreeWidth-1:0]             fwd_free_i,
    input  logic                        [SlotWidth-1:0]             fwd_alloc_slot_i,
    output logic                                                    fwd_take_o,
    output logic                                                    fwd_fill_o,
    output logic                        [SlotWidth-1:0]             fwd_fill_slot_o,
    output pcn_pkg::pcn_iq_vec_t        [          1:0]             fwd_fill_data_o,
    // backward sequence
    input  logic                                                    bwd_seq_has_i,
    input  logic                        [TimeWidth-1:0]             bwd_seq_pair_i,
    input  logic                        [FreeWidth-1:0]             bwd_free_i,
    input  logic                        [SlotWidth-1:0]             bwd_alloc_slot_i,
    output logic                                                    bwd_take_o,
    output logic                                                    bwd_fill_o,
    output logic                        [SlotWidth-1:0]             bwd_fill_slot_o,
    output pcn_pkg::pcn_iq_vec_t        [          1:0]             bwd_fill_data_o,
    // clip span
    input  logic                                                    clip_seq_has_i,
    input  logic                        [TimeWidth-1:0]             clip_seq_pair_i,
    output logic                                                    clip_take_o,
    output logic                                                    clip_rsp_valid_o,
    output logic                        [TimeWidth-1:0]             clip_rsp_index_o,
    output logic                        [          1:0][NumAnt-1:0] clip_rsp_flags_o,
    // capture buffer
    output logic                        [ NumPorts-1:0]             cap_req_valid_o,
    output pcn_pkg::pcn_cap_req_t       [ NumPorts-1:0]             cap_req_o,
    input  logic                        [ NumPorts-1:0]             cap_req_ready_i,
    input  logic                        [ NumPorts-1:0]             cap_rsp_valid_i,
    input  pcn_pkg::pcn_cond_pair_rsp_t [ NumPorts-1:0]             cap_rsp_i,
    output logic                                                    lost_o,
    output logic                                                    inflight_o
);

  import pcn_pkg::*;

  localparam int HelperFree = 3;
  localparam int TagDepth = 4;
  localparam int TagIndexWidth = $clog2(TagDepth);

  typedef enum logic [1:0] {
    DestF,
    DestB,
    DestClip,
    DestDrop
  } dest_e;

  typedef struct packed {
    dest_e                dest;
    logic [SlotWidth-1:0] slot;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Request ports
  // ---------------------------------------------------------------------------
  // Port 0 serves the forward sequence, port 1 the backward one. Ports 2 and 3
  // help them while their queues run low (window loads and P2) and read the
  // clip span otherwise. A request is committed to a port register before
  // its slot comes, so the payload stays stable until the transfer.
  logic [NumPorts-1:0]                port_valid_q;
  logic [NumPorts-1:0][TimeWidth-1:0] port_index_q;
  tag_t [NumPorts-1:0]                port_tag_q;

  function automatic logic written(logic [TimeWidth-1:0] pair, logic [TimeWidth-1:0] count);
    logic [TimeWidth-1:0] margin;
    margin = count - pair - TimeWidth'(2);
    return !margin[TimeWidth-1];
  endfunction

  logic fwd_can;
  logic bwd_can;
  logic clip_can;
  logic commit_f0;
  logic commit_f2;
  logic commit_b1;
  logic commit_b3;
  logic commit_c2;
  logic commit_c3;

  assign fwd_can = running_i && fwd_seq_has_i && (fwd_free_i != '0) && written(
      fwd_seq_pair_i, written_count_i
  );
  assign bwd_can = running_i && bwd_seq_has_i && (bwd_free_i != '0) && written(
      bwd_seq_pair_i, written_count_i
  );
  assign clip_can = running_i && clip_seq_has_i && written(clip_seq_pair_i, written_count_i);

  assign commit_f0 = !port_valid_q[0] && fwd_can;
  assign commit_f2 = !port_valid_q[2] && fwd_can && !commit_f0
      && (fwd_free_i >= FreeWidth'(HelperFree));
  assign commit_b1 = !port_valid_q[1] && bwd_can;
  assign commit_b3 = !port_valid_q[3] && bwd_can && !commit_b1
      && (bwd_free_i >= FreeWidth'(HelperFree));
  assign commit_c2 = !port_valid_q[2] && !commit_f2 && clip_can;
  assign commit_c3 = !port_valid_q[3] && !commit_b3 && clip_can && !commit_c2;

  assign fwd_take_o = commit_f0 || commit_f2;
  assign bwd_take_o = commit_b1 || commit_b3;
  assign clip_take_o = commit_c2 || commit_c3;

  logic [NumPorts-1:0] port_fire;
  assign port_fire = port_valid_q & cap_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
    end else if (abort_i) begin
      port_valid_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (port_fire[port]) begin
          port_valid_q[port] <= 1'b0;
        end
      end
      if (commit_f0) port_valid_q[0] <= 1'b1;
      if (commit_b1) port_valid_q[1] <= 1'b1;
      if (commit_f2 || commit_c2) port_valid_q[2] <= 1'b1;
      if (commit_b3 || commit_c3) port_valid_q[3] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_f0) begin
      port_index_q[0] <= fwd_seq_pair_i;
      port_tag_q[0]   <= '{dest: DestF, slot: fwd_alloc_slot_i};
    end
    if (commit_b1) begin
      port_index_q[1] <= bwd_seq_pair_i;
      port_tag_q[1]   <= '{dest: DestB, slot: bwd_alloc_slot_i};
    end
    if (commit_f2) begin
      port_index_q[2] <= fwd_seq_pair_i;
      port_tag_q[2]   <= '{dest: DestF, slot: fwd_alloc_slot_i};
    end else if (commit_c2) begin
      port_index_q[2] <= clip_seq_pair_i;
      port_tag_q[2]   <= '{dest: DestClip, slot: '0};
    end
    if (commit_b3) begin
      port_index_q[3] <= bwd_seq_pair_i;
      port_tag_q[3]   <= '{dest: DestB, slot: bwd_alloc_slot_i};
    end else if (commit_c3) begin
      port_index_q[3] <= clip_seq_pair_i;
      port_tag_q[3]   <= '{dest: DestClip, slot: '0};
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_out
    assign cap_req_valid_o[port] = port_valid_q[port];
    assign cap_req_o[port].index = port_index_q[port];
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // Each port answers in order, so a small queue of tags per port names the
  // destination of every response. An abort turns the tags in flight into
  // drops.
  tag_t [NumPorts-1:0][     TagDepth-1:0] tag_q;
  logic [NumPorts-1:0][TagIndexWidth-1:0] tag_head_q;
  logic [NumPorts-1:0][TagIndexWidth-1:0] tag_tail_q;
  logic [NumPorts-1:0][  TagIndexWidth:0] tag_count_q;
  tag_t [NumPorts-1:0]                    rsp_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_head_q  <= '0;
      tag_tail_q  <= '0;
      tag_count_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        logic push;
        logic pop;
        push = port_fire[port];
        pop  = cap_rsp_valid_i[port] && (tag_count_q[port] != '0);
        if (push) begin
          tag_tail_q[port] <= tag_tail_q[port] + 1'b1;
        end
        if (pop) begin
          tag_head_q[port] <= tag_head_q[port] + 1'b1;
        end
        tag_count_q[port] <= tag_count_q[port] + (TagIndexWidth + 1)'(push) - (TagIndexWidth + 1)'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (abort_i) begin
        for (int entry = 0; entry < TagDepth; entry++) begin
          tag_q[port][entry].dest <= DestDrop;
        end
      end
      if (port_fire[port]) begin
        tag_q[port][tag_tail_q[port]] <= port_tag_q[port];
        if (abort_i) begin
          tag_q[port][tag_tail_q[port]].dest <= DestDrop;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      rsp_tag[port] = tag_q[port][tag_head_q[port]];
      if (!cap_rsp_valid_i[port] || tag_count_q[port] == '0) begin
        rsp_tag[port].dest = DestDrop;
      end
    end
  end

  assign inflight_o = |tag_count_q;

  // Response routing
  always_comb begin
    fwd_fill_o       = 1'b0;
    fwd_fill_slot_o  = '0;
    fwd_fill_data_o  = cap_rsp_i[0].sample;
    bwd_fill_o       = 1'b0;
    bwd_fill_slot_o  = '0;
    bwd_fill_data_o  = cap_rsp_i[1].sample;
    clip_rsp_valid_o = 1'b0;
    clip_rsp_index_o = cap_rsp_i[2].index;
    clip_rsp_flags_o = cap_rsp_i[2].clip;
    for (int port = 0; port < NumPorts; port++) begin
      unique case (rsp_tag[port].dest)
        DestF: begin
          fwd_fill_o      = 1'b1;
          fwd_fill_slot_o = rsp_tag[port].slot;
          fwd_fill_data_o = cap_rsp_i[port].sample;
        end
        DestB: begin
          bwd_fill_o      = 1'b1;
          bwd_fill_slot_o = rsp_tag[port].slot;
          bwd_fill_data_o = cap_rsp_i[port].sample;
        end
        DestClip: begin
          clip_rsp_valid_o = 1'b1;
          clip_rsp_index_o = cap_rsp_i[port].index;
          clip_rsp_flags_o = cap_rsp_i[port].clip;
        end
        default: begin
        end
      endcase
    end
  end

  // Overwritten samples of the search
  always_comb begin
    lost_o = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      if (rsp_tag[port].dest != DestDrop && cap_rsp_i[port].lost) begin
        lost_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  for (genvar port = 0; port < NumPorts; port++) begin : g_port_checks
    request_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_req_valid_o[port] && !cap_req_ready_i[port] && !abort_i
      |=> cap_req_valid_o[port] && $stable(
        cap_req_o[port]
    ) || abort_i);

    request_written_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cap_req_valid_o[port] |-> written(
        cap_req_o[port].index, written_count_i
    ));

    tag_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_fire[port] |-> tag_count_q[port] != (TagIndexWidth + 1)'(TagDepth));

    response_expected_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_rsp_valid_i[port] |-> tag_count_q[port] != '0);
  end

  one_forward_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rsp_tag[0].dest == DestF, rsp_tag[2].dest == DestF}
  ));

  one_backward_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rsp_tag[1].dest == DestB, rsp_tag[3].dest == DestB}
  ));

  one_clip_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rsp_tag[2].dest == DestClip, rsp_tag[3].dest == DestClip}
  ));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
