// =============================================================================
// pcn_chest_ls.sv : training least squares, smoothing and CSI
// =============================================================================

module pcn_chest_ls
  import pcn_pkg::*;
  import pcn_chest_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic        [   NumAnt-1:0] ant_mask_i,
    input  logic                        in_valid_i,
    input  job_t                        in_job_i,
    input  pcn_iq_vec_t                 in_y_i,
    output logic                        write_next_o,
    output logic                        write_o,
    output logic        [AddrWidth-1:0] write_addr_o,
    output est_word_t                   write_word_o,
    output logic        [ CsiWidth-1:0] csi_ref_o,
    output logic                        ref_pending_o,
    output logic                        busy_o
);

  localparam int TurnWidth = 18;
  localparam int ProductWidth = TurnWidth + 16;
  localparam int TwiceWidth = 21;
  localparam int SmoothWidth = TwiceWidth + 2;
  localparam int SquareWidth = 2 * SampleWidth;
  localparam int EnergyWidth = SquareWidth + 1;
  localparam int LowWidth = 24;
  localparam int HighWidth = 18;

  // 1/sqrt(2) in 1.15
  localparam logic signed [16:0] InvSqrt2 = 17'sd23170;
  // 2^26 / 738 for the mean over the trained bins
  localparam logic [16:0] InvTrainCount = 17'd90934;

  typedef logic signed [TurnWidth-1:0] turn_t;
  typedef logic signed [TwiceWidth-1:0] twice_t;
  typedef logic signed [SmoothWidth-1:0] smooth_t;

  // ---------------------------------------------------------------------------
  // Burst antenna mask
  // ---------------------------------------------------------------------------
  logic [NumAnt-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (start_i) begin
      mask_q <= ant_mask_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: sign, quarter turns and the odd eighth
  // ---------------------------------------------------------------------------
  logic          s1_valid_q;
  job_t          s1_job_q;
  logic          s1_odd_q;
  logic          s1_positive_q;
  turn_t         s1_value_q    [NumAnt][2];

  logic  [  2:0] eighth;
  logic  [  8:0] train_index;
  logic          negate;
  logic          positive;
  logic  [511:0] train_bits;

  // X carries exp(-j 3 pi k / 4) with k = f mod 1024, so 1/X turns by 3k eighths
  assign eighth = 3'(3 * in_job_i.freq[2:0]);
  assign positive = !in_job_i.freq[FreqWidth-1];
  assign train_index = 9'(positive ? in_job_i.freq - FreqWidth'(TrainLow)
                                   : in_job_i.freq + FreqWidth'(UsedHalf));
  assign train_bits = 512'(pcn_chest_tables::TrainBits);
  assign negate = train_bits[train_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_job_q      <= in_job_i;
      s1_odd_q      <= eighth[0];
      s1_positive_q <= positive;
      for (int ant = 0; ant < NumAnt; ant++) begin
        turn_t re;
        turn_t im;
        turn_t swap;
        re = turn_t'(in_y_i[ant].re);
        im = turn_t'(in_y_i[ant].im);
        unique case (eighth[2:1])
          2'd0: ;
          2'd1: begin
            swap = re;
            re   = -im;
            im   = swap;
          end
          2'd2: begin
            re = -re;
            im = -im;
          end
          default: begin
            swap = re;
            re   = im;
            im   = -swap;
          end
        endcase
        if (negate) begin
          re = -re;
          im = -im;
        end
        if (eighth[0]) begin
          s1_value_q[ant][0] <= re - im;
          s1_value_q[ant][1] <= re + im;
        end else begin
          s1_value_q[ant][0] <= re;
          s1_value_q[ant][1] <= im;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: 1/sqrt(2) on odd eighths
  // ---------------------------------------------------------------------------
  logic                           s2_valid_q;
  job_t                           s2_job_q;
  logic                           s2_positive_q;
  logic signed [ProductWidth-1:0] s2_prod_q     [NumAnt][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_job_q      <= s1_job_q;
    s2_positive_q <= s1_positive_q;
    for (int ant = 0; ant < NumAnt; ant++) begin
      for (int part = 0; part < 2; part++) begin
        if (s1_odd_q) begin
          s2_prod_q[ant][part] <= ProductWidth'(s1_value_q[ant][part]) * ProductWidth'(InvSqrt2);
        end else begin
          s2_prod_q[ant][part] <= ProductWidth'(s1_value_q[ant][part]) <<< 15;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: twice the estimate, 2/C = 4c on the low run and c/2 on the high
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The job travels whole, only its kind, row and last flag are read here
  logic   s3_valid_q;
  job_t   s3_job_q;
  // verilator lint_on UNUSEDSIGNAL
  twice_t s3_twice_q [NumAnt][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_job_q <= s2_job_q;
    for (int ant = 0; ant < NumAnt; ant++) begin
      for (int part = 0; part < 2; part++) begin
        // verilator lint_off UNUSEDSIGNAL
        // A training bin fits 19 bits after the 1/sqrt(2) step
        logic signed [ProductWidth-1:0] rounded;
        // verilator lint_on UNUSEDSIGNAL
        rounded = (s2_prod_q[ant][part] + ProductWidth'(1 << 14)) >>> 15;
        if (!mask_q[ant]) begin
          s3_twice_q[ant][part] <= '0;
        end else if (s2_positive_q) begin
          s3_twice_q[ant][part] <= TwiceWidth'(rounded) <<< 2;
        end else begin
          s3_twice_q[ant][part] <= TwiceWidth'(rounded);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: [1 2 1] / 4 within a run, edges unsmoothed
  // ---------------------------------------------------------------------------
  // A tap is a neighbour read at the point where the walk splits a run. It
  // feeds the filter of the bin beside it and is never written itself.
  logic                    near_valid_q;
  logic                    near_tap_q;
  logic                    far_valid_q;
  twice_t                  near_q       [NumAnt][2];
  twice_t                  far_q        [NumAnt][2];
  logic    [AddrWidth-1:0] near_addr_q;

  logic                    s4_valid_q;
  logic    [AddrWidth-1:0] s4_addr_q;
  logic                    s4_last_q;
  smooth_t                 s4_sum_q     [NumAnt][2];

  logic                    centre_ready;
  logic                    centre_write;
  logic                    run_end;

  assign run_end      = s3_valid_q && (s3_job_q.kind == JOB_RUN_END);
  assign centre_ready = s3_valid_q && near_valid_q;
  assign centre_write = centre_ready && !near_tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_valid_q <= 1'b0;
      near_tap_q   <= 1'b0;
      far_valid_q  <= 1'b0;
      s4_valid_q   <= 1'b0;
      s4_last_q    <= 1'b0;
    end else begin
      s4_valid_q <= centre_write;
      s4_last_q  <= centre_write && s3_job_q.last;
      if (run_end) begin
        near_valid_q <= 1'b0;
        near_tap_q   <= 1'b0;
        far_valid_q  <= 1'b0;
      end else if (s3_valid_q) begin
        near_valid_q <= 1'b1;
        near_tap_q   <= s3_job_q.kind == JOB_TAP;
        far_valid_q  <= near_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && !run_end) begin
      near_q      <= s3_twice_q;
      far_q       <= near_q;
      near_addr_q <= s3_job_q.addr;
    end
    if (centre_write) begin
      s4_addr_q <= near_addr_q;
      for (int ant = 0; ant < NumAnt; ant++) begin
        for (int part = 0; part < 2; part++) begin
          if (run_end || !far_valid_q) begin
            s4_sum_q[ant][part] <= smooth_t'(near_q[ant][part]) <<< 2;
          end else begin
            s4_sum_q[ant][part] <= smooth_t'(far_q[ant][part]) + (smooth_t'(near_q[ant][part]) <<< 1)
                                 + smooth_t'(s3_twice_q[ant][part]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: estimate, 16 bits
  // ---------------------------------------------------------------------------
  logic                        s5_valid_q;
  logic                        s5_last_q;
  logic        [AddrWidth-1:0] s5_addr_q;
  pcn_iq_vec_t                 s5_h_q;

  function automatic logic signed [SampleWidth-1:0] eighth_of(smooth_t sum);
    smooth_t scaled;
    scaled = (sum + smooth_t'(4)) >>> 3;
    if (scaled > smooth_t'(32767)) begin
      return SampleWidth'(32767);
    end else if (scaled < -smooth_t'(32768)) begin
      return SampleWidth'(-32768);
    end
    return SampleWidth'(scaled);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_last_q  <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_last_q  <= s4_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_addr_q <= s4_addr_q;
    for (int ant = 0; ant < NumAnt; ant++) begin
      s5_h_q[ant].re <= eighth_of(s4_sum_q[ant][0]);
      s5_h_q[ant].im <= eighth_of(s4_sum_q[ant][1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 6 to 8: CSI
  // ---------------------------------------------------------------------------
  logic                                                          s6_valid_q;
  logic                                                          s6_last_q;
  logic        [AddrWidth-1:0]                                   s6_addr_q;
  pcn_iq_vec_t                                                   s6_h_q;
  logic        [   NumAnt-1:0][            1:0][SquareWidth-1:0] s6_square_q;

  logic                                                          s7_valid_q;
  logic                                                          s7_last_q;
  logic        [AddrWidth-1:0]                                   s7_addr_q;
  pcn_iq_vec_t                                                   s7_h_q;
  logic        [   NumAnt-1:0][EnergyWidth-1:0]                  s7_power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_last_q  <= 1'b0;
      s7_valid_q <= 1'b0;
      s7_last_q  <= 1'b0;
      write_o    <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
      s6_last_q  <= s5_last_q;
      s7_valid_q <= s6_valid_q;
      s7_last_q  <= s6_last_q;
      write_o    <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_addr_q <= s5_addr_q;
    s6_h_q    <= s5_h_q;
    for (int ant = 0; ant < NumAnt; ant++) begin
      s6_square_q[ant][0] <= SquareWidth'(s5_h_q[ant].re * s5_h_q[ant].re);
      s6_square_q[ant][1] <= SquareWidth'(s5_h_q[ant].im * s5_h_q[ant].im);
    end

    s7_addr_q <= s6_addr_q;
    s7_h_q    <= s6_h_q;
    for (int ant = 0; ant < NumAnt; ant++) begin
      s7_power_q[ant] <= EnergyWidth'(s6_square_q[ant][0]) + EnergyWidth'(s6_square_q[ant][1]);
    end

    write_addr_o <= s7_addr_q;
    write_word_o.h <= s7_h_q;
    write_word_o.csi <= CsiWidth'(((EnergyWidth + 2)'(s7_power_q[0]) + (EnergyWidth + 2)'(s7_power_q[1])
                                   + (EnergyWidth + 2)'(s7_power_q[2])
                                   + (EnergyWidth + 2)'(s7_power_q[3])) >> 2);
  end

  // ---------------------------------------------------------------------------
  // CSI reference
  // ---------------------------------------------------------------------------
  // The 42-bit sum is kept as two halves with a registered carry so that no
  // add is wider than 25 bits.
  typedef enum logic [2:0] {
    REF_IDLE     = 3'd0,
    REF_RUN      = 3'd1,
    REF_CARRY    = 3'd2,
    REF_SETTLE   = 3'd3,
    REF_MULTIPLY = 3'd4,
    REF_SUM      = 3'd5
  } ref_state_e;

  ref_state_e                 ref_state_q;
  logic                       write_last_q;
  logic       [ LowWidth-1:0] low_q;
  logic       [HighWidth-1:0] high_q;
  logic                       carry_q;
  logic       [         33:0] ref_high_q;
  logic       [         33:0] ref_low_q;
  logic       [         31:0] mean_source;

  assign mean_source = 32'({high_q, low_q} >> 10);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_state_q   <= REF_IDLE;
      write_last_q  <= 1'b0;
      low_q         <= '0;
      high_q        <= '0;
      carry_q       <= 1'b0;
      csi_ref_o     <= '0;
      ref_pending_o <= 1'b0;
    end else begin
      write_last_q <= s7_last_q;
      if (start_i) begin
        ref_state_q   <= REF_RUN;
        ref_pending_o <= 1'b1;
        low_q         <= '0;
        high_q        <= '0;
        carry_q       <= 1'b0;
      end else begin
        if (write_o) begin
          {carry_q, low_q} <= (LowWidth + 1)'(low_q) + (LowWidth + 1)'(write_word_o.csi[LowWidth-1:0]);
          high_q <= high_q + HighWidth'(write_word_o.csi[CsiWidth-1:LowWidth]) + HighWidth'(carry_q);
        end else begin
          carry_q <= 1'b0;
          high_q  <= high_q + HighWidth'(carry_q);
        end
        unique case (ref_state_q)
          REF_RUN:      if (write_o && write_last_q) ref_state_q <= REF_CARRY;
          REF_CARRY:    ref_state_q <= REF_SETTLE;
          REF_SETTLE:   ref_state_q <= REF_MULTIPLY;
          REF_MULTIPLY: ref_state_q <= REF_SUM;
          REF_SUM: begin
            ref_state_q <= REF_IDLE;
            csi_ref_o <= CsiWidth'(((50'(ref_high_q) << 16) + 50'(ref_low_q)) >> 16);
            ref_pending_o <= 1'b0;
          end
          default:      ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ref_high_q <= 34'(mean_source[31:16]) * 34'(InvTrainCount);
    ref_low_q  <= 34'(mean_source[15:0]) * 34'(InvTrainCount);
  end

  assign write_next_o = s7_valid_q;

  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q
               || s6_valid_q || s7_valid_q || write_o || near_valid_q
               || !(ref_state_q inside {REF_IDLE});

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  training_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> is_training(
      in_job_i.kind
  ));

  last_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_o && write_last_q |-> ref_state_q == REF_RUN);

  // The far tap is filled from the near one
  far_after_near_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) far_valid_q |-> near_valid_q);

  // A tap closes its run or opens one
  tap_at_edge_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    centre_ready && near_tap_q |-> !far_valid_q || run_end);

  ref_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_pending_o |-> ref_state_q != REF_IDLE);
`endif

endmodule
