// =============================================================================
// pcn_frontend.sv : four antenna lanes, AGC and listen-antenna fault check
// =============================================================================

module pcn_frontend
  import pcn_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         test_mode_i,
    input  pcn_cfg_t                                     cfg_i,
    input  logic                                         preroll_i,
    input  logic         [   NumAnt-1:0]                 lane_en_i,
    input  logic                                         dc_track_i,
    input  logic                                         dc_restart_i,
    input  logic                                         agc_run_i,
    input  logic                                         agc_freeze_i,
    input  logic                                         rf_valid_i,
    input  pcn_raw_vec_t                                 rf_sample_i,
    input  logic         [TimeWidth-1:0]                 sample_index_i,
    output logic         [GainWidth-1:0]                 rf_gain_o,
    output logic                                         listen_valid_o,
    output pcn_iq_t                                      listen_sample_o,
    output logic         [TimeWidth-1:0]                 listen_index_o,
    output logic         [          1:0]                 listen_ant_o,
    output pcn_iq_t                                      listen_dc_o,
    output pcn_iq_vec_t                                  dc_o,
    output logic         [   NumAnt-1:0][PowerWidth-1:0] power_o,
    output logic                                         step_valid_o,
    output logic         [TimeWidth-1:0]                 step_index_o,
    output logic signed  [          5:0]                 step_db_o,
    output logic                                         fault_o,
    output logic                                         fault_event_o
);

  localparam int ClipCountWidth = 7;
  localparam int DiffWidth = SampleWidth + 1;

  // Largest SETTLE for which the block after a step ends 16 samples or more
  // before the DC window does
  localparam int StepBlockMaxSettle = 176;

  // ---------------------------------------------------------------------------
  // Lane activity and block restarts
  // ---------------------------------------------------------------------------
  logic [NumAnt-1:0] lane_active;
  logic [NumAnt-1:0] lane_active_q;
  logic [NumAnt-1:0] listen_onehot;
  logic [NumAnt-1:0] restart;
  logic [NumAnt-1:0] measure;
  logic [NumAnt-1:0] step_block;
  logic [NumAnt-1:0] lane_current;
  logic              step_block_fits_q;
  logic              agc_active;
  logic              agc_active_q;
  logic              listen_restart_q;
  logic              hold;
  logic              fault_now;
  logic              apply;
  logic              blank;
  logic              dc_window;
  logic              dc_settling;
  logic              dc_restart;
  logic              dc_started_q;
  logic              step_restart_q;

  assign listen_onehot = NumAnt'(1) << listen_ant_o;
  assign agc_active = agc_run_i && !agc_freeze_i && !hold;
  // The listen lane keeps feeding the detector while the gain is frozen,
  // because detection goes on during a search.
  assign lane_active = lane_en_i | step_block |
                       (listen_onehot & {NumAnt{agc_run_i || agc_freeze_i || dc_track_i}});
  assign measure = lane_active & {NumAnt{!blank}};

  // Every lane of ANT_MASK without a block at the current gain measures one
  // inside the DC window after a step, which clocks the lane anyway. With a
  // longer SETTLE the block would outlast the window, so none is taken.
  assign step_block = cfg_i.ant_mask & ~lane_current & {NumAnt{dc_window && step_block_fits_q}};

  // A gain change restarts every lane, because the gain word is shared. The
  // listen lane also restarts when the loop resumes or the antenna changes,
  // so a block that the loop acts on was measured entirely while it ran.
  assign restart = {NumAnt{apply}} | (lane_active & ~lane_active_q) |
                   (listen_onehot & {NumAnt{(agc_active && !agc_active_q) || listen_restart_q}});

  // The estimators start over at the first PREROLL after reset, while a new
  // gain is on its way to the antenna and when a burst has left the air. With
  // LATENCY 0 the AGC has no settling sample, so the cycle after every step
  // restarts them as well.
  assign dc_restart = (preroll_i && !dc_started_q) || dc_settling || step_restart_q ||
                      dc_restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_started_q <= 1'b0;
    end else if (preroll_i) begin
      dc_started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_active_q     <= '0;
      agc_active_q      <= 1'b0;
      listen_restart_q  <= 1'b0;
      step_block_fits_q <= 1'b0;
      step_restart_q    <= 1'b0;
    end else begin
      lane_active_q     <= lane_active;
      agc_active_q      <= agc_active;
      listen_restart_q  <= preroll_i || fault_now;
      step_block_fits_q <= cfg_i.agc_settle <= 8'(StepBlockMaxSettle);
      step_restart_q    <= apply;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane clocks
  // ---------------------------------------------------------------------------
  // A lane takes an edge only where one of its registers can change: a
  // measured or DC strobe, a restart, or a block still in its pipeline. An
  // idle lane therefore stays still in LISTEN, while the DC window after a
  // gain step still clocks all four estimators.
  logic              dc_run;
  logic [NumAnt-1:0] lane_busy;
  logic [NumAnt-1:0] lane_clock_en;
  logic [NumAnt-1:0] lane_clk;

  assign dc_run = dc_track_i || dc_window;
  assign lane_clock_en = restart | lane_busy | {NumAnt{dc_restart}} |
                         ({NumAnt{rf_valid_i}} & (measure | {NumAnt{dc_run}}));

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NumAnt-1:0]                     block_valid;
  logic [NumAnt-1:0][    PowerWidth-1:0] power;
  logic [NumAnt-1:0][ClipCountWidth-1:0] clips;

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_lane
    pcn_clock_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (lane_clock_en[ant]),
        .test_enable_i(test_mode_i),
        .clk_o        (lane_clk[ant])
    );

    pcn_fe_lane u_lane (
        .clk_i         (lane_clk[ant]),
        .rst_ni        (rst_ni),
        .sample_valid_i(rf_valid_i),
        .sample_i      (rf_sample_i[ant]),
        .measure_i     (measure[ant]),
        .restart_i     (restart[ant]),
        .gain_step_i   (apply),
        .dc_run_i      (dc_run),
        .dc_restart_i  (dc_restart),
        .dc_o          (dc_o[ant]),
        .block_valid_o (block_valid[ant]),
        .power_o       (power[ant]),
        .clips_o       (clips[ant]),
        .current_o     (lane_current[ant]),
        .busy_o        (lane_busy[ant])
    );

    // The search mask judges only a block taken at the current gain
    assign power_o[ant] = lane_current[ant] ? power[ant] : '0;
  end

  // ---------------------------------------------------------------------------
  // Fault check and gain loop
  // ---------------------------------------------------------------------------
  logic                 check;
  logic [GainWidth-1:0] restore_gain;

  assign check = block_valid[listen_ant_o] && agc_active;

  pcn_listen_fault u_fault (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .preroll_i     (preroll_i),
      .check_i       (check),
      .power_i       (power[listen_ant_o]),
      .clips_i       (clips[listen_ant_o]),
      .gain_i        (rf_gain_o),
      .fault_o       (fault_now),
      .restore_gain_o(restore_gain),
      .listen_ant_o  (listen_ant_o),
      .hold_o        (hold),
      .event_o       (fault_event_o)
  );

  // Initial gain
  // The first PREROLL after reset loads AGC_CFG.INIT_GAIN through the restore
  // path, which applies even while the loop is held.
  logic                 init_load;
  logic                 agc_restore;
  logic [GainWidth-1:0] agc_restore_gain;

  assign init_load        = preroll_i && !dc_started_q;
  assign agc_restore      = fault_now || init_load;
  assign agc_restore_gain = init_load ? cfg_i.agc_init_gain : restore_gain;

  pcn_agc u_agc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .active_i      (agc_active),
      .strobe_i      (rf_valid_i),
      .sample_index_i(sample_index_i),
      .check_i       (check),
      .power_i       (power[listen_ant_o]),
      .fault_i       (agc_restore),
      .restore_gain_i(agc_restore_gain),
      .gain_o        (rf_gain_o),
      .step_valid_o  (step_valid_o),
      .step_index_o  (step_index_o),
      .step_db_o     (step_db_o),
      .apply_o       (apply),
      .blank_o       (blank),
      .dc_window_o   (dc_window),
      .dc_settling_o (dc_settling)
  );

  assign fault_o = hold;

  // ---------------------------------------------------------------------------
  // Listen output, DC removed in raw x 16 units
  // ---------------------------------------------------------------------------
  pcn_raw_t                    listen_raw;
  logic signed [DiffWidth-1:0] listen_re;
  logic signed [DiffWidth-1:0] listen_im;

  assign listen_raw  = rf_sample_i[listen_ant_o];
  assign listen_dc_o = dc_o[listen_ant_o];
  assign listen_re   = DiffWidth'($signed({listen_raw.re, 4'b0000})) - DiffWidth'(listen_dc_o.re);
  assign listen_im   = DiffWidth'($signed({listen_raw.im, 4'b0000})) - DiffWidth'(listen_dc_o.im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listen_valid_o <= 1'b0;
    end else begin
      listen_valid_o <= rf_valid_i && lane_active[listen_ant_o];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_valid_i && lane_active[listen_ant_o]) begin
      listen_sample_o.re <= saturate(listen_re);
      listen_sample_o.im <= saturate(listen_im);
      listen_index_o     <= sample_index_i;
    end
  end

  function automatic logic signed [SampleWidth-1:0] saturate(logic signed [DiffWidth-1:0] value);
    if (value[DiffWidth-1] != value[DiffWidth-2]) begin
      return {value[DiffWidth-1], {(SampleWidth - 1) {!value[DiffWidth-1]}}};
    end
    return value[SampleWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The clock is gated until the first job, so history starts one tick later
  logic history_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= 1'b0;
    end else begin
      history_valid_q <= 1'b1;
    end
  end

  gain_on_apply_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) history_valid_q && $changed(
      rf_gain_o
  ) |-> $past(
      apply
  ));

  // A restore decided just before the freeze lands within eight cycles
  frozen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) agc_freeze_i [* 8] |=> $stable(
      rf_gain_o
  ) || !agc_freeze_i);
`endif

endmodule
