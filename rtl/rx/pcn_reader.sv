// =============================================================================
// pcn_reader.sv : symbol windows in bit-reversed order
// =============================================================================

module pcn_reader
  import pcn_pkg::*;
#(
    parameter type cap_req_t = pcn_cap_req_t,
    parameter type cap_rsp_t = pcn_cond_rsp_t,
    parameter int FifoDepth = 8,
    localparam int FifoIndexWidth = $clog2(FifoDepth),
    localparam int FifoCountWidth = $clog2(FifoDepth + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         burst_valid_i,
    input  pcn_burst_t                   burst_i,
    output logic                         burst_ready_o,
    input  logic                         next_due_valid_i,
    input  logic         [TimeWidth-1:0] next_due_i,
    input  logic         [TimeWidth-1:0] written_count_i,
    output logic                         cap_req_valid_o,
    output cap_req_t                     cap_req_o,
    input  logic                         cap_req_ready_i,
    input  logic                         cap_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The index and clip flags of a response are not needed downstream.
    input  cap_rsp_t                     cap_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output pcn_cond_t                    cond_o,
    output logic                         out_valid_o,
    output pcn_tsample_t                 out_o,
    input  logic                         out_ready_i,
    output logic                         busy_o,
    output logic                         flushing_o,
    output logic                         lost_event_o
);

  localparam logic [BinWidth-1:0] LastPosition = BinWidth'(FftSize - 1);
  localparam logic [1:0] LastAntenna = 2'(NumAnt - 1);
  localparam logic [TimeWidth-1:0] WindowStep = TimeWidth'(SymSamples);
  localparam logic [TimeWidth-1:0] WindowLength = TimeWidth'(FftSize);
  // A one-symbol burst waits for the next burst no later than sample T0 + 3,557,
  // so that its own first LLR still leaves within three symbol periods of T0.
  localparam logic [TimeWidth-1:0] OneSymbolReach = TimeWidth'(FftSize - 1 + 3557);

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_WAIT,
    REQ_READ
  } req_state_e;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_DATA,
    OUT_HOLD,
    OUT_FLUSH
  } out_state_e;

  typedef struct packed {
    pcn_iq_vec_t sample;
    logic                lost;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Burst context
  // ---------------------------------------------------------------------------
  pcn_rxctx_t ctx_q;
  pcn_cond_t  cond_q;
  logic       burst_take;
  out_state_e out_state_q;

  // A burst may also take the place of the flush block that its
  // predecessor still owes.
  assign burst_ready_o = (out_state_q == OUT_IDLE) || (out_state_q == OUT_HOLD);
  assign burst_take    = burst_valid_i && burst_ready_o;

  logic [TimeWidth-1:0] own_reach_q;

  always_ff @(posedge clk_i) begin
    if (burst_take) begin
      ctx_q       <= burst_i.ctx;
      cond_q      <= burst_i.cond;
      own_reach_q <= burst_i.timing_index + OneSymbolReach;
    end
  end

  assign cond_o = cond_q;

  // ---------------------------------------------------------------------------
  // Request side
  // ---------------------------------------------------------------------------
  req_state_e                      req_state_q;
  logic       [     NsymWidth-1:0] req_window_q;
  logic       [     TimeWidth-1:0] window_start_q;
  logic       [     TimeWidth-1:0] window_end_q;
  logic       [      BinWidth-1:0] req_position_q;
  logic                            req_valid_q;
  logic       [     TimeWidth-1:0] req_index_q;
  logic       [FifoCountWidth-1:0] reserved_q;
  logic       [     TimeWidth-1:0] written_margin;
  logic                            window_written;
  logic                            reserve_ok;
  logic                            raise;
  logic                            fifo_pop;

  // The window may start once its last sample, window_end - 1, is written.
  assign written_margin = written_count_i - window_end_q;
  assign window_written = !written_margin[TimeWidth-1];
  assign reserve_ok = reserved_q < FifoCountWidth'(FifoDepth);
  assign raise = (req_state_q == REQ_READ) && reserve_ok && (!req_valid_q || cap_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q    <= REQ_IDLE;
      req_window_q   <= '0;
      window_start_q <= '0;
      window_end_q   <= '0;
      req_position_q <= '0;
    end else begin
      unique case (req_state_q)
        REQ_IDLE: begin
          if (burst_take) begin
            req_state_q <= REQ_WAIT;
            req_window_q <= '0;
            window_start_q <= burst_i.timing_index - TimeWidth'(burst_i.ctx.backoff);
            window_end_q <= burst_i.timing_index + (WindowLength - TimeWidth'(burst_i.ctx.backoff));
          end
        end
        REQ_WAIT: begin
          if (window_written) begin
            req_state_q    <= REQ_READ;
            req_position_q <= '0;
          end
        end
        REQ_READ: begin
          if (raise) begin
            req_position_q <= req_position_q + 1'b1;
            if (req_position_q == LastPosition) begin
              if (req_window_q == ctx_q.nsym) begin
                req_state_q <= REQ_IDLE;
              end else begin
                req_state_q    <= REQ_WAIT;
                req_window_q   <= req_window_q + 1'b1;
                window_start_q <= window_start_q + WindowStep;
                window_end_q   <= window_end_q + WindowStep;
              end
            end
          end
        end
        default: req_state_q <= REQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (raise) begin
      req_valid_q <= 1'b1;
    end else if (cap_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raise) begin
      req_index_q <= window_start_q + TimeWidth'(bit_reverse(req_position_q));
    end
  end

  assign cap_req_valid_o = req_valid_q;

  always_comb begin
    cap_req_o       = '0;
    cap_req_o.index = req_index_q;
  end

  // Every raised request owns a FIFO entry until its sample leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + FifoCountWidth'(raise) - FifoCountWidth'(fifo_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Response FIFO
  // ---------------------------------------------------------------------------
  entry_t                      fifo_q       [FifoDepth];
  logic   [FifoIndexWidth-1:0] fifo_write_q;
  logic   [FifoIndexWidth-1:0] fifo_read_q;
  logic   [FifoCountWidth-1:0] fifo_count_q;
  logic                        fifo_push;
  entry_t                      head;

  assign fifo_push = cap_rsp_valid_i;
  assign head      = fifo_q[fifo_read_q];

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_write_q].sample <= cap_rsp_i.sample;
      fifo_q[fifo_write_q].lost   <= cap_rsp_i.lost;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_write_q <= '0;
      fifo_read_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_q <= (fifo_write_q == FifoIndexWidth'(FifoDepth - 1)) ? '0 : fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= (fifo_read_q == FifoIndexWidth'(FifoDepth - 1)) ? '0 : fifo_read_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FifoCountWidth'(fifo_push) - FifoCountWidth'(fifo_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Output side
  // ---------------------------------------------------------------------------
  logic [NsymWidth-1:0] out_window_q;
  logic [ BinWidth-1:0] out_position_q;
  logic [          1:0] out_antenna_q;
  logic                 window_lost_q;
  logic                 fifo_ready;
  logic                 out_take;
  logic                 sample_done;
  logic                 window_done;
  logic                 last_window;
  logic                 flushing;
  logic [TimeWidth-1:0] due_margin;
  logic [TimeWidth-1:0] hold_margin;
  logic                 hold_worth;
  logic                 hold_over;

  assign flushing    = (out_state_q == OUT_FLUSH);
  assign fifo_ready  = (fifo_count_q != '0);
  assign out_valid_o = flushing || ((out_state_q == OUT_DATA) && fifo_ready);
  assign out_take    = out_valid_o && out_ready_i;
  assign sample_done = out_take && (out_antenna_q == LastAntenna);
  assign window_done = sample_done && (out_position_q == LastPosition);
  assign last_window = (out_window_q == ctx_q.nsym);
  assign fifo_pop    = sample_done && !flushing;

  always_comb begin
    out_o              = '0;
    out_o.ant          = out_antenna_q;
    out_o.offset       = bit_reverse(out_position_q);
    out_o.first        = (out_position_q == '0) && (out_antenna_q == '0);
    out_o.final_sample = (out_position_q == LastPosition) && (out_antenna_q == LastAntenna);
    out_o.desc.ctx     = ctx_q;
    if (flushing) begin
      out_o.desc.kind = SYM_FLUSH;
    end else begin
      out_o.data       = head.sample[out_antenna_q];
      out_o.desc.index = out_window_q;
      out_o.desc.kind  = (out_window_q == '0) ? SYM_TRAINING : SYM_DATA;
      out_o.desc.last  = last_window;
      out_o.desc.lost  = window_lost_q || head.lost;
    end
  end

  // ---------------------------------------------------------------------------
  // Flush hold
  // ---------------------------------------------------------------------------
  // The last symbol of a burst waits for the next burst's training window
  // while that burst is due within one block. A one-symbol burst's own first
  // LLR waits for the same block, so its hold also ends at its reach.
  logic [TimeWidth-1:0] flush_by;
  logic [TimeWidth-1:0] reach_margin;
  logic [TimeWidth-1:0] hold_by_q;

  assign flush_by     = written_count_i + WindowLength;
  assign reach_margin = own_reach_q - flush_by;
  assign due_margin   = hold_by_q - next_due_i;
  assign hold_margin  = written_count_i - hold_by_q;
  assign hold_worth   = next_due_valid_i && !due_margin[TimeWidth-1];
  assign hold_over    = !hold_margin[TimeWidth-1];

  always_ff @(posedge clk_i) begin
    if (window_done && !flushing && last_window) begin
      if ((ctx_q.nsym == NsymWidth'(1)) && reach_margin[TimeWidth-1]) begin
        hold_by_q <= own_reach_q;
      end else begin
        hold_by_q <= flush_by;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q    <= OUT_IDLE;
      out_window_q   <= '0;
      out_position_q <= '0;
      out_antenna_q  <= '0;
      window_lost_q  <= 1'b0;
      lost_event_o   <= 1'b0;
    end else begin
      lost_event_o <= window_done && !flushing && (window_lost_q || head.lost);

      if (out_take) begin
        out_antenna_q <= out_antenna_q + 1'b1;
      end
      if (sample_done) begin
        out_position_q <= out_position_q + 1'b1;
        if (!flushing) begin
          window_lost_q <= window_lost_q || head.lost;
        end
      end
      if (window_done) begin
        window_lost_q <= 1'b0;
      end

      unique case (out_state_q)
        OUT_IDLE: begin
          if (burst_take) begin
            out_state_q  <= OUT_DATA;
            out_window_q <= '0;
          end
        end
        OUT_DATA: begin
          if (window_done) begin
            if (!last_window) begin
              out_window_q <= out_window_q + 1'b1;
            end else begin
              out_state_q <= OUT_HOLD;
            end
          end
        end
        OUT_HOLD: begin
          if (burst_take) begin
            out_state_q  <= OUT_DATA;
            out_window_q <= '0;
          end else if (!hold_worth || hold_over) begin
            out_state_q <= OUT_FLUSH;
          end
        end
        OUT_FLUSH: begin
          if (window_done) begin
            out_state_q <= OUT_IDLE;
          end
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  assign busy_o     = (out_state_q == OUT_DATA) || flushing;
  assign flushing_o = flushing || (out_state_q == OUT_HOLD);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  fifo_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_push |-> (fifo_count_q < FifoCountWidth'(FifoDepth)) || fifo_pop);

  fifo_no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop |-> fifo_count_q != '0);

  reserve_covers_fifo_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q >= fifo_count_q);

  request_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_req_valid_o && !cap_req_ready_i |=> cap_req_valid_o && $stable(
      cap_req_o
  ));

  request_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_req_valid_o |-> $signed(
      written_count_i - cap_req_o.index
  ) > 0);

  output_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  burst_only_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_take |-> !busy_o && (req_state_q == REQ_IDLE) && (reserved_q == '0));

  flush_completes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flushing && !window_done |=> flushing);

  hold_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_state_q == OUT_HOLD) && hold_over |=> (out_state_q != OUT_HOLD));

  one_symbol_hold_reach_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_state_q == OUT_HOLD) && (ctx_q.nsym == NsymWidth'(1)) |-> $signed(
      own_reach_q - hold_by_q
  ) >= 0);

  hold_within_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_done && !flushing && last_window |=> $signed(
      $past(flush_by) - hold_by_q
  ) >= 0);

`endif

endmodule
