// =============================================================================
// pcn_nco.sv : carrier derotation of symbol windows
// =============================================================================

module pcn_nco
  import pcn_pkg::*;
#(
    parameter  int FifoDepth        = 32,
    parameter  int UpdateDepth      = 4,
    parameter  int CordicIterations = 16,
    localparam int FifoIndexWidth   = $clog2(FifoDepth),
    localparam int FifoCountWidth   = $clog2(FifoDepth + 1),
    localparam int UpdateIndexWidth = $clog2(UpdateDepth),
    localparam int UpdateCountWidth = $clog2(UpdateDepth + 1)
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         in_valid_i,
    input  pcn_tsample_t in_i,
    output logic         in_ready_o,
    input  logic         upd_valid_i,
    input  pcn_nco_upd_t upd_i,
    output logic         out_valid_o,
    output pcn_tsample_t out_o,
    input  logic         out_ready_i
);

  // Windows from this index on wait for their loop update
  localparam logic [NsymWidth-1:0] FirstUpdatedWindow = NsymWidth'(4);
  localparam int EpsShift = PhaseWidth - AngleWidth - BinWidth;
  localparam logic [PhaseWidth-1:0] AngleHalf = PhaseWidth'(1) << (PhaseWidth - AngleWidth - 1);
  localparam int FftShift = $clog2(FftSize);
  localparam int PrefixShift = $clog2(CpLen);

  typedef logic signed [PhaseWidth-1:0] phase_t;

  typedef enum logic [1:0] {
    PRE_IDLE,
    PRE_SCALE,
    PRE_BASE,
    PRE_UPDATE
  } pre_state_e;

  typedef struct packed {
    logic [NsymWidth-1:0] apply_index;
    phase_t               freq;
    phase_t               phase;
  } update_t;

  typedef struct packed {
    logic [1:0]          ant;
    logic [BinWidth-1:0] offset;
    logic                first;
    logic                final_sample;
    logic                lost;
    logic                slot;
  } side_t;

  // ---------------------------------------------------------------------------
  // Input acceptance
  // ---------------------------------------------------------------------------
  logic [FifoCountWidth-1:0] credit_q;
  logic                      next_ready_q;
  logic                      in_first_data;
  logic                      in_take;
  logic                      out_take;
  logic                      start_training;
  logic                      start_data;
  logic                      start_flush;

  assign in_first_data = in_i.first && (in_i.desc.kind == SYM_DATA);
  assign in_ready_o = (credit_q < FifoCountWidth'(FifoDepth)) && (!in_first_data || next_ready_q);
  assign in_take = in_valid_i && in_ready_o;
  assign start_training = in_take && in_i.first && (in_i.desc.kind == SYM_TRAINING);
  assign start_data = in_take && in_first_data;
  assign start_flush = in_take && in_i.first && (in_i.desc.kind == SYM_FLUSH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + FifoCountWidth'(in_take) - FifoCountWidth'(out_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------
  phase_t                          phase_window_q;
  phase_t                          rate_window_q;
  phase_t                          rate_offset_q;
  phase_t                          freq_loop_q;
  logic                            bypass_q;
  logic          [SerialWidth-1:0] serial_q;
  logic          [  NsymWidth-1:0] nsym_q;
  logic          [  NsymWidth-1:0] index_q;
  logic                            slot_q;
  pcn_sym_desc_t                   desc_q         [2];
  phase_t                          phase_next_q;
  phase_t                          rate_next_q;
  phase_t                          freq_next_q;
  phase_t                          rate_training;

  assign rate_training = -(PhaseWidth'(in_i.desc.ctx.eps_applied) <<< EpsShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
      serial_q <= '0;
      nsym_q   <= '0;
      index_q  <= '0;
      slot_q   <= 1'b0;
    end else if (in_take && in_i.first) begin
      slot_q   <= !slot_q;
      bypass_q <= start_flush;
      if (start_training) begin
        serial_q <= in_i.desc.ctx.serial;
        nsym_q   <= in_i.desc.ctx.nsym;
        index_q  <= '0;
      end else if (start_data) begin
        index_q <= in_i.desc.index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take && in_i.first) begin
      desc_q[!slot_q] <= in_i.desc;
    end
    if (start_training) begin
      phase_window_q <= '0;
      rate_window_q  <= rate_training;
      rate_offset_q  <= rate_training;
      freq_loop_q    <= '0;
    end else if (start_data) begin
      phase_window_q <= phase_next_q;
      rate_window_q  <= rate_next_q;
      freq_loop_q    <= freq_next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop updates
  // ---------------------------------------------------------------------------
  update_t                        upd_q       [UpdateDepth];
  logic    [UpdateIndexWidth-1:0] upd_write_q;
  logic    [UpdateIndexWidth-1:0] upd_read_q;
  logic    [UpdateCountWidth-1:0] upd_count_q;
  logic                           upd_keep;
  logic                           upd_push;
  logic                           upd_pop;
  logic                           upd_present;
  update_t                        upd_head;

  // Keep only updates of the burst in progress that name a later window
  // of it, so late updates of a finished burst cannot stall the next one.
  assign upd_keep    = (upd_i.serial == serial_q) && (upd_i.apply_index <= nsym_q) &&
                       (upd_i.apply_index > index_q);
  assign upd_push = upd_valid_i && upd_keep && !start_training;
  assign upd_present = (upd_count_q != '0);
  assign upd_head = upd_q[upd_read_q];

  always_ff @(posedge clk_i) begin
    if (upd_push) begin
      upd_q[upd_write_q].apply_index <= upd_i.apply_index;
      upd_q[upd_write_q].freq        <= upd_i.freq;
      upd_q[upd_write_q].phase       <= upd_i.phase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_write_q <= '0;
      upd_read_q  <= '0;
      upd_count_q <= '0;
    end else if (start_training) begin
      upd_write_q <= '0;
      upd_read_q  <= '0;
      upd_count_q <= '0;
    end else begin
      if (upd_push) begin
        upd_write_q <= upd_write_q + 1'b1;
      end
      if (upd_pop) begin
        upd_read_q <= upd_read_q + 1'b1;
      end
      upd_count_q <= upd_count_q + UpdateCountWidth'(upd_push) - UpdateCountWidth'(upd_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Next window phase and rate
  // ---------------------------------------------------------------------------
  pre_state_e                 pre_state_q;
  phase_t                     advance_q;
  phase_t                     base_q;
  logic       [NsymWidth-1:0] next_index;
  logic                       upd_match;

  assign next_index = index_q + 1'b1;
  assign upd_match = upd_present && (upd_head.apply_index == next_index);
  assign upd_pop = (pre_state_q == PRE_UPDATE) && upd_match && !start_training;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_state_q  <= PRE_IDLE;
      next_ready_q <= 1'b0;
    end else if (start_training || start_data) begin
      pre_state_q  <= PRE_SCALE;
      next_ready_q <= 1'b0;
    end else begin
      unique case (pre_state_q)
        PRE_IDLE:  pre_state_q <= PRE_IDLE;
        PRE_SCALE: pre_state_q <= PRE_BASE;
        PRE_BASE:  pre_state_q <= PRE_UPDATE;
        PRE_UPDATE: begin
          if (next_index > nsym_q) begin
            pre_state_q <= PRE_IDLE;
          end else if (upd_match || (next_index < FirstUpdatedWindow)) begin
            pre_state_q  <= PRE_IDLE;
            next_ready_q <= 1'b1;
          end
        end
        default:   pre_state_q <= PRE_IDLE;
      endcase
    end
  end

  // Advance of one symbol, SymSamples x rate as the sum of two shifts
  always_ff @(posedge clk_i) begin
    advance_q <= (rate_window_q <<< FftShift) + (rate_window_q <<< PrefixShift);
    if (pre_state_q == PRE_BASE) begin
      base_q <= phase_window_q + advance_q;
    end
    if (pre_state_q == PRE_UPDATE) begin
      if (upd_match) begin
        phase_next_q <= base_q + upd_head.phase;
        rate_next_q  <= rate_offset_q + upd_head.freq;
        freq_next_q  <= upd_head.freq;
      end else begin
        phase_next_q <= base_q;
        rate_next_q  <= rate_offset_q + freq_loop_q;
        freq_next_q  <= freq_loop_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase pipeline
  // ---------------------------------------------------------------------------
  logic                     s1_valid_q;
  side_t                    s1_side_q;
  pcn_iq_t                  s1_data_q;
  logic                     s2_valid_q;
  side_t                    s2_side_q;
  pcn_iq_t                  s2_data_q;
  logic                     s2_bypass_q;
  phase_t                   s2_phase_q;
  phase_t                   s2_product_q;
  logic                     s3_valid_q;
  side_t                    s3_side_q;
  pcn_iq_t                  s3_data_q;
  logic    [AngleWidth-1:0] s3_angle_q;
  // verilator lint_off UNUSEDSIGNAL
  // Bits below the CORDIC angle only round.
  phase_t                   phase_sum;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_take;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  // The window registers change when a first sample is taken, so the
  // sample in stage 1 reads them on its way out and carries the values.
  always_ff @(posedge clk_i) begin
    s1_data_q              <= in_i.data;
    s1_side_q.ant          <= in_i.ant;
    s1_side_q.offset       <= in_i.offset;
    s1_side_q.first        <= in_i.first;
    s1_side_q.final_sample <= in_i.final_sample;
    s1_side_q.lost         <= in_i.desc.lost;
    s1_side_q.slot         <= in_i.first ? !slot_q : slot_q;

    s2_data_q              <= s1_data_q;
    s2_side_q              <= s1_side_q;
    s2_bypass_q            <= bypass_q;
    s2_phase_q             <= phase_window_q;
    s2_product_q           <= phase_t'(rate_window_q * $signed({1'b0, s1_side_q.offset}));

    s3_data_q              <= s2_data_q;
    s3_side_q              <= s2_side_q;
    s3_angle_q             <= s2_bypass_q ? '0 : phase_sum[PhaseWidth-1-:AngleWidth];
  end

  assign phase_sum = s2_phase_q + s2_product_q + AngleHalf;

  // ---------------------------------------------------------------------------
  // Rotation
  // ---------------------------------------------------------------------------
  logic                          rot_valid;
  logic signed [SampleWidth-1:0] rot_re;
  logic signed [SampleWidth-1:0] rot_im;
  logic        [ AngleWidth-1:0] rot_angle;

  // The rotation halves the sample. A conditioned sample close to full scale
  // is up to sqrt(2) x 32,768 long and would saturate a 16-bit rotated word.
  // The FFT doubles its output to restore the scale.
  pcn_cordic #(
      .Width     (SampleWidth),
      .Iterations(CordicIterations),
      .Vectoring (1'b0),
      .OutShift  (1)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s3_valid_q),
      .in_x_i     (s3_data_q.re),
      .in_y_i     (s3_data_q.im),
      .in_angle_i (s3_angle_q),
      .out_valid_o(rot_valid),
      .out_x_o    (rot_re),
      .out_y_o    (rot_im),
      .out_angle_o(rot_angle)
  );

  // verilator lint_off UNUSEDSIGNAL
  // The residual angle of rotation mode is not needed.
  logic unused_angle;
  assign unused_angle = ^rot_angle;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  // The CORDIC cannot stall, so an entry is allocated for every sample that
  // enters it and the data land in order when it comes out. The credit
  // counter keeps every accepted sample inside the FIFO.
  side_t                      fifo_side_q [FifoDepth];
  pcn_iq_t                    fifo_data_q [FifoDepth];
  logic    [FifoIndexWidth:0] alloc_ptr_q;
  logic    [FifoIndexWidth:0] fill_ptr_q;
  logic    [FifoIndexWidth:0] head_ptr_q;
  side_t                      head_side;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      fifo_side_q[alloc_ptr_q[FifoIndexWidth-1:0]] <= s3_side_q;
    end
    if (rot_valid) begin
      fifo_data_q[fill_ptr_q[FifoIndexWidth-1:0]].re <= rot_re;
      fifo_data_q[fill_ptr_q[FifoIndexWidth-1:0]].im <= rot_im;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      fill_ptr_q  <= '0;
      head_ptr_q  <= '0;
    end else begin
      if (s3_valid_q) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (rot_valid) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      if (out_take) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
    end
  end

  assign head_side   = fifo_side_q[head_ptr_q[FifoIndexWidth-1:0]];
  assign out_valid_o = (fill_ptr_q != head_ptr_q);
  assign out_take    = out_valid_o && out_ready_i;

  always_comb begin
    out_o              = '0;
    out_o.data         = fifo_data_q[head_ptr_q[FifoIndexWidth-1:0]];
    out_o.ant          = head_side.ant;
    out_o.offset       = head_side.offset;
    out_o.first        = head_side.first;
    out_o.final_sample = head_side.final_sample;
    out_o.desc         = desc_q[head_side.slot];
    out_o.desc.lost    = head_side.lost;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam logic [FifoIndexWidth:0] FifoSize = (FifoIndexWidth + 1)'(FifoDepth);

  initial begin
    assert (SymSamples == (1 << FftShift) + (1 << PrefixShift))
    else $fatal(1, "pcn_nco: symbol length is not a sum of two powers of two");
    assert (FifoDepth == (1 << FifoIndexWidth))
    else $fatal(1, "pcn_nco: FifoDepth must be a power of two");
    assert (UpdateDepth == (1 << UpdateIndexWidth))
    else $fatal(1, "pcn_nco: UpdateDepth must be a power of two");
  end

  fifo_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (FifoIndexWidth + 1)'(alloc_ptr_q - head_ptr_q) <= FifoSize);

  fill_behind_alloc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (FifoIndexWidth + 1)'(alloc_ptr_q - fill_ptr_q) <= FifoSize);

  update_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_push |-> (upd_count_q < UpdateCountWidth'(UpdateDepth)) || upd_pop);

  // The serial keeps out every update but those of this burst, and they
  // come in window order, so the queue head is never behind the window.
  update_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pre_state_q == PRE_UPDATE) && upd_present |-> (upd_head.apply_index == next_index) ||
      ((next_index < FirstUpdatedWindow) && (upd_head.apply_index > next_index)));

  data_window_in_sequence_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_data |-> (in_i.desc.index == next_index) && (in_i.desc.ctx.serial == serial_q));

  output_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  output_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_o));
`endif

endmodule
