// =============================================================================
// pcn_tb_clock_monitor.sv : front-end lane clocks in LISTEN
// =============================================================================

module pcn_tb_clock_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input pcn_acq_state_e        acq_state_i,
  input logic [1:0]            listen_ant_i,
  input logic [NumAnt-1:0]     lane_clk_i,
  input logic                  dc_track_i,
  input logic                  dc_window_i,
  input logic                  dc_restart_i,
  input logic                  gain_apply_i
);

  // A block measured before LISTEN, or on the antenna that failed over, takes
  // edges for up to four cycles after the last measured strobe.
  localparam int TailCycles = 4;

  // ---------------------------------------------------------------------------
  // Cycles since LISTEN began or the listen antenna moved
  // ---------------------------------------------------------------------------
  pcn_acq_state_e state_q;
  logic [1:0]     listen_ant_q;
  int unsigned    since_change;
  logic           settling;
  logic           dc_active;
  int unsigned    listen_cycles;
  int unsigned    idle_edges[NumAnt];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ACQ_IDLE;
      listen_ant_q <= '0;
      since_change <= 0;
    end else begin
      state_q      <= acq_state_i;
      listen_ant_q <= listen_ant_i;
      if (acq_state_i != state_q || listen_ant_i != listen_ant_q) begin
        since_change <= 0;
      end else if (since_change < TailCycles) begin
        since_change <= since_change + 1;
      end
    end
  end

  assign settling  = (acq_state_i != state_q) || (listen_ant_i != listen_ant_q) ||
                     (since_change < TailCycles - 1);
  assign dc_active = dc_track_i || dc_window_i || dc_restart_i;

  // ---------------------------------------------------------------------------
  // Idle lanes take no edge in LISTEN
  // ---------------------------------------------------------------------------
  // Outside the DC activity of section 9.1.3 and a gain change, which
  // restarts every lane, only the listen lane is clocked.
  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_lane
    a_idle_lane_still : assert property (@(posedge lane_clk_i[ant]) disable iff (!rst_ni)
      (acq_state_i == ACQ_LISTEN) && (listen_ant_i != 2'(ant)) && !settling |->
      dc_active || gain_apply_i)
    else tb_fail($sformatf("clock: lane %0d clocked in LISTEN while antenna %0d listens", ant,
                           listen_ant_i));

    always @(posedge lane_clk_i[ant]) begin
      if (rst_ni && (acq_state_i == ACQ_LISTEN) && (listen_ant_i != 2'(ant))) begin
        idle_edges[ant]++;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && (acq_state_i == ACQ_LISTEN)) listen_cycles++;
  end

  final begin
    $display("clock monitor: %0d cycles in LISTEN, idle-lane edges %0d %0d %0d %0d", listen_cycles,
             idle_edges[0], idle_edges[1], idle_edges[2], idle_edges[3]);
  end

endmodule
