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
  localparam int EnergyWidth = 2 * SampleWidth + 2;
  localparam int FractionWidth = 6;
  localparam int LogWidth = 12;
  localparam int ChargeWidth = 4;
  localparam int ShiftWidth = EpsIntWidth;
  localparam int Lanes = 4;
  localparam int WordWidth = Lanes * LogWidth;
  localparam int HalfWords = FftSize / Lanes / 2;
  localparam int HalfAddrWidth = $clog2(HalfWords);
  localparam int WordAddrWidth = HalfAddrWidth + 1;
  localparam int StepWidth = BinWidth + 1;
  localparam int PeakWidth = $bits(rsp_o.peak_metric);

  // Bounds for the largest log energy and a charge of 15
  localparam int MaxLog = EnergyWidth * (1 << FractionWidth) - 1;
  localparam int MaxCharge = (1 << ChargeWidth) - 1;
  localparam int ZoneHalf = TrainLow - 1;
  localparam int LambdaBound = NumTrainHalf * MaxLog;
  localparam int ZoneBound = 2 * ZoneHalf * MaxLog;
  localparam int MetricBound = 8 * LambdaBound + MaxCharge * ZoneBound;
  localparam int DeltaBound = 2 * MaxLog;
  localparam int ChargedBound = MaxCharge * DeltaBound;
  localparam int RiseBound = 8 * DeltaBound + ChargedBound;

  localparam int LambdaWidth = $clog2(LambdaBound + 1) + 1;
  localparam int ZoneWidth = $clog2(ZoneBound + 1);
  localparam int ProductWidth = $clog2(MaxCharge * ZoneBound + 1);
  localparam int MetricWidth = $clog2(MetricBound + 1) + 1;
  localparam int DeltaWidth = $clog2(DeltaBound + 1) + 1;
  localparam int ChargedWidth = $clog2(ChargedBound + 1) + 1;
  localparam int RiseWidth = $clog2(RiseBound + 1) + 1;

  // Training run, half turn and charge zone
  localparam logic [BinWidth-1:0] EdgeLowStart = BinWidth'(TrainLow);
  localparam logic [BinWidth-1:0] EdgeLowEnd = BinWidth'(TrainHigh + 1);
  localparam logic [BinWidth-1:0] HalfTurn = BinWidth'(FftSize / 2);
  localparam logic [BinWidth-1:0] ZoneLast = BinWidth'(ZoneHalf);
  localparam logic [BinWidth-1:0] ZoneWrap = BinWidth'(FftSize - ZoneHalf);
  localparam logic [BinWidth-1:0] LastBin = BinWidth'(FftSize - 1);
  localparam logic [BinWidth:0] RangeLimit = (BinWidth + 1)'(FftSize / 2);
  localparam int DelayWords = TrainLow / Lanes;
  localparam logic [1:0] LastAntenna = 2'(NumAnt - 1);

  // The zone edges reuse the training-run streams: bin s - 71 is bin
  // s + 441 + 512, and bin s is one delay line behind bin s + 72.
  if ((TrainLow + TrainHigh != FftSize / 2) || (TrainLow % Lanes != 0)) begin : g_numerology
    $error("the charge zone needs TrainLow + TrainHigh = FftSize / 2 and whole words below it");
  end

  typedef logic [LogWidth-1:0] log_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;
  typedef logic signed [ChargedWidth-1:0] charged_t;
  typedef logic signed [RiseWidth-1:0] rise_t;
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

  function automatic logic in_zone(logic [BinWidth-1:0] bin);
    return ((bin != '0) && (bin <= ZoneLast)) || (bin >= ZoneWrap);
  endfunction

  // ---------------------------------------------------------------------------
  // Training block capture
  // ---------------------------------------------------------------------------
  logic                   take;
  logic                   block_start;
  logic                   block_end;
  logic [   TagWidth-1:0] tag_q;
  logic [SerialWidth-1:0] serial_q;
  logic                   lost_q;
  logic [     BinWidth:0] range_q;
  logic [ChargeWidth-1:0] charge_q;
  logic                   scan_busy_q;

  assign take        = in_valid_i && (in_i.desc.kind == SYM_TRAINING);
  assign block_start = take && in_i.first;
  assign block_end   = take && in_i.final_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q    <= '0;
      serial_q <= '0;
      lost_q   <= 1'b0;
      range_q  <= '0;
      charge_q <= '0;
    end else if (block_start) begin
      tag_q <= in_i.desc.ctx.tag;
      serial_q <= in_i.desc.ctx.serial;
      lost_q <= in_i.desc.lost;
      range_q <= ((BinWidth + 1)'(in_i.desc.ctx.ifo_range) > RangeLimit) ?
                 RangeLimit : (BinWidth + 1)'(in_i.desc.ctx.ifo_range);
      charge_q <= in_i.desc.ctx.ifo_charge;
    end else if (take) begin
      lost_q <= lost_q || in_i.desc.lost;
    end
  end

  // ---------------------------------------------------------------------------
  // Log energy
  // ---------------------------------------------------------------------------
  logic                log_valid;
  logic [BinWidth-1:0] log_bin;
  log_t                log_value;

  pcn_ifo_log u_log (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (take),
      .use_i   (in_i.desc.ctx.ant_mask[in_i.ant]),
      .ant_i   (in_i.ant),
      .bin_i   (in_i.bin),
      .sample_i(in_i.data),
      .valid_o (log_valid),
      .bin_o   (log_bin),
      .log_o   (log_value)
  );

  // ---------------------------------------------------------------------------
  // DC bin of the zone
  // ---------------------------------------------------------------------------
  // The zone sees bin 0 as the smaller of bins 1 and 1023. Bin 1023 comes
  // last, so the value is formed with it and holds through the scan.
  log_t dc_neighbour_q;
  log_t dc_zone;
  log_t dc_zone_q;

  assign dc_zone = (log_value < dc_neighbour_q) ? log_value : dc_neighbour_q;

  always_ff @(posedge clk_i) begin
    if (log_valid && (log_bin == BinWidth'(1))) begin
      dc_neighbour_q <= log_value;
    end
    if (log_valid && (log_bin == LastBin)) begin
      dc_zone_q <= dc_zone;
    end
  end

  // ---------------------------------------------------------------------------
  // Log store words and first sums
  // ---------------------------------------------------------------------------
  // Bin b adds to Lambda(-range) with sign +1 when it lies 512 above the
  // shifted training run and with sign -1 when it lies on the run itself.
  log_t        [      Lanes-2:0] pack_q;
  logic        [   BinWidth-1:0] relative;
  logic                          write_word;
  logic        [  WordWidth-1:0] write_data;
  logic                          last_word_q;
  logic signed [LambdaWidth-1:0] lambda_sum_q;
  logic signed [LambdaWidth-1:0] lambda_before;
  logic        [  ZoneWidth-1:0] zone_sum_q;
  logic        [  ZoneWidth-1:0] zone_before;
  log_t                          zone_term;
  log_t                          dc_term;

  assign relative      = log_bin + BinWidth'(range_q);
  assign write_word    = log_valid && (log_bin[1:0] == 2'(Lanes - 1));
  assign write_data    = {log_value, pack_q};
  assign lambda_before = (log_bin == '0) ? '0 : lambda_sum_q;
  assign zone_before   = (log_bin == '0) ? '0 : zone_sum_q;

  // Bin 0 adds nothing on arrival and its zone value joins with bin 1023
  assign zone_term     = (in_zone(relative) && (log_bin != '0)) ? log_value : '0;
  assign dc_term       = ((log_bin == LastBin) && in_zone(BinWidth'(range_q))) ? dc_zone : '0;

  always_ff @(posedge clk_i) begin
    if (log_valid) begin
      pack_q[log_bin[1:0]] <= log_value;

      if (in_training_run(relative ^ HalfTurn)) begin
        lambda_sum_q <= lambda_before + LambdaWidth'(log_value);
      end else if (in_training_run(relative)) begin
        lambda_sum_q <= lambda_before - LambdaWidth'(log_value);
      end else begin
        lambda_sum_q <= lambda_before;
      end

      zone_sum_q <= zone_before + ZoneWidth'(zone_term) + ZoneWidth'(dc_term);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= 1'b0;
    end else begin
      last_word_q <= write_word && (log_bin == LastBin);
    end
  end

  // ---------------------------------------------------------------------------
  // First metric Q(-range)
  // ---------------------------------------------------------------------------
  logic                       product_ready_q;
  logic                       first_ready_q;
  logic    [ProductWidth-1:0] first_product_q;
  metric_t                    first_metric_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_ready_q <= 1'b0;
      first_ready_q   <= 1'b0;
    end else begin
      product_ready_q <= last_word_q;
      first_ready_q   <= product_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_word_q) begin
      first_product_q <= ProductWidth'(charge_q) * ProductWidth'(zone_sum_q);
    end
    if (product_ready_q) begin
      first_metric_q <= (MetricWidth'(lambda_sum_q) <<< 3) - MetricWidth'(first_product_q);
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
  logic   [WordAddrWidth-1:0] start_word;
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
  assign start_word = start_low[BinWidth-1:2] - WordAddrWidth'(DelayWords);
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

      assign enable = write_word ? (log_bin[BinWidth-1] == 1'(half)) : reading;
      assign addr   = write_word ? log_bin[BinWidth-2:2] : read_addr_q[copy][HalfAddrWidth-1:0];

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
  // Delay line for the stream at bin s
  // ---------------------------------------------------------------------------
  // The line holds the 18 words from bin s on, and the words read for the
  // edge at s + 72 enter behind. That edge starts 18 words ahead and never
  // reads the first 18, so they are taken from the store writes instead.
  log_t [        Lanes-1:0] delay_q    [DelayWords];
  logic [WordAddrWidth-1:0] fill_index;
  logic                     rd_valid_q;
  logic [              1:0] rd_side_q;

  assign fill_index = log_bin[BinWidth-1:2] - start_word;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DelayWords; slot++) begin
      if (write_word && (fill_index == WordAddrWidth'(slot))) begin
        delay_q[slot] <= write_data;
      end else if (rd_valid_q) begin
        delay_q[slot] <= (slot == DelayWords - 1) ? ram_rdata[0][rd_side_q[0]] : delay_q[slot+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edge windows
  // ---------------------------------------------------------------------------
  // Streams 0..3 are the edges at 72, 441, 584 and 953 above the shift and
  // stream 4 is the shift itself. Streams 0, 3 and 4 also feed the zone, in
  // which lane 0 of word 0, the receiver's DC bin, is replaced by its zone
  // value.
  localparam int Streams = 5;
  localparam int AtShift = 4;
  localparam int ZoneStreams = 3;
  localparam int ZoneStream[ZoneStreams] = '{0, 3, AtShift};

  logic                     rd_last_q;
  logic                     rd_active_q;
  logic [    StepWidth-1:0] rd_cycle_q;
  logic [  ZoneStreams-1:0] rd_zero_q;
  logic [  ZoneStreams-1:0] prev_zero_q;
  logic [WordAddrWidth-1:0] zero_word       [ZoneStreams];
  log_t [        Lanes-1:0] word_now        [    Streams];
  log_t [        Lanes-1:0] word_prev_q     [    Streams];
  log_t [      2*Lanes-1:0] window          [    Streams];
  log_t [      2*Lanes-1:0] zone_window     [ZoneStreams];
  logic [              1:0] align           [    Streams];
  log_t [        Lanes-1:0] edge_value      [          4];
  log_t [        Lanes-1:0] zone_value      [ZoneStreams];
  log_t [        Lanes-1:0] zone_past_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
    end else begin
      rd_valid_q <= reading;
      rd_last_q  <= read_last;
    end
  end

  // word address of stream 0, 3 and 4 when the DC bin is next
  assign zero_word[0] = '0;
  assign zero_word[1] = WordAddrWidth'(HalfWords);
  assign zero_word[2] = WordAddrWidth'(DelayWords);

  always_ff @(posedge clk_i) begin
    if (reading) begin
      rd_active_q  <= (scan_count_q != '0);
      rd_cycle_q   <= scan_count_q - 1'b1;
      rd_side_q    <= {read_addr_q[1][WordAddrWidth-1], read_addr_q[0][WordAddrWidth-1]};
      rd_zero_q[0] <= (read_addr_q[0] == zero_word[0]);
      rd_zero_q[1] <= (read_addr_q[1] == zero_word[1]);
      rd_zero_q[2] <= (read_addr_q[0] == zero_word[2]);
    end
  end

  assign word_now[0]       = ram_rdata[0][rd_side_q[0]];
  assign word_now[2]       = ram_rdata[0][!rd_side_q[0]];
  assign word_now[1]       = ram_rdata[1][rd_side_q[1]];
  assign word_now[3]       = ram_rdata[1][!rd_side_q[1]];
  assign word_now[AtShift] = delay_q[0];
  assign align[0]          = start_low[1:0];
  assign align[2]          = start_low[1:0];
  assign align[1]          = start_high[1:0];
  assign align[3]          = start_high[1:0];
  assign align[AtShift]    = start_low[1:0];

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    assign window[stream] = {word_now[stream], word_prev_q[stream]};

    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        word_prev_q[stream] <= word_now[stream];
      end
    end
  end

  for (genvar zone = 0; zone < ZoneStreams; zone++) begin : g_zone
    always_comb begin
      zone_window[zone] = window[ZoneStream[zone]];
      if (prev_zero_q[zone]) zone_window[zone][0] = dc_zone_q;
      if (rd_zero_q[zone]) zone_window[zone][Lanes] = dc_zone_q;
    end

    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        prev_zero_q[zone] <= rd_zero_q[zone];
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar edge_index = 0; edge_index < 4; edge_index++) begin : g_edge
      assign edge_value[edge_index][lane] = window[edge_index][3'(lane)+3'(align[edge_index])];
    end

    for (genvar zone = 0; zone < ZoneStreams; zone++) begin : g_zone_lane
      assign zone_value[zone][lane] = zone_window[zone][3'(lane)+3'(align[ZoneStream[zone]])];
    end

    assign zone_past_shift[lane] = zone_window[2][3'(lane)+3'(align[AtShift])+3'd1];
  end

  // ---------------------------------------------------------------------------
  // Q of four shifts per cycle
  // ---------------------------------------------------------------------------
  logic                       delta_valid_q;
  logic                       delta_last_q;
  logic                       delta_active_q;
  logic       [StepWidth-1:0] delta_cycle_q;
  delta_t     [    Lanes-1:0] delta_q;
  delta_t     [    Lanes-1:0] zone_delta_q;
  logic                       product_valid_q;
  logic                       product_last_q;
  logic                       product_active_q;
  logic       [StepWidth-1:0] product_cycle_q;
  delta_t     [    Lanes-1:0] lambda_delta_q;
  charged_t   [    Lanes-1:0] charged_q;
  rise_t      [    Lanes-1:0] rise;
  metric_t    [    Lanes-1:0] metric;
  logic                       metric_valid_q;
  logic                       metric_last_q;
  candidate_t [    Lanes-1:0] candidate_q;
  metric_t                    base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q   <= 1'b0;
      delta_last_q    <= 1'b0;
      product_valid_q <= 1'b0;
      product_last_q  <= 1'b0;
      metric_valid_q  <= 1'b0;
      metric_last_q   <= 1'b0;
    end else begin
      delta_valid_q   <= rd_valid_q;
      delta_last_q    <= rd_valid_q && rd_last_q;
      product_valid_q <= delta_valid_q;
      product_last_q  <= delta_valid_q && delta_last_q;
      metric_valid_q  <= product_valid_q;
      metric_last_q   <= product_valid_q && product_last_q;
    end
  end

  // Lambda(s+1) - Lambda(s) = L[s+953] - L[s+584] - L[s+441] + L[s+72]
  // Z(s+1) - Z(s)           = Lz[s+72] - Lz[s+1] + Lz[s] - Lz[s-71]
  always_ff @(posedge clk_i) begin
    delta_active_q <= rd_active_q;
    delta_cycle_q  <= rd_cycle_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      delta_q[lane] <= delta_t'(edge_value[3][lane]) - delta_t'(edge_value[2][lane]) -
                       delta_t'(edge_value[1][lane]) + delta_t'(edge_value[0][lane]);
      zone_delta_q[lane] <= delta_t'(zone_value[0][lane]) - delta_t'(zone_past_shift[lane]) +
                            delta_t'(zone_value[2][lane]) - delta_t'(zone_value[1][lane]);
    end

    product_active_q <= delta_active_q;
    product_cycle_q  <= delta_cycle_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      lambda_delta_q[lane] <= delta_q[lane];
      charged_q[lane] <= charged_t'(zone_delta_q[lane]) * charged_t'($signed({1'b0, charge_q}));
    end
  end

  // Q(s+1) - Q(s) = 8 (Lambda(s+1) - Lambda(s)) - W (Z(s+1) - Z(s))
  always_comb begin
    metric_t total;
    total = base_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      rise[lane]   = (rise_t'(lambda_delta_q[lane]) <<< 3) - rise_t'(charged_q[lane]);
      total        = total + metric_t'(rise[lane]);
      metric[lane] = total;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_ready_q) begin
      base_q <= first_metric_q;
    end else if (product_valid_q && product_active_q) begin
      base_q <= metric[Lanes-1];
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      logic   [StepWidth+1:0] step;
      shift_t                 shift;
      step  = {product_cycle_q, 2'b00} + (StepWidth + 2)'(lane + 1);
      shift = first_shift + shift_t'(step);
      candidate_q[lane].valid     <= product_active_q && (step <= (StepWidth + 2)'(steps));
      candidate_q[lane].metric    <= metric[lane];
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
    first_candidate.metric    = first_metric_q;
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
      c1_valid_q <= metric_valid_q;
      c1_last_q  <= metric_valid_q && metric_last_q;
      c2_valid_q <= c1_valid_q;
      c2_last_q  <= c1_valid_q && c1_last_q;
      finish_q   <= c2_valid_q && c2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_pair_q[0] <= beats(candidate_q[1], candidate_q[0]) ? candidate_q[1] : candidate_q[0];
    c1_pair_q[1] <= beats(candidate_q[3], candidate_q[2]) ? candidate_q[3] : candidate_q[2];
    c2_best_q <= beats(c1_pair_q[1], c1_pair_q[0]) ? c1_pair_q[1] : c1_pair_q[0];

    if (first_ready_q) begin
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
    rsp_o.serial      = serial_q;
    rsp_o.eps_int     = best_q.shift;
    rsp_o.valid       = !lost_q;
    rsp_o.peak_metric = PeakWidth'(best_q.metric);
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

  fill_apart_from_scan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_word && rd_valid_q));

  first_metric_before_use_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_ready_q |-> !product_valid_q && !c2_valid_q);

  response_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !$isunknown(rsp_o));

  block_end_seen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_end |-> (in_i.bin == BinWidth'(FftSize - 1)) && (in_i.ant == LastAntenna));
`endif

endmodule
