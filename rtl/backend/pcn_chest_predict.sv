// =============================================================================
// pcn_chest_predict.sv : queue of the tracking loop's predictions
// =============================================================================

module pcn_chest_predict
  import pcn_pkg::*;
#(
    parameter type pred_t = pcn_pred_upd_t,
    parameter int  Depth  = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic        [SerialWidth-1:0] burst_serial_i,
    input  logic        [  NsymWidth-1:0] burst_nsym_i,
    input  logic                          start_i,
    input  logic        [  NsymWidth-1:0] index_i,
    input  logic                          pred_valid_i,
    input  pred_t                         pred_i,
    output logic        [ AngleWidth-1:0] phase_o,
    output logic signed [ AngleWidth-1:0] slope_o,
    output logic                          weighted_o,
    output logic        [  NsymWidth-1:0] applied_index_o
);

  localparam int CountWidth = $clog2(Depth + 1);
  localparam int PtrWidth = $clog2(Depth);
  // Predictions apply from symbol m + 2, so symbols 1 and 2 never wait
  localparam logic [NsymWidth-1:0] FirstApplied = NsymWidth'(2);

  pred_t                  fifo_q          [Depth];
  logic  [CountWidth-1:0] count_q;
  logic  [  PtrWidth-1:0] rd_q;
  logic  [  PtrWidth-1:0] wr_q;
  logic  [ NsymWidth-1:0] started_index_q;
  logic                   push;
  logic                   pop;
  logic                   apply;
  pred_t                  head;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  // A prediction is taken once the symbol before its apply index has
  // started, and one of an older burst is dropped. It replaces the one
  // before, because it carries absolute values.
  assign head = fifo_q[rd_q];
  assign push = pred_valid_i && !clear_i && (pred_i.serial == burst_serial_i)
             && (pred_i.apply_index <= burst_nsym_i);
  assign apply = (count_q != '0) && (head.serial == burst_serial_i)
              && (head.apply_index <= started_index_q + 1'b1);
  assign pop = (count_q != '0) && ((head.serial != burst_serial_i) || apply);

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[wr_q] <= pred_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      rd_q            <= '0;
      wr_q            <= '0;
      started_index_q <= '0;
      phase_o         <= '0;
      slope_o         <= '0;
      weighted_o      <= 1'b0;
      applied_index_o <= '0;
    end else if (clear_i) begin
      count_q         <= '0;
      rd_q            <= '0;
      wr_q            <= '0;
      started_index_q <= '0;
      phase_o         <= '0;
      slope_o         <= '0;
      weighted_o      <= 1'b0;
      applied_index_o <= FirstApplied;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
      if (push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop) begin
        rd_q <= rd_q + 1'b1;
      end
      if (apply) begin
        phase_o         <= head.phase;
        slope_o         <= head.slope;
        weighted_o      <= head.weighted;
        applied_index_o <= head.apply_index;
      end
      if (start_i) begin
        started_index_q <= index_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CountWidth'(Depth));

  in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply |-> head.apply_index > applied_index_o);
`endif

endmodule
