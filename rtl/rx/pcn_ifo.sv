// =============================================================================
// pcn_ifo.sv : integer carrier offset search on the training spectrum
// =============================================================================

module pcn_ifo
  import pcn_pkg::*;
#(
    parameter type rsp_t = pcn_ifo_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      sleep_i,
    input  logic      in_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The saturation flag of a bin does not change its log energy.
    input  pcn_fbin_t in_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      rsp_valid_o,
    output rsp_t      rsp_o
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int SquareWidth = 2 * SampleWidth;
  localparam int EnergyWidth = SquareWidth + 2;
  localparam int ExponentWidth = 6;
  localparam int FractionWidth = 6;
  localparam int LogWidth = ExponentWidth + FractionWidth;
  localparam int DeltaWidth = LogWidth + 2;
  localparam int PrefixWidth = DeltaWidth + 2;
  localparam int MetricWidth = 24;
  localparam int ShiftWidth = EpsIntWidth;
  localparam int Lanes = 4;
  localparam int WordWidth = Lanes * LogWidth;
  localparam int HalfWords = FftSize / Lanes / 2;
  localparam int HalfAddrWidth = $clog2(HalfWords);
  localparam int WordAddrWidth = HalfAddrWidth + 1;
  localparam int StepWidth = BinWidth + 1;

  // Training run and half turn
  localparam logic [BinWidth-1:0] EdgeLowStart = BinWidth'(TrainLow);
  localparam logic [BinWidth-1:0] EdgeLowEnd = BinWidth'(TrainHigh + 1);
  localparam logic [BinWidth-1:0] HalfTurn = BinWidth'(FftSize / 2);
  localparam logic [BinWidth:0] RangeLimit = (BinWidth + 1)'(FftSize / 2);
  localparam logic [1:0] LastAntenna = 2'(NumAnt - 1);

  typedef logic [LogWidth-1:0] log_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;
  typedef logic signed [PrefixWidth-1:0] prefix_t;
  typedef logic signed [MetricWidth-1:0] metric_t;
  typedef logic signed [ShiftWidth-1:0] shift_t;

  typedef struct packed {
    logic    valid;
    metric_t metric;
    shift_t  shift;
    logic [ShiftWidth-1:0] magnitude;
  } candidate_t;

  // a beats b on a larger metric, then a smaller magnitude, then the sign
  function automatic logic beats(candidate_t a, candidate_t b);
    if (!a.valid) return 1'b0;
    if (!b.valid) return 1'b1;
    if (a.metric != b.metric) return a.metric > b.metric;
    if (a.magnitude != b.magnitude) return a.magnitude < b.magnitude;
    return a.shift < b.shift;
  endfunction

  function automatic logic in_training_run(logic [BinWidth-1:0] bin);
    return (bin >= EdgeLowStart) && (bin < EdgeLowEnd);
  endfunction

  // ---------------------------------------------------------------------------
  // Training block capture
  // ---------------------------------------------------------------------------
  logic                take;
  logic                block_start;
  logic                block_end;
  logic [TagWidth-1:0] tag_q;
  logic                lost_q;
  logic [  BinWidth:0] range_q;
  logic                scan_busy_q;

  assign take        = in_valid_i && (in_i.desc.kind == SYM_TRAINING);
  assign block_start = take && in_i.first;
  assign block_end   = take && in_i.final_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q   <= '0;
      lost_q  <= 1'b0;
      range_q <= '0;
    end else if (block_start) begin
      tag_q <= in_i.desc.ctx.tag;
      lost_q <= in_i.desc.lost;
      range_q <= ((BinWidth + 1)'(in_i.desc.ctx.ifo_range) > RangeLimit) ?
                 RangeLimit : (BinWidth + 1)'(in_i.desc.ctx.ifo_range);
    end else if (take) begin
      lost_q <= lost_q || in_i.desc.lost;
    end
  end

  // ---------------------------------------------------------------------------
  // Bin energy
  // ---------------------------------------------------------------------------
  logic                          s1_valid_q;
  logic                          s1_use_q;
  logic                          s1_done_q;
  logic                          s1_lead_q;
  logic        [   BinWidth-1:0] s1_bin_q;
  logic signed [SampleWidth-1:0] s1_re_q;
  logic signed [SampleWidth-1:0] s1_im_q;
  logic                          s2_valid_q;
  logic                          s2_use_q;
  logic                          s2_done_q;
  logic                          s2_lead_q;
  logic        [   BinWidth-1:0] s2_bin_q;
  logic        [SquareWidth-1:0] s2_re_sq_q;
  logic        [SquareWidth-1:0] s2_im_sq_q;
  logic                          s3_valid_q;
  logic                          s3_done_q;
  logic                          s3_lead_q;
  logic        [   BinWidth-1:0] s3_bin_q;
  logic        [SquareWidth-1:0] s3_power_q;
  logic        [EnergyWidth-1:0] sum_q;
  logic        [EnergyWidth-1:0] sum_next;
  logic                          s4_valid_q;
  logic        [   BinWidth-1:0] s4_bin_q;
  logic        [EnergyWidth-1:0] s4_energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q && s3_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_use_q  <= in_i.desc.ctx.ant_mask[in_i.ant];
      s1_done_q <= (in_i.ant == LastAntenna);
      s1_lead_q <= (in_i.ant == '0);
      s1_bin_q  <= in_i.bin;
      s1_re_q   <= in_i.data.re;
      s1_im_q   <= in_i.data.im;
    end

    s2_use_q   <= s1_use_q;
    s2_done_q  <= s1_done_q;
    s2_lead_q  <= s1_lead_q;
    s2_bin_q   <= s1_bin_q;
    s2_re_sq_q <= SquareWidth'(SquareWidth'(s1_re_q) * SquareWidth'(s1_re_q));
    s2_im_sq_q <= SquareWidth'(SquareWidth'(s1_im_q) * SquareWidth'(s1_im_q));

    s3_done_q  <= s2_done_q;
    s3_lead_q  <= s2_lead_q;
    s3_bin_q   <= s2_bin_q;
    s3_power_q <= s2_use_q ? s2_re_sq_q + s2_im_sq_q : '0;

    if (s3_valid_q) begin
      sum_q <= sum_next;
    end

    s4_bin_q    <= s3_bin_q;
    s4_energy_q <= sum_next;
  end

  // Antennas of one bin arrive in order 0..3
  assign sum_next = (s3_lead_q ? '0 : sum_q) + EnergyWidth'(s3_power_q);

  // ---------------------------------------------------------------------------
  // Log2 of the bin energy
  // ---------------------------------------------------------------------------
  logic                     s5_valid_q;
  logic [     BinWidth-1:0] s5_bin_q;
  logic [  EnergyWidth-1:0] s5_energy_q;
  logic [ExponentWidth-1:0] s5_exponent_q;
  logic                     s5_zero_q;
  logic [ExponentWidth-1:0] leading_one;
  logic                     s6_valid_q;
  logic [     BinWidth-1:0] s6_bin_q;
  logic [ExponentWidth-1:0] s6_exponent_q;
  logic                     s6_zero_q;
  logic [FractionWidth-1:0] s6_mantissa_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bits below the leading one form the table index.
  logic [  EnergyWidth-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [FractionWidth-1:0] fraction;
  logic                     s7_valid_q;
  logic [     BinWidth-1:0] s7_bin_q;
  log_t                     s7_log_q;
  logic                     s7_plus_q;
  logic                     s7_minus_q;
  logic [     BinWidth-1:0] relative;

  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < EnergyWidth; bit_index++) begin
      if (s4_energy_q[bit_index]) begin
        leading_one = ExponentWidth'(bit_index);
      end
    end
  end

  assign normalized = s5_energy_q << (ExponentWidth'(EnergyWidth - 1) - s5_exponent_q);

  pcn_log2_table u_log2_table (
      .index_i   (s6_mantissa_q),
      .fraction_o(fraction)
  );

  // Bin b adds to Lambda(-range) with sign +1 when it lies 512 above the
  // shifted training run and with sign -1 when it lies on the run itself.
  assign relative = s6_bin_q + BinWidth'(range_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s7_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_bin_q      <= s4_bin_q;
    s5_energy_q   <= s4_energy_q;
    s5_exponent_q <= leading_one;
    s5_zero_q     <= (s4_energy_q == '0);

    s6_bin_q      <= s5_bin_q;
    s6_exponent_q <= s5_exponent_q;
    s6_zero_q     <= s5_zero_q;
    s6_mantissa_q <= normalized[EnergyWidth-2-:FractionWidth];

    s7_bin_q      <= s6_bin_q;
    s7_log_q      <= s6_zero_q ? '0 : {s6_exponent_q, fraction};
    s7_plus_q     <= in_training_run(relative ^ HalfTurn);
    s7_minus_q    <= in_training_run(relative);
  end

  // ---------------------------------------------------------------------------
  // Log store and first sum
  // ---------------------------------------------------------------------------
  log_t    [    Lanes-2:0] pack_q;
  metric_t                 sum_before;
  logic                    write_word;
  logic    [WordWidth-1:0] write_data;
  logic                    last_word_q;
  metric_t                 first_sum_q;

  assign write_word = s7_valid_q && (s7_bin_q[1:0] == 2'(Lanes - 1));
  assign write_data = {s7_log_q, pack_q};
  assign sum_before = (s7_bin_q == '0) ? '0 : first_sum_q;

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      pack_q[s7_bin_q[1:0]] <= s7_log_q;
      if (s7_plus_q) begin
        first_sum_q <= sum_before + MetricWidth'(s7_log_q);
      end else if (s7_minus_q) begin
        first_sum_q <= sum_before - MetricWidth'(s7_log_q);
      end else begin
        first_sum_q <= sum_before;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= 1'b0;
    end else begin
      last_word_q <= write_word && (s7_bin_q == BinWidth'(FftSize - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Scan control
  // ---------------------------------------------------------------------------
  // Two copies of the log store, each split at bin 512. Copy 0 feeds the
  // edges at 72 and 584, copy 1 those at 441 and 953, and each pair sits
  // in opposite halves, so every macro serves one read per cycle.
  logic   [    StepWidth-1:0] steps;
  logic   [    StepWidth-1:0] scan_cycles;
  logic   [     BinWidth-1:0] start_low;
  logic   [     BinWidth-1:0] start_high;
  logic   [    StepWidth-1:0] scan_count_q;
  logic   [WordAddrWidth-1:0] read_addr_q  [2];
  logic                       reading;
  logic                       read_last;
  shift_t                     first_shift;

  // steps = min(range, 511) + range
  assign steps = (range_q == RangeLimit) ? StepWidth'(FftSize - 1) : StepWidth'({range_q, 1'b0});
  assign scan_cycles = (steps + StepWidth'(3)) >> 2;
  assign first_shift = -shift_t'(range_q);
  assign start_low = EdgeLowStart - BinWidth'(range_q);
  assign start_high = EdgeLowEnd - BinWidth'(range_q);
  assign reading = scan_busy_q && (scan_count_q <= scan_cycles);
  assign read_last = reading && (scan_count_q == scan_cycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_busy_q  <= 1'b0;
      scan_count_q <= '0;
      read_addr_q  <= '{default: '0};
    end else if (last_word_q) begin
      scan_busy_q    <= 1'b1;
      scan_count_q   <= '0;
      read_addr_q[0] <= start_low[BinWidth-1:2];
      read_addr_q[1] <= start_high[BinWidth-1:2];
    end else if (reading) begin
      scan_count_q   <= scan_count_q + 1'b1;
      read_addr_q[0] <= read_addr_q[0] + 1'b1;
      read_addr_q[1] <= read_addr_q[1] + 1'b1;
    end else if (rsp_valid_o) begin
      scan_busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Log store
  // ---------------------------------------------------------------------------
  logic [1:0][1:0][WordWidth-1:0] ram_rdata;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar half = 0; half < 2; half++) begin : g_half
      logic                     enable;
      logic [HalfAddrWidth-1:0] addr;

      assign enable = write_word ? (s7_bin_q[BinWidth-1] == 1'(half)) : reading;
      assign addr   = write_word ? s7_bin_q[BinWidth-2:2] : read_addr_q[copy][HalfAddrWidth-1:0];

      pcn_ram_sp #(
          .Depth(HalfWords),
          .Width(WordWidth)
      ) u_ram (
          .clk_i   (clk_i),
          .sleep_i (sleep_i),
          .enable_i(enable),
          .write_i (write_word),
          .addr_i  (addr),
          .wdata_i (write_data),
          .rdata_o (ram_rdata[copy][half])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Edge windows
  // ---------------------------------------------------------------------------
  logic                 rd_valid_q;
  logic                 rd_last_q;
  logic                 rd_active_q;
  logic [StepWidth-1:0] rd_cycle_q;
  logic [          1:0] rd_side_q;
  log_t [    Lanes-1:0] word_now    [4];
  log_t [    Lanes-1:0] word_prev_q [4];
  log_t [  2*Lanes-1:0] window      [4];
  log_t [    Lanes-1:0] edge_value  [4];
  logic [          1:0] align       [4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
    end else begin
      rd_valid_q <= reading;
      rd_last_q  <= read_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading) begin
      rd_active_q <= (scan_count_q != '0);
      rd_cycle_q  <= scan_count_q - 1'b1;
      rd_side_q   <= {read_addr_q[1][WordAddrWidth-1], read_addr_q[0][WordAddrWidth-1]};
    end
  end

  // edges 0..3 at 72, 441, 584 and 953 above the shift
  assign word_now[0] = ram_rdata[0][rd_side_q[0]];
  assign word_now[2] = ram_rdata[0][!rd_side_q[0]];
  assign word_now[1] = ram_rdata[1][rd_side_q[1]];
  assign word_now[3] = ram_rdata[1][!rd_side_q[1]];
  assign align[0]    = start_low[1:0];
  assign align[2]    = start_low[1:0];
  assign align[1]    = start_high[1:0];
  assign align[3]    = start_high[1:0];

  for (genvar edge_index = 0; edge_index < 4; edge_index++) begin : g_edge
    assign window[edge_index] = {word_now[edge_index], word_prev_q[edge_index]};

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign edge_value[edge_index][lane] = window[edge_index][3'(lane)+3'(align[edge_index])];
    end

    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        word_prev_q[edge_index] <= word_now[edge_index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lambda of four shifts per cycle
  // ---------------------------------------------------------------------------
  logic                       delta_valid_q;
  logic                       delta_last_q;
  logic                       delta_active_q;
  logic       [StepWidth-1:0] delta_cycle_q;
  delta_t     [    Lanes-1:0] delta_q;
  logic                       prefix_valid_q;
  logic                       prefix_last_q;
  logic                       prefix_active_q;
  logic       [StepWidth-1:0] prefix_cycle_q;
  prefix_t    [    Lanes-1:0] prefix_q;
  logic                       lambda_valid_q;
  logic                       lambda_last_q;
  candidate_t [    Lanes-1:0] candidate_q;
  metric_t                    base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q  <= 1'b0;
      delta_last_q   <= 1'b0;
      prefix_valid_q <= 1'b0;
      prefix_last_q  <= 1'b0;
      lambda_valid_q <= 1'b0;
      lambda_last_q  <= 1'b0;
    end else begin
      delta_valid_q  <= rd_valid_q;
      delta_last_q   <= rd_valid_q && rd_last_q;
      prefix_valid_q <= delta_valid_q;
      prefix_last_q  <= delta_valid_q && delta_last_q;
      lambda_valid_q <= prefix_valid_q;
      lambda_last_q  <= prefix_valid_q && prefix_last_q;
    end
  end

  // Lambda(s+1) - Lambda(s) = L[s+953] - L[s+584] - L[s+441] + L[s+72]
  always_ff @(posedge clk_i) begin
    delta_active_q <= rd_active_q;
    delta_cycle_q  <= rd_cycle_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      delta_q[lane] <= delta_t'(edge_value[3][lane]) - delta_t'(edge_value[2][lane]) -
                       delta_t'(edge_value[1][lane]) + delta_t'(edge_value[0][lane]);
    end

    prefix_active_q <= delta_active_q;
    prefix_cycle_q <= delta_cycle_q;
    prefix_q[0] <= prefix_t'(delta_q[0]);
    prefix_q[1] <= prefix_t'(delta_q[0]) + prefix_t'(delta_q[1]);
    prefix_q[2] <= prefix_t'(delta_q[0]) + prefix_t'(delta_q[1]) + prefix_t'(delta_q[2]);
    prefix_q[3] <= prefix_t'(delta_q[0]) + prefix_t'(delta_q[1]) + prefix_t'(delta_q[2]) +
                   prefix_t'(delta_q[3]);

    if (last_word_q) begin
      base_q <= first_sum_q;
    end else if (prefix_valid_q && prefix_active_q) begin
      base_q <= base_q + MetricWidth'(prefix_q[Lanes-1]);
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      logic   [StepWidth+1:0] step;
      shift_t                 shift;
      step  = {prefix_cycle_q, 2'b00} + (StepWidth + 2)'(lane + 1);
      shift = first_shift + shift_t'(step);
      candidate_q[lane].valid     <= prefix_active_q && (step <= (StepWidth + 2)'(steps));
      candidate_q[lane].metric    <= base_q + MetricWidth'(prefix_q[lane]);
      candidate_q[lane].shift     <= shift;
      candidate_q[lane].magnitude <= shift[ShiftWidth-1] ? -shift : shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Arg max
  // ---------------------------------------------------------------------------
  logic       c1_valid_q;
  logic       c1_last_q;
  candidate_t c1_pair_q       [2];
  logic       c2_valid_q;
  logic       c2_last_q;
  candidate_t c2_best_q;
  candidate_t best_q;
  candidate_t first_candidate;
  logic       finish_q;

  always_comb begin
    first_candidate           = '0;
    first_candidate.valid     = 1'b1;
    first_candidate.metric    = first_sum_q;
    first_candidate.shift     = first_shift;
    first_candidate.magnitude = shift_t'(range_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_last_q  <= 1'b0;
      c2_valid_q <= 1'b0;
      c2_last_q  <= 1'b0;
      finish_q   <= 1'b0;
    end else begin
      c1_valid_q <= lambda_valid_q;
      c1_last_q  <= lambda_valid_q && lambda_last_q;
      c2_valid_q <= c1_valid_q;
      c2_last_q  <= c1_valid_q && c1_last_q;
      finish_q   <= c2_valid_q && c2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_pair_q[0] <= beats(candidate_q[1], candidate_q[0]) ? candidate_q[1] : candidate_q[0];
    c1_pair_q[1] <= beats(candidate_q[3], candidate_q[2]) ? candidate_q[3] : candidate_q[2];
    c2_best_q <= beats(c1_pair_q[1], c1_pair_q[0]) ? c1_pair_q[1] : c1_pair_q[0];

    if (last_word_q) begin
      best_q <= first_candidate;
    end else if (c2_valid_q && beats(c2_best_q, best_q)) begin
      best_q <= c2_best_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign rsp_valid_o = finish_q;

  always_comb begin
    rsp_o             = '0;
    rsp_o.tag         = tag_q;
    rsp_o.eps_int     = best_q.shift;
    rsp_o.valid       = !lost_q;
    rsp_o.peak_metric = best_q.metric;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [BinWidth-1:0] expect_bin_q;
  logic [         1:0] expect_ant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_bin_q <= '0;
      expect_ant_q <= '0;
    end else if (take) begin
      {expect_bin_q, expect_ant_q} <= {in_i.bin, in_i.ant} + 1'b1;
    end
  end

  natural_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && !in_i.first |-> (in_i.bin == expect_bin_q) && (in_i.ant == expect_ant_q));

  block_starts_at_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_start |-> (in_i.bin == '0) && (in_i.ant == '0));

  no_block_during_scan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_start |-> !scan_busy_q);

  awake_while_used_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take || scan_busy_q) |-> !sleep_i);

  response_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !$isunknown(rsp_o));

  block_end_seen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_end |-> (in_i.bin == BinWidth'(FftSize - 1)) && (in_i.ant == LastAntenna));
`endif

endmodule
