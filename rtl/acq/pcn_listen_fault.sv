// =============================================================================
// pcn_listen_fault.sv : dead and saturated listen antenna, failover
// =============================================================================

module pcn_listen_fault
  import pcn_pkg::*;
#(
    localparam int ClipCountWidth = 7
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  pcn_cfg_t                      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          preroll_i,
    input  logic                          check_i,
    input  logic     [    PowerWidth-1:0] power_i,
    input  logic     [ClipCountWidth-1:0] clips_i,
    input  logic     [     GainWidth-1:0] gain_i,
    output logic                          fault_o,
    output logic     [     GainWidth-1:0] restore_gain_o,
    output logic     [               1:0] listen_ant_o,
    output logic                          hold_o,
    output logic                          event_o
);

  localparam logic [GainWidth-1:0] InitGain = GainWidth'(64);

  // Held as its XOR with InitGain so that the flop resets to zero, as in pcn_agc
  logic [GainWidth-1:0] restore_code_q;

  assign restore_gain_o = restore_code_q ^ InitGain;

  // ---------------------------------------------------------------------------
  // Block classification
  // ---------------------------------------------------------------------------
  logic dead;
  logic saturated;
  logic in_range;

  assign dead = (gain_i == cfg_i.agc_max_gain) && (power_i < PowerWidth'(cfg_i.fault_floor));
  assign saturated = (gain_i == cfg_i.agc_min_gain) && (8'(clips_i) > cfg_i.fault_clip_limit);
  assign in_range  = (power_i >= PowerWidth'(cfg_i.fault_floor)) &&
                     (8'(clips_i) <= cfg_i.fault_clip_limit);
  assign fault_o = check_i && !preroll_i && (dead || saturated);

  // ---------------------------------------------------------------------------
  // Next antenna of the mask, increasing order with wrap
  // ---------------------------------------------------------------------------
  logic [NumAnt-1:0] faulted_q;
  logic [NumAnt-1:0] faulted_now;
  logic [       1:0] next_ant;
  logic              next_found;

  assign faulted_now = faulted_q | (NumAnt'(1) << listen_ant_o);

  always_comb begin
    next_ant   = listen_ant_o;
    next_found = 1'b0;
    for (int offset = NumAnt - 1; offset >= 1; offset--) begin
      if (cfg_i.ant_mask[2'(listen_ant_o+2'(offset))]) begin
        next_ant   = 2'(listen_ant_o + 2'(offset));
        next_found = 1'b1;
      end
    end
    // An antenna that already failed ends the tour of the mask
    if (faulted_q[next_ant]) next_found = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Failover kept across jobs
  // ---------------------------------------------------------------------------
  // A failed-over antenna stays in use at the next PREROLL while FAILOVER is
  // set and LISTEN_ANT still names the antenna that failed. Outside a job
  // cfg_i is the live register, so a write of either field between jobs ends
  // it, as does a failed-over antenna that left ANT_MASK.
  logic [1:0] configured_ant_q;
  logic       failover_kept_q;
  logic       failover_now;
  logic       keep_failover;

  assign failover_now = fault_o && cfg_i.failover_en && next_found;
  assign keep_failover = failover_kept_q && cfg_i.failover_en &&
                         (cfg_i.listen_ant == configured_ant_q) &&
                         faulted_q[cfg_i.listen_ant] &&
                         cfg_i.ant_mask[listen_ant_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      configured_ant_q <= '0;
      failover_kept_q  <= 1'b0;
    end else begin
      if (preroll_i) begin
        configured_ant_q <= cfg_i.listen_ant;
        failover_kept_q  <= keep_failover;
      end else if (failover_now) begin
        failover_kept_q <= 1'b1;
      end else if (fault_o || !keep_failover) begin
        failover_kept_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_code_q <= '0;
      listen_ant_o   <= '0;
      hold_o         <= 1'b0;
      faulted_q      <= '0;
      event_o        <= 1'b0;
    end else begin
      event_o <= fault_o;
      if (check_i && in_range) begin
        restore_code_q <= gain_i ^ InitGain;
      end

      if (preroll_i && keep_failover) begin
        hold_o <= 1'b0;
      end else if (preroll_i) begin
        listen_ant_o <= cfg_i.listen_ant;
        hold_o       <= 1'b0;
        faulted_q    <= '0;
      end else if (fault_o) begin
        faulted_q <= faulted_now;
        if (failover_now) begin
          listen_ant_o <= next_ant;
        end else begin
          hold_o <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  event_after_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_o |=> event_o);

  hold_without_failover_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_o && !cfg_i.failover_en |=> hold_o);

  hold_until_preroll_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o && !preroll_i |=> hold_o);

  logic kept_preroll;
  logic cleared_preroll;

  assign kept_preroll    = preroll_i && keep_failover;
  assign cleared_preroll = preroll_i && !keep_failover;

  kept_antenna_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_preroll |=> $stable(listen_ant_o));

  kept_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_preroll |=> $stable(faulted_q));

  kept_no_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_preroll |=> !hold_o);

  cleared_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cleared_preroll |=> faulted_q == '0);

  configured_antenna_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cleared_preroll |=> listen_ant_o == configured_ant_q);

  kept_after_failover_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      failover_kept_q |-> faulted_q[configured_ant_q] && !hold_o);
`endif

endmodule
