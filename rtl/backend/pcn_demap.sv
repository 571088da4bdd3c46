// =============================================================================
// pcn_demap.sv : max-log LLRs and beat packing
// =============================================================================

module pcn_demap
  import pcn_pkg::*;
#(
    parameter type req_t = pcn_eq_rsp_t,
    parameter type rsp_t = pcn_llr_beat_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    input  req_t in_i,
    output logic in_ready_o,
    output logic out_valid_o,
    output rsp_t out_o,
    input  logic out_ready_i
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int Lanes = 8;
  localparam int MetricWidth = SampleWidth + 1;
  localparam int FractionBits = 8;
  localparam int WeightWidth = 8;
  localparam int WeightFraction = 4;
  localparam int ScaleWidth = 8;
  localparam int ScaleFraction = 5;
  localparam int FactorWidth = WeightWidth + ScaleWidth;
  localparam int ProductWidth = MetricWidth + FactorWidth + 1;
  localparam int LlrShift = FractionBits + WeightFraction + ScaleFraction;
  localparam int LlrMax = 2 ** (LlrWidth - 1) - 1;
  localparam int StepWidth = 2;
  localparam int BitsWidth = 3;
  localparam int CountWidth = 4;
  localparam int GroupLanes = 2 * Lanes;
  localparam int LaneIndexWidth = $clog2(Lanes);
  localparam logic [NsymWidth-1:0] FirstDataIndex = NsymWidth'(1);

  typedef logic signed [MetricWidth-1:0] metric_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [LlrWidth-1:0] llr_t;

  typedef struct packed {
    logic                        first;
    logic                        final_bin;
    logic                        job_first;
    logic                        job_last;
    logic signed [FreqWidth-1:0] start_sc;
    logic                        lost;
    logic [TagWidth-1:0]         tag;
  } flags_t;

  // ---------------------------------------------------------------------------
  // Global stall
  // ---------------------------------------------------------------------------
  logic advance;
  logic out_valid_q;

  assign advance = !out_valid_q || out_ready_i;

  // ---------------------------------------------------------------------------
  // Metric iteration, one I and one Q bit per cycle
  // ---------------------------------------------------------------------------
  logic                      cur_valid_q;
  logic    [  StepWidth-1:0] cur_step_q;
  logic    [  BitsWidth-1:0] cur_bits_q;
  metric_t                   cur_metric_i_q;
  metric_t                   cur_metric_q_q;
  logic    [FactorWidth-1:0] cur_factor_q;
  flags_t                    cur_flags_q;
  logic                      cur_last_step;
  logic                      accept;
  logic    [  BitsWidth-1:0] in_bits;
  flags_t                    in_flags;

  assign cur_last_step = cur_step_q == StepWidth'(cur_bits_q - BitsWidth'(1));
  assign in_ready_o    = advance && (!cur_valid_q || cur_last_step);
  assign accept        = in_valid_i && in_ready_o;
  assign in_bits       = BitsWidth'(bits_per_subcarrier(in_i.desc.ctx.mcs) >> 1);

  always_comb begin
    in_flags.first     = in_i.first;
    in_flags.final_bin = in_i.final_bin;
    in_flags.job_first = in_i.desc.index == FirstDataIndex;
    in_flags.job_last  = in_i.desc.last;
    in_flags.start_sc  = in_i.start_sc;
    in_flags.lost      = in_i.desc.lost;
    in_flags.tag       = in_i.desc.ctx.tag;
  end

  function automatic metric_t next_metric(metric_t metric, logic [BitsWidth-1:0] bits,
                                          logic [StepWidth-1:0] step);
    metric_t magnitude;
    metric_t offset;
    magnitude = metric[MetricWidth-1] ? -metric : metric;
    offset    = metric_t'(1) <<< (FractionBits + int'(bits) - int'(step) - 1);
    return magnitude - offset;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_step_q  <= '0;
    end else if (advance) begin
      if (accept) begin
        cur_valid_q <= 1'b1;
        cur_step_q  <= '0;
      end else if (cur_valid_q) begin
        cur_valid_q <= !cur_last_step;
        cur_step_q  <= cur_step_q + StepWidth'(1);
      end
    end
  end

  // A lost symbol loads zero metrics and a zero factor, so its LLRs are zero.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (accept) begin
        cur_bits_q     <= in_bits;
        cur_metric_i_q <= in_i.desc.lost ? '0 : metric_t'(in_i.value.re);
        cur_metric_q_q <= in_i.desc.lost ? '0 : metric_t'(in_i.value.im);
        cur_factor_q   <= in_i.desc.lost ? '0 : in_i.weight * in_i.desc.ctx.llr_scale;
        cur_flags_q    <= in_flags;
      end else if (cur_valid_q) begin
        cur_metric_i_q <= next_metric(cur_metric_i_q, cur_bits_q, cur_step_q);
        cur_metric_q_q <= next_metric(cur_metric_q_q, cur_bits_q, cur_step_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic                     mul_valid_q;
  logic     [StepWidth-1:0] mul_step_q;
  logic     [BitsWidth-1:0] mul_bits_q;
  logic                     mul_last_q;
  flags_t                   mul_flags_q;
  product_t                 mul_i_q;
  product_t                 mul_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else if (advance) begin
      mul_valid_q <= cur_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      mul_i_q     <= cur_metric_i_q * $signed({1'b0, cur_factor_q});
      mul_q_q     <= cur_metric_q_q * $signed({1'b0, cur_factor_q});
      mul_step_q  <= cur_step_q;
      mul_bits_q  <= cur_bits_q;
      mul_last_q  <= cur_last_step;
      mul_flags_q <= cur_flags_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Round half away from zero and saturate
  // ---------------------------------------------------------------------------
  function automatic llr_t round_llr(product_t value);
    product_t magnitude;
    product_t rounded;
    llr_t     limited;
    magnitude = value[ProductWidth-1] ? -value : value;
    rounded   = (magnitude + (product_t'(1) <<< (LlrShift - 1))) >>> LlrShift;
    limited   = (rounded > product_t'(LlrMax)) ? llr_t'(LlrMax) : rounded[LlrWidth-1:0];
    return value[ProductWidth-1] ? -limited : limited;
  endfunction

  // ---------------------------------------------------------------------------
  // Subcarrier group, I bits then Q bits
  // ---------------------------------------------------------------------------
  llr_t   [     Lanes-1:0] group_q;
  logic                    group_valid_q;
  logic   [CountWidth-1:0] group_size_q;
  flags_t                  group_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else if (advance) begin
      group_valid_q <= mul_valid_q && mul_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && mul_valid_q) begin
      group_q[mul_step_q]                        <= round_llr(mul_i_q);
      group_q[mul_bits_q+BitsWidth'(mul_step_q)] <= round_llr(mul_q_q);
      if (mul_last_q) begin
        group_size_q  <= CountWidth'({mul_bits_q, 1'b0});
        group_flags_q <= mul_flags_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat packing
  // ---------------------------------------------------------------------------
  llr_t [     Lanes-1:0] pending_q;
  logic [CountWidth-1:0] pending_count_q;
  logic                  sym_first_pending_q;
  llr_t [GroupLanes-1:0] combined;
  logic [  CountWidth:0] total;
  logic                  emit;
  rsp_t                  beat;
  rsp_t                  out_q;

  assign total = {1'b0, pending_count_q} + {1'b0, group_size_q};

  always_comb begin
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (lane < Lanes && lane < int'(pending_count_q)) begin
        combined[lane] = pending_q[LaneIndexWidth'(unsigned'(lane))];
      end else if (lane < int'(total)) begin
        combined[lane] = group_q[LaneIndexWidth'(unsigned'(lane)-32'(pending_count_q))];
      end else begin
        combined[lane] = '0;
      end
    end
  end

  assign emit = group_valid_q && (group_flags_q.final_bin || total >= (CountWidth + 1)'(Lanes));

  always_comb begin
    beat = '0;
    beat.llr = combined[Lanes-1:0];
    beat.keep      = (total >= (CountWidth + 1)'(Lanes)) ? '1 :
        Lanes'((Lanes + 1)'(1) << total) - Lanes'(1);
    beat.sym_first = sym_first_pending_q || group_flags_q.first;
    beat.job_first = beat.sym_first && group_flags_q.job_first;
    beat.job_last = group_flags_q.final_bin && group_flags_q.job_last;
    beat.start_sc = group_flags_q.start_sc;
    beat.lost = group_flags_q.lost;
    beat.tag = group_flags_q.tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_count_q     <= '0;
      sym_first_pending_q <= 1'b0;
    end else if (advance && group_valid_q) begin
      if (group_flags_q.final_bin) begin
        pending_count_q <= '0;
      end else if (emit) begin
        pending_count_q <= CountWidth'(total - (CountWidth + 1)'(Lanes));
      end else begin
        pending_count_q <= CountWidth'(total);
      end
      sym_first_pending_q <= !emit && (sym_first_pending_q || group_flags_q.first);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && group_valid_q) begin
      pending_q <= emit ? combined[GroupLanes-1:Lanes] : combined[Lanes-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && emit) begin
      out_q <= beat;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  in_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("demapper input changed before it was accepted");

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("beat changed before it was taken");

  // The first 824 subcarriers fill whole beats for every modulation, so the
  // last subcarrier of a symbol always fits the beat it closes.
  final_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_q && group_flags_q.final_bin |-> total <= (CountWidth + 1)'(Lanes))
  else $error("symbol end spills over two beats");
`endif

endmodule
