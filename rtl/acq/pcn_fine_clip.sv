// =============================================================================
// pcn_fine_clip.sv : clip counts of every candidate span
// =============================================================================

module pcn_fine_clip #(
    localparam int NumAnt     = pcn_pkg::NumAnt,
    localparam int TimeWidth  = pcn_pkg::TimeWidth,
    localparam int ClipWidth  = pcn_pkg::ClipWidth,
    localparam int IndexWidth = 6
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic [  TimeWidth-1:0]                first_i,
    input  logic [            6:0]                search_win_i,
    input  logic [            7:0]                backoff_i,
    input  logic [  ClipWidth-1:0]                sat_limit_i,
    // gain log of the burst
    input  logic                                  step_valid_i,
    input  logic [  TimeWidth-1:0]                step_index_i,
    input  logic                                  overdrive_valid_i,
    input  logic [  TimeWidth-1:0]                overdrive_index_i,
    // responses in any order
    input  logic                                  rsp_valid_i,
    input  logic [  TimeWidth-1:0]                rsp_index_i,
    input  logic [            1:0][   NumAnt-1:0] rsp_clip_i,
    input  logic                                  abort_i,
    // count at one candidate
    input  logic                                  query_i,
    input  logic [ IndexWidth-1:0]                query_index_i,
    output logic                                  count_valid_o,
    output logic [     NumAnt-1:0][ClipWidth-1:0] count_o,
    output logic [2*ClipWidth-1:0]                limit_o,
    output logic [     NumAnt-1:0]                early_o
);

  import pcn_pkg::*;

  localparam int Span = FftSize - 1;
  localparam int MapWidth = SearchCandidates;
  localparam int RateSpanMin = 128;
  localparam int EarlyLimit = 48;
  localparam int OverdriveLimit = 8;
  localparam int RangeWidth = 11;
  localparam int CountWidth = 11;

  // ---------------------------------------------------------------------------
  // Sample offsets
  // ---------------------------------------------------------------------------
  // The span of candidate k is the span of candidate 0 less the first k
  // samples (head map) plus the k samples after it (tail map). The early and
  // overdrive counts take the longer range that starts BACKOFF + 1 samples
  // ahead of the span, with a head map of its own, while its tail is the
  // span's tail. The maps hold the clips of every gain. The samples before
  // the final gain, and those before the overdrive boundary, form the low end
  // of each map, so one boundary per map and test splits them.
  logic [ TimeWidth-1:0] first_q;
  logic [ TimeWidth-1:0] wide_first_q;
  logic [RangeWidth-1:0] wide_span_q;
  logic [           6:0] win_q;
  logic                  step_valid_q;
  logic [ TimeWidth-1:0] step_index_q;
  logic                  overdrive_valid_q;
  logic [ TimeWidth-1:0] overdrive_index_q;
  logic [ TimeWidth-1:0] reach_q;
  logic [ TimeWidth-1:0] step_base_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      first_q           <= first_i;
      wide_first_q      <= first_i - TimeWidth'(backoff_i) - TimeWidth'(1);
      wide_span_q       <= RangeWidth'(backoff_i) + RangeWidth'(Span + 1);
      win_q             <= search_win_i;
      step_valid_q      <= step_valid_i;
      step_index_q      <= step_index_i;
      overdrive_valid_q <= overdrive_valid_i;
      overdrive_index_q <= overdrive_index_i;
    end
  end

  // Map bits before a boundary at lead samples after the first span sample
  function automatic logic [IndexWidth:0] map_boundary(logic valid, logic [TimeWidth-1:0] lead);
    logic [IndexWidth:0] bits;
    if (!valid || lead[TimeWidth-1]) begin
      bits = '0;
    end else if (lead >= TimeWidth'(MapWidth)) begin
      bits = (IndexWidth + 1)'(MapWidth);
    end else begin
      bits = (IndexWidth + 1)'(lead);
    end
    return bits;
  endfunction

  // Samples of candidate 0's span at the final gain, less the candidate
  // index, and the number of map bits taken before each boundary. Settled
  // long before the query, which follows the last response.
  logic [TimeWidth-1:0] step_lead_q;
  logic [TimeWidth-1:0] wide_step_lead_q;
  logic [TimeWidth-1:0] wide_overdrive_lead_q;
  logic [ IndexWidth:0] head_early_q;
  logic [ IndexWidth:0] tail_early_q;
  logic [ IndexWidth:0] wide_early_q;
  logic [ IndexWidth:0] wide_overdrive_q;
  logic [ IndexWidth:0] tail_overdrive_q;

  always_ff @(posedge clk_i) begin
    reach_q <= first_q + TimeWidth'(Span);
    step_base_q <= reach_q - step_index_q;
    step_lead_q <= step_index_q - first_q;
    wide_step_lead_q <= step_index_q - wide_first_q;
    wide_overdrive_lead_q <= overdrive_index_q - wide_first_q;
    head_early_q <= map_boundary(step_valid_q, step_lead_q);
    tail_early_q <= map_boundary(step_valid_q, step_lead_q - TimeWidth'(Span));
    wide_early_q <= map_boundary(step_valid_q, wide_step_lead_q);
    wide_overdrive_q <= map_boundary(overdrive_valid_q, wide_overdrive_lead_q);
    tail_overdrive_q <= map_boundary(
        overdrive_valid_q, wide_overdrive_lead_q - TimeWidth'(wide_span_q)
    );
  end

  logic                                stage_valid_q;
  logic [          1:0][TimeWidth-1:0] offset_q;
  logic [          1:0][TimeWidth-1:0] wide_offset_q;
  logic [          1:0][   NumAnt-1:0] clip_q;
  logic [          1:0]                final_q;
  logic [          1:0]                overdriven_q;
  logic [TimeWidth-1:0]                step_offset;
  logic [TimeWidth-1:0]                overdrive_offset;
  logic [          1:0]                final_gain;
  logic [          1:0]                overdriven;

  assign step_offset = rsp_index_i - step_index_q;
  assign final_gain[0] = !step_valid_q || !step_offset[TimeWidth-1];
  assign final_gain[1] = !step_valid_q || !step_offset[TimeWidth-1] || (step_offset == '1);

  // Samples before the overdrive boundary
  assign overdrive_offset = rsp_index_i - overdrive_index_q;
  assign overdriven[0] = overdrive_valid_q && overdrive_offset[TimeWidth-1];
  assign overdriven[1]    = overdrive_valid_q && overdrive_offset[TimeWidth-1]
                         && (overdrive_offset != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= rsp_valid_i && !abort_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      offset_q[0]      <= rsp_index_i - first_q;
      offset_q[1]      <= rsp_index_i - first_q + TimeWidth'(1);
      wide_offset_q[0] <= rsp_index_i - wide_first_q;
      wide_offset_q[1] <= rsp_index_i - wide_first_q + TimeWidth'(1);
      clip_q           <= rsp_clip_i;
      final_q          <= final_gain;
      overdriven_q     <= overdriven;
    end
  end

  logic [1:0] in_base;
  logic [1:0] in_head;
  logic [1:0] in_tail;
  logic [1:0] in_wide;
  logic [1:0] in_wide_head;
  logic [1:0][TimeWidth-1:0] tail_offset;

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign tail_offset[half]  = offset_q[half] - TimeWidth'(Span);
    assign in_base[half]      = offset_q[half] < TimeWidth'(Span);
    assign in_head[half]      = offset_q[half] < TimeWidth'(win_q - 7'd1);
    assign in_tail[half]      = tail_offset[half] < TimeWidth'(win_q - 7'd1);
    assign in_wide[half]      = wide_offset_q[half] < TimeWidth'(wide_span_q);
    assign in_wide_head[half] = wide_offset_q[half] < TimeWidth'(win_q - 7'd1);
  end

  // ---------------------------------------------------------------------------
  // Counts and maps
  // ---------------------------------------------------------------------------
  logic [NumAnt-1:0][ ClipWidth-1:0] base_q;
  logic [NumAnt-1:0][CountWidth-1:0] base_early_q;
  logic [NumAnt-1:0][CountWidth-1:0] base_overdrive_q;
  logic [NumAnt-1:0][  MapWidth-1:0] head_q;
  logic [NumAnt-1:0][  MapWidth-1:0] wide_head_q;
  logic [NumAnt-1:0][  MapWidth-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q           <= '0;
      base_early_q     <= '0;
      base_overdrive_q <= '0;
      head_q           <= '0;
      wide_head_q      <= '0;
      tail_q           <= '0;
    end else if (start_i) begin
      base_q           <= '0;
      base_early_q     <= '0;
      base_overdrive_q <= '0;
      head_q           <= '0;
      wide_head_q      <= '0;
      tail_q           <= '0;
    end else if (stage_valid_q) begin
      for (int ant = 0; ant < NumAnt; ant++) begin
        base_q[ant] <= base_q[ant]
            + ClipWidth'(clip_q[0][ant] && in_base[0] && final_q[0])
            + ClipWidth'(clip_q[1][ant] && in_base[1] && final_q[1]);
        base_early_q[ant] <= base_early_q[ant]
            + CountWidth'(clip_q[0][ant] && in_wide[0] && !final_q[0])
            + CountWidth'(clip_q[1][ant] && in_wide[1] && !final_q[1]);
        base_overdrive_q[ant] <= base_overdrive_q[ant]
            + CountWidth'(clip_q[0][ant] && in_wide[0] && overdriven_q[0])
            + CountWidth'(clip_q[1][ant] && in_wide[1] && overdriven_q[1]);
        for (int half = 0; half < 2; half++) begin
          if (clip_q[half][ant] && in_head[half]) begin
            head_q[ant][offset_q[half][5:0]] <= 1'b1;
          end
          if (clip_q[half][ant] && in_wide_head[half]) begin
            wide_head_q[ant][wide_offset_q[half][5:0]] <= 1'b1;
          end
          if (clip_q[half][ant] && in_tail[half]) begin
            tail_q[ant][tail_offset[half][5:0]] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Query
  // ---------------------------------------------------------------------------
  // The popcounts of the span maps run twice. The query cycle counts the map
  // bits below the candidate index, and the next cycle those below the
  // smaller of the index and the map's early boundary, which are the clips
  // before the final gain. In that same cycle the wide head map is counted
  // below its early and its overdrive boundary, and the tail below its
  // overdrive boundary, so the counts come no later.
  localparam int PopWidth = $clog2(MapWidth + 1);

  logic                                  query_q;
  logic                                  early_pass_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] head_pop_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] tail_pop_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] head_early_pop_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] tail_early_pop_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] wide_early_pop_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] wide_overdrive_pop_q;
  logic [     NumAnt-1:0][ PopWidth-1:0] tail_overdrive_pop_q;
  logic                                  result_valid_q;
  logic [     NumAnt-1:0][ClipWidth-1:0] result_q;
  logic [     NumAnt-1:0]                early_q;
  logic [     NumAnt-1:0]                overdrive_q;
  logic [  TimeWidth-1:0]                final_age;
  logic [  ClipWidth-1:0]                rate_span_q;
  logic [2*ClipWidth-1:0]                limit_q;

  function automatic logic [PopWidth-1:0] popcount(logic [MapWidth-1:0] bits);
    logic [PopWidth-1:0] total;
    total = '0;
    for (int bit_index = 0; bit_index < MapWidth; bit_index++) begin
      total = total + PopWidth'(bits[bit_index]);
    end
    return total;
  endfunction

  function automatic logic [MapWidth-1:0] below(logic [IndexWidth:0] count);
    return (MapWidth'(1) << count) - MapWidth'(1);
  endfunction

  function automatic logic [IndexWidth:0] lower(logic [IndexWidth:0] a, logic [IndexWidth:0] b);
    return (a < b) ? a : b;
  endfunction

  logic [IndexWidth:0] query_count;
  logic [IndexWidth:0] head_limit_q;
  logic [IndexWidth:0] tail_limit_q;
  logic [IndexWidth:0] wide_early_limit_q;
  logic [IndexWidth:0] wide_overdrive_limit_q;
  logic [IndexWidth:0] tail_overdrive_limit_q;
  logic [MapWidth-1:0] head_mask;
  logic [MapWidth-1:0] tail_mask;
  logic [MapWidth-1:0] wide_early_mask;
  logic [MapWidth-1:0] wide_overdrive_mask;
  logic [MapWidth-1:0] tail_overdrive_mask;

  logic [NumAnt-1:0][PopWidth-1:0] head_pop;
  logic [NumAnt-1:0][PopWidth-1:0] tail_pop;
  logic [NumAnt-1:0][PopWidth-1:0] wide_early_pop;
  logic [NumAnt-1:0][PopWidth-1:0] wide_overdrive_pop;
  logic [NumAnt-1:0][PopWidth-1:0] tail_overdrive_pop;

  assign query_count         = {1'b0, query_index_i};
  assign head_mask           = below(query_q ? head_limit_q : query_count);
  assign tail_mask           = below(query_q ? tail_limit_q : query_count);
  assign wide_early_mask     = below(wide_early_limit_q);
  assign wide_overdrive_mask = below(wide_overdrive_limit_q);
  assign tail_overdrive_mask = below(tail_overdrive_limit_q);

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_pop
    assign head_pop[ant]           = popcount(head_q[ant] & head_mask);
    assign tail_pop[ant]           = popcount(tail_q[ant] & tail_mask);
    assign wide_early_pop[ant]     = popcount(wide_head_q[ant] & wide_early_mask);
    assign wide_overdrive_pop[ant] = popcount(wide_head_q[ant] & wide_overdrive_mask);
    assign tail_overdrive_pop[ant] = popcount(tail_q[ant] & tail_overdrive_mask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q        <= 1'b0;
      early_pass_q   <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      query_q        <= query_i && !abort_i;
      early_pass_q   <= query_q && !abort_i;
      result_valid_q <= early_pass_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [CountWidth-1:0] early_count;
    logic [CountWidth-1:0] overdrive_count;
    if (query_i) begin
      head_limit_q           <= lower(head_early_q, query_count);
      tail_limit_q           <= lower(tail_early_q, query_count);
      wide_early_limit_q     <= lower(wide_early_q, query_count);
      wide_overdrive_limit_q <= lower(wide_overdrive_q, query_count);
      tail_overdrive_limit_q <= lower(tail_overdrive_q, query_count);
    end
    for (int ant = 0; ant < NumAnt; ant++) begin
      if (query_i) begin
        head_pop_q[ant] <= head_pop[ant];
        tail_pop_q[ant] <= tail_pop[ant];
      end
      if (query_q) begin
        head_early_pop_q[ant]     <= head_pop[ant];
        tail_early_pop_q[ant]     <= tail_pop[ant];
        wide_early_pop_q[ant]     <= wide_early_pop[ant];
        wide_overdrive_pop_q[ant] <= wide_overdrive_pop[ant];
        tail_overdrive_pop_q[ant] <= tail_overdrive_pop[ant];
      end
      if (early_pass_q) begin
        result_q[ant] <= base_q[ant] - ClipWidth'(head_pop_q[ant])
            + ClipWidth'(head_early_pop_q[ant]) + ClipWidth'(tail_pop_q[ant])
            - ClipWidth'(tail_early_pop_q[ant]);
        early_count = base_early_q[ant] - CountWidth'(wide_early_pop_q[ant])
            + CountWidth'(tail_early_pop_q[ant]);
        early_q[ant] <= early_count > CountWidth'(EarlyLimit);
        overdrive_count = base_overdrive_q[ant] - CountWidth'(wide_overdrive_pop_q[ant])
            + CountWidth'(tail_overdrive_pop_q[ant]);
        overdrive_q[ant] <= overdrive_count > CountWidth'(OverdriveLimit);
      end
    end
  end

  // Span samples at the final gain, at least 128, times SAT_LIMIT
  assign final_age = step_base_q + TimeWidth'(query_index_i);

  always_ff @(posedge clk_i) begin
    if (query_i) begin
      if (!step_valid_q || (!final_age[TimeWidth-1] && final_age >= TimeWidth'(Span))) begin
        rate_span_q <= ClipWidth'(Span);
      end else if (final_age[TimeWidth-1] || final_age < TimeWidth'(RateSpanMin)) begin
        rate_span_q <= ClipWidth'(RateSpanMin);
      end else begin
        rate_span_q <= ClipWidth'(final_age);
      end
    end
    if (query_q) begin
      limit_q <= (2 * ClipWidth)'(sat_limit_i) * (2 * ClipWidth)'(rate_span_q);
    end
  end

  assign count_valid_o = result_valid_q;
  assign count_o       = result_q;
  assign limit_o       = limit_q;
  assign early_o       = early_q | overdrive_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  query_after_counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    query_i |-> !stage_valid_q && !rsp_valid_i);

  one_query_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_i |-> !query_q && !early_pass_q);

  // The wide head bits before each boundary were counted in its base, and
  // the wide range never outgrows the counters.
  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_wide_check
    wide_overdrive_in_base_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_pass_q |-> CountWidth'(wide_overdrive_pop_q[ant]) <= base_overdrive_q[ant]);

    wide_early_in_base_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_pass_q |-> CountWidth'(wide_early_pop_q[ant]) <= base_early_q[ant]);
  end

  backoff_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> backoff_i <= 8'd128);

  wide_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    query_i |-> wide_span_q >= RangeWidth'(Span + 1) && wide_span_q <= RangeWidth'(Span + 129)
        && wide_first_q == first_q - TimeWidth'(wide_span_q) + TimeWidth'(Span));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
