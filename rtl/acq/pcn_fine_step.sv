// =============================================================================
// pcn_fine_step.sv : window loads and step sequencing of the fine passes
// =============================================================================

module pcn_fine_step #(
    localparam int StepWidth = 9,
    localparam int WinWidth  = 7,
    localparam int CandWidth = 6,
    localparam int LaneWidth = $clog2(pcn_pkg::NumLanes)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 abort_i,
    input  logic                 start_i,
    input  logic [ WinWidth-1:0] search_win_i,
    input  logic                 two_passes_i,
    input  logic                 fwd_valid_i,
    input  logic                 bwd_valid_i,
    input  logic                 lanes_idle_i,
    output logic                 load_fwd_o,
    output logic                 load_bwd_o,
    output logic                 step_shift_o,
    output logic                 run_o,
    output logic                 done_o,
    output logic                 unload_o,
    output logic                 pass_o,
    output logic [StepWidth-1:0] step_o,
    output logic [          1:0] ant_o,
    output logic [LaneWidth-1:0] unload_index_o
);

  import pcn_pkg::*;

  localparam int WindowFill = NumLanes;

  typedef enum logic [2:0] {
    StepWait,
    StepRun,
    StepShift,
    StepDrain,
    StepUnload,
    StepDone
  } step_e;

  // ---------------------------------------------------------------------------
  // Window loads
  // ---------------------------------------------------------------------------
  logic       load_active_q;
  logic [5:0] fwd_loaded_q;
  logic [5:0] bwd_loaded_q;
  logic       load_start;
  logic       load_done;

  assign load_fwd_o = load_active_q && (fwd_loaded_q != 6'(WindowFill)) && fwd_valid_i;
  assign load_bwd_o = load_active_q && (bwd_loaded_q != 6'(WindowFill)) && bwd_valid_i;
  assign load_done = load_active_q && (fwd_loaded_q == 6'(WindowFill))
      && (bwd_loaded_q == 6'(WindowFill));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      fwd_loaded_q  <= '0;
      bwd_loaded_q  <= '0;
    end else if (abort_i) begin
      load_active_q <= 1'b0;
    end else if (load_start) begin
      load_active_q <= 1'b1;
      fwd_loaded_q  <= '0;
      bwd_loaded_q  <= '0;
    end else begin
      if (load_fwd_o) fwd_loaded_q <= fwd_loaded_q + 1'b1;
      if (load_bwd_o) bwd_loaded_q <= bwd_loaded_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  step_e                 step_state_q;
  logic                  pass_q;
  logic  [StepWidth-1:0] step_q;
  logic  [          1:0] step_ant_q;
  logic  [CandWidth-1:0] unload_q;
  logic  [CandWidth-1:0] pass_cands;
  logic                  last_op;

  assign pass_cands = pass_q ? CandWidth'(search_win_i - WinWidth'(NumLanes))
      : (two_passes_i ? CandWidth'(NumLanes) : CandWidth'(search_win_i));
  assign last_op = (step_state_q == StepRun) && (step_ant_q == 2'(NumAnt - 1))
      && (step_q == StepWidth'(P1Terms));
  assign step_shift_o = ((step_state_q == StepRun) && (step_ant_q == 2'(NumAnt - 1)) && !last_op
      || (step_state_q == StepShift)) && fwd_valid_i && bwd_valid_i;
  assign load_start = start_i || (last_op && !pass_q && two_passes_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_state_q <= StepDone;
      pass_q       <= 1'b0;
      step_q       <= '0;
      step_ant_q   <= '0;
      unload_q     <= '0;
    end else if (abort_i) begin
      step_state_q <= StepDone;
    end else if (start_i) begin
      step_state_q <= StepWait;
      pass_q       <= 1'b0;
    end else begin
      unique case (step_state_q)
        StepWait: begin
          if (load_done) begin
            step_state_q <= StepRun;
            step_q       <= StepWidth'(1);
            step_ant_q   <= '0;
          end
        end
        StepRun: begin
          step_ant_q <= step_ant_q + 1'b1;
          if (step_ant_q == 2'(NumAnt - 1)) begin
            if (last_op) begin
              step_state_q <= StepDrain;
            end else if (step_shift_o) begin
              step_q <= step_q + 1'b1;
            end else begin
              step_state_q <= StepShift;
            end
          end
        end
        StepShift: begin
          if (step_shift_o) begin
            step_state_q <= StepRun;
            step_q       <= step_q + 1'b1;
          end
        end
        StepDrain: begin
          if (lanes_idle_i) begin
            step_state_q <= StepUnload;
            unload_q     <= '0;
          end
        end
        StepUnload: begin
          unload_q <= unload_q + 1'b1;
          if (unload_q == pass_cands - CandWidth'(1)) begin
            if (!pass_q && two_passes_i) begin
              step_state_q <= StepWait;
              pass_q       <= 1'b1;
            end else begin
              step_state_q <= StepDone;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign run_o          = step_state_q == StepRun;
  assign done_o         = step_state_q == StepDone;
  assign unload_o       = step_state_q == StepUnload;
  assign pass_o         = pass_q;
  assign step_o         = step_q;
  assign ant_o          = step_ant_q;
  assign unload_index_o = unload_q[LaneWidth-1:0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the assertions' disable clauses only.
  step_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_o |-> step_q >= StepWidth'(1) && step_q <= StepWidth'(P1Terms));

  unload_after_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(unload_o) |-> unload_q == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
