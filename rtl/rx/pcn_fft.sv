// =============================================================================
// pcn_fft.sv : 1,024-point radix-2^2 SDF FFT, four antennas
// =============================================================================

module pcn_fft
  import pcn_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         sleep_i,
    input  logic         in_valid_i,
    input  pcn_tsample_t in_i,
    output logic         in_ready_o,
    output logic         out_valid_o,
    output pcn_fbin_t    out_o,
    input  logic         out_ready_i,
    output logic         sat_event_o
);

  // ---------------------------------------------------------------------------
  // Latency and widths
  // ---------------------------------------------------------------------------
  // The core takes one input register, 4 x 1,023 line entries, ten stage
  // registers and four two-step multipliers. Two more steps attach the
  // descriptor and apply the exponent.
  localparam int PosWidth = $clog2(FftSize * NumAnt);
  localparam int BlockLength = FftSize * NumAnt;
  localparam logic [PosWidth-1:0] LastPos = PosWidth'(BlockLength - 1);
  localparam int CoreLatency = 1 + NumAnt * (FftSize - 1) + $clog2(FftSize) + 4 * 2;
  localparam int CoreWidth = SampleWidth + $clog2(FftSize) + 1;
  localparam int ScaledWidth = CoreWidth + 1;
  localparam int OffsetAttach = CoreLatency;
  localparam int OffsetOutput = OffsetAttach + 2;

  // Steps beyond one block that push the last output of a block out. The
  // count is made even so that the SRAM lines keep alternating read and
  // write steps across a restart, and no line takes the undefined read data
  // of the step after a write.
  localparam int DrainSteps = ((OffsetOutput - BlockLength + 1) / 2) * 2;
  localparam int DrainWidth = $clog2(DrainSteps + 1);
  localparam int FillWidth = $clog2(OffsetAttach + 1);
  localparam logic [PosWidth-1:0] AttachStart = PosWidth'(BlockLength - (OffsetAttach % BlockLength));

  localparam int DescDepth = 4;
  localparam int DescPtrWidth = $clog2(DescDepth);
  localparam int OutDepth = 2;

  // ---------------------------------------------------------------------------
  // Step control
  // ---------------------------------------------------------------------------
  // The pipeline moves one sample per step. A step is an accepted input or,
  // after a flush block, one of DrainSteps zero samples that push the last
  // outputs of the block ahead of the flush out. The pipeline then restarts
  // at position 0 and the flush block's own output, which is zero, is
  // produced from a counter.
  logic                           in_step;
  logic                           drain_step;
  logic                           step;
  logic                           restart;
  logic                           out_space;
  logic                           step_allowed;
  logic                           emit_blocks_output;
  logic          [  PosWidth-1:0] in_pos_q;
  logic                           flush_block_q;
  logic                           drain_q;
  logic          [DrainWidth-1:0] drain_left_q;
  logic                           emit_q;
  logic          [  PosWidth-1:0] emit_pos_q;
  pcn_sym_desc_t                  flush_desc_q;
  pcn_sym_desc_t                  emit_desc_q;
  logic          [ FillWidth-1:0] fill_q;
  logic                           fill_done;
  logic                           scale_live_q;
  logic          [           1:0] out_count_q;

  assign out_space          = out_count_q < 2'(OutDepth);
  assign emit_blocks_output = emit_q && scale_live_q;
  assign step_allowed       = !sleep_i && out_space && !emit_blocks_output;
  assign in_ready_o         = step_allowed && !drain_q;
  assign in_step            = in_valid_i && in_ready_o;
  assign drain_step         = step_allowed && drain_q && drain_left_q != '0;
  assign step               = in_step || drain_step;
  assign restart            = drain_q && drain_left_q == '0 && !emit_q;
  assign fill_done          = fill_q == FillWidth'(OffsetAttach);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pos_q      <= '0;
      flush_block_q <= 1'b0;
      drain_q       <= 1'b0;
      drain_left_q  <= '0;
      fill_q        <= '0;
    end else begin
      if (restart) begin
        in_pos_q <= '0;
        fill_q   <= '0;
        drain_q  <= 1'b0;
      end else if (step) begin
        in_pos_q <= in_pos_q + PosWidth'(1);
        if (!fill_done) begin
          fill_q <= fill_q + FillWidth'(1);
        end
      end

      if (in_step && in_pos_q == '0) begin
        flush_block_q <= in_i.desc.kind == SYM_FLUSH;
      end

      if (in_step && in_pos_q == LastPos && flush_block_q) begin
        drain_q      <= 1'b1;
        drain_left_q <= DrainWidth'(DrainSteps);
      end else if (drain_step) begin
        drain_left_q <= drain_left_q - DrainWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_step && in_pos_q == '0 && in_i.desc.kind == SYM_FLUSH) begin
      flush_desc_q <= in_i.desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------
  // Holds the blocks between input and output, at most three at a time.
  pcn_sym_desc_t                    desc_q       [DescDepth];
  logic          [DescPtrWidth-1:0] desc_wr_q;
  logic          [DescPtrWidth-1:0] desc_rd_q;
  logic          [  DescPtrWidth:0] desc_count_q;
  logic                             desc_push;
  logic                             desc_pop;
  logic                             attach_block;

  assign desc_push = in_step && in_pos_q == '0 && in_i.desc.kind != SYM_FLUSH;
  assign desc_pop  = attach_block && desc_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q    <= '0;
      desc_rd_q    <= '0;
      desc_count_q <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_q <= desc_wr_q + DescPtrWidth'(1);
      end
      if (desc_pop) begin
        desc_rd_q <= desc_rd_q + DescPtrWidth'(1);
      end
      desc_count_q <= desc_count_q + (DescPtrWidth + 1)'(desc_push) - (DescPtrWidth + 1)'(desc_pop);
    end
  end

  // The reader learns of an overwritten sample only when it reads it, so the
  // lost flag of the queued descriptor gathers every transfer of the block.
  // The block's output starts after its last input, so the flag is final.
  logic [DescPtrWidth-1:0] desc_current;
  logic                    desc_lost_late;

  assign desc_current   = desc_wr_q - DescPtrWidth'(1);
  assign desc_lost_late = in_step && in_pos_q != '0 && !flush_block_q && in_i.desc.lost;

  always_ff @(posedge clk_i) begin
    if (desc_push) begin
      desc_q[desc_wr_q] <= in_i.desc;
    end else if (desc_lost_late) begin
      desc_q[desc_current].lost <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  logic signed [SampleWidth-1:0] core_in_re;
  logic signed [SampleWidth-1:0] core_in_im;
  logic signed [  CoreWidth-1:0] core_re;
  logic signed [  CoreWidth-1:0] core_im;

  assign core_in_re = in_step ? in_i.data.re : '0;
  assign core_in_im = in_step ? in_i.data.im : '0;

  pcn_fft_core #(
      .Latency(CoreLatency)
  ) u_core (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sleep_i  (sleep_i),
      .step_i   (step),
      .restart_i(restart),
      .in_re_i  (core_in_re),
      .in_im_i  (core_in_im),
      .out_re_o (core_re),
      .out_im_o (core_im)
  );

  // ---------------------------------------------------------------------------
  // Descriptor attach
  // ---------------------------------------------------------------------------
  // Position 0 of a block takes the oldest queued descriptor. Until the
  // first block after reset or restart reaches this point the pipeline
  // holds no sample, and positions 0 met meanwhile are not live.
  logic          [ PosWidth-1:0] attach_pos_q;
  logic signed   [CoreWidth-1:0] attach_re_q;
  logic signed   [CoreWidth-1:0] attach_im_q;
  logic          [ PosWidth-1:0] attach_bin_q;
  pcn_sym_desc_t                 attach_desc_q;
  logic                          attach_live_q;

  assign attach_block = step && attach_pos_q == '0 && fill_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attach_pos_q  <= AttachStart;
      attach_live_q <= 1'b0;
    end else if (restart) begin
      attach_pos_q <= AttachStart;
    end else if (step) begin
      attach_pos_q <= attach_pos_q + PosWidth'(1);
      if (attach_pos_q == '0) begin
        attach_live_q <= attach_block && desc_count_q != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      attach_re_q  <= core_re;
      attach_im_q  <= core_im;
      attach_bin_q <= attach_pos_q;
    end
    if (desc_pop) begin
      attach_desc_q <= desc_q[desc_rd_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Block exponent
  // ---------------------------------------------------------------------------
  logic signed   [ScaledWidth-1:0] round_re;
  logic signed   [ScaledWidth-1:0] round_im;
  logic signed   [ScaledWidth-1:0] rounding;
  logic signed   [ScaledWidth-1:0] scale_re_q;
  logic signed   [ScaledWidth-1:0] scale_im_q;
  logic          [   PosWidth-1:0] scale_bin_q;
  pcn_sym_desc_t                   scale_desc_q;
  logic          [   ExpWidth-1:0] exponent;

  // The output is 2 Y / 2^exponent, which undoes the halving in the NCO. The
  // doubled core word of any 16-bit input fits ScaledWidth.
  assign exponent = attach_desc_q.ctx.fft_exp;
  assign rounding = (exponent == '0) ? '0 : ScaledWidth'(1) <<< (exponent - ExpWidth'(1));
  assign round_re = (ScaledWidth'(attach_re_q) <<< 1) + rounding;
  assign round_im = (ScaledWidth'(attach_im_q) <<< 1) + rounding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_live_q <= 1'b0;
    end else if (step) begin
      scale_live_q <= attach_live_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      scale_re_q   <= round_re >>> exponent;
      scale_im_q   <= round_im >>> exponent;
      scale_bin_q  <= attach_bin_q;
      scale_desc_q <= attach_desc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  localparam logic signed [ScaledWidth-1:0] Largest = ScaledWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [ScaledWidth-1:0] Smallest = -ScaledWidth'(1 << (SampleWidth - 1));

  logic                          sat_re;
  logic                          sat_im;
  logic signed [SampleWidth-1:0] bin_re;
  logic signed [SampleWidth-1:0] bin_im;
  pcn_fbin_t                     pipe_bin;
  pcn_fbin_t                     flush_bin;
  pcn_fbin_t                     push_bin;
  logic                          pipe_push;
  logic                          emit_push;

  assign sat_re = scale_re_q > Largest || scale_re_q < Smallest;
  assign sat_im = scale_im_q > Largest || scale_im_q < Smallest;
  assign bin_re = scale_re_q > Largest ? Largest[SampleWidth-1:0] :
                  scale_re_q < Smallest ? Smallest[SampleWidth-1:0] : scale_re_q[SampleWidth-1:0];
  assign bin_im = scale_im_q > Largest ? Largest[SampleWidth-1:0] :
                  scale_im_q < Smallest ? Smallest[SampleWidth-1:0] : scale_im_q[SampleWidth-1:0];

  always_comb begin
    pipe_bin              = '0;
    pipe_bin.data.re      = bin_re;
    pipe_bin.data.im      = bin_im;
    pipe_bin.ant          = scale_bin_q[1:0];
    pipe_bin.bin          = scale_bin_q[PosWidth-1:2];
    pipe_bin.first        = scale_bin_q == '0;
    pipe_bin.final_sample = scale_bin_q == LastPos;
    pipe_bin.sat          = sat_re || sat_im;
    pipe_bin.desc         = scale_desc_q;
  end

  // ---------------------------------------------------------------------------
  // Flush output
  // ---------------------------------------------------------------------------
  always_comb begin
    flush_bin              = '0;
    flush_bin.ant          = emit_pos_q[1:0];
    flush_bin.bin          = emit_pos_q[PosWidth-1:2];
    flush_bin.first        = emit_pos_q == '0;
    flush_bin.final_sample = emit_pos_q == LastPos;
    flush_bin.desc         = emit_desc_q;
  end

  assign pipe_push = step && scale_live_q;
  assign emit_push = emit_q && out_space;
  assign push_bin  = emit_q ? flush_bin : pipe_bin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q     <= 1'b0;
      emit_pos_q <= '0;
    end else if (restart) begin
      emit_q     <= 1'b1;
      emit_pos_q <= '0;
    end else if (emit_push) begin
      emit_pos_q <= emit_pos_q + PosWidth'(1);
      if (emit_pos_q == LastPos) begin
        emit_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart) begin
      emit_desc_q <= flush_desc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // Two entries decouple in_ready_o from out_ready_i. The pipeline pushes at
  // most once per cycle and only while an entry is free.
  pcn_fbin_t out_q    [OutDepth];
  logic      out_wr_q;
  logic      out_rd_q;
  logic      out_push;
  logic      out_pop;

  assign out_push    = pipe_push || emit_push;
  assign out_pop     = out_valid_o && out_ready_i;
  assign out_valid_o = out_count_q != '0;
  assign out_o       = out_q[out_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_q    <= 1'b0;
      out_rd_q    <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (out_push) begin
        out_wr_q <= !out_wr_q;
      end
      if (out_pop) begin
        out_rd_q <= !out_rd_q;
      end
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_q[out_wr_q] <= push_bin;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation event
  // ---------------------------------------------------------------------------
  // Antennas left out of the burst (a stuck lane, for example) do not count
  logic sat_seen_q;
  logic sat_counted;

  assign sat_counted = out_o.sat && out_o.desc.ctx.ant_mask[out_o.ant];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_seen_q  <= 1'b0;
      sat_event_o <= 1'b0;
    end else begin
      sat_event_o <= 1'b0;
      if (out_pop) begin
        if (out_o.final_sample) begin
          sat_seen_q  <= 1'b0;
          sat_event_o <= sat_seen_q || sat_counted;
        end else begin
          sat_seen_q <= sat_seen_q || sat_counted;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  else $error("input payload changed while stalled");

  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  else $error("output payload changed while stalled");

  assert property (in_step |-> in_i.first == (in_pos_q == '0) && in_i.final_sample == (in_pos_q == LastPos))
  else $error("input block framing does not match the sample count");

  logic [BinWidth-1:0] expected_offset;

  assign expected_offset = bit_reverse(in_pos_q[PosWidth-1:2]);

  assert property (in_step |-> in_i.ant == in_pos_q[1:0] && in_i.offset == expected_offset)
  else $error("input is not bit-reversed and antenna-interleaved");

  logic in_flush;

  assign in_flush = (in_pos_q == '0) ? in_i.desc.kind == SYM_FLUSH : flush_block_q;

  assert property (in_step && in_flush |-> in_i.data == '0)
  else $error("flush block carries a non-zero sample");

  assert property (desc_push |-> desc_count_q < (DescPtrWidth + 1)'(DescDepth) || desc_pop)
  else $error("descriptor queue overflow");

  assert property (out_push |-> out_space)
  else $error("output buffer overflow");

  assert property (!(pipe_push && emit_push))
  else $error("pipeline and flush output pushed together");

  assert property (restart |-> !attach_live_q && !scale_live_q)
  else $error("restart with live samples in the pipeline");

  assert property (step |-> !sleep_i)
  else $error("pipeline stepped while asleep");
`endif

endmodule
