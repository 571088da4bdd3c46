// =============================================================================
// pcn_agc.sv : gain loop on the listen lane, step log, settle blanking
// =============================================================================

module pcn_agc
  import pcn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  pcn_cfg_t                     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         active_i,
    input  logic                         strobe_i,
    input  logic        [ TimeWidth-1:0] sample_index_i,
    input  logic                         check_i,
    input  logic        [PowerWidth-1:0] power_i,
    input  logic                         fault_i,
    input  logic        [ GainWidth-1:0] restore_gain_i,
    output logic        [ GainWidth-1:0] gain_o,
    output logic                         step_valid_o,
    output logic        [ TimeWidth-1:0] step_index_o,
    output logic signed [           5:0] step_db_o,
    output logic                         apply_o,
    output logic                         blank_o,
    output logic                         dc_window_o,
    output logic                         dc_settling_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [GainWidth-1:0] InitGain = GainWidth'(64);

  // Gain words are kept as their XOR with InitGain, so every flop of the unit
  // resets to zero and the gain word still reads InitGain out of reset. A
  // reset of all zeros keeps the unit simple to start from any state in
  // simulation and in scan.

  // 3.0098 dB per unit of log2 and 1/8 unit per power LSB, as 1541 / 2^12
  localparam int DbScale = 1541;
  localparam int DbShift = 12;
  localparam int ErrorWidth = PowerWidth + 1;
  localparam int ScaledWidth = ErrorWidth + $clog2(DbScale) + 1;
  localparam int DbWidth = 8;
  localparam int CountWidth = 9;
  localparam int DcRunAfterStep = 256;

  // Attack step for a block read at the clip ceiling
  localparam logic [PowerWidth-1:0] ClipPower = PowerWidth'(180);
  localparam logic signed [DbWidth-1:0] AttackStep = DbWidth'(32);

  // ---------------------------------------------------------------------------
  // Stage A: error in dB, round half up
  // ---------------------------------------------------------------------------
  logic signed [ ErrorWidth-1:0] error;
  logic signed [ScaledWidth-1:0] scaled;
  logic signed [    DbWidth-1:0] db_q;
  logic                          db_valid_q;
  logic                          clipped_q;
  logic                          restore_q;
  logic        [  GainWidth-1:0] restore_gain_q;

  assign error  = ErrorWidth'(cfg_i.agc_target) - ErrorWidth'(power_i);
  assign scaled = ScaledWidth'(error) * ScaledWidth'(DbScale) + ScaledWidth'(1 << (DbShift - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_valid_q <= 1'b0;
      restore_q  <= 1'b0;
    end else begin
      db_valid_q <= check_i && !fault_i && cfg_i.agc_en;
      restore_q  <= fault_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      db_q      <= DbWidth'(scaled >>> DbShift);
      clipped_q <= power_i >= ClipPower;
    end
    if (fault_i) begin
      restore_gain_q <= restore_gain_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: deadband, step limit, gain limits
  // ---------------------------------------------------------------------------
  logic        [  DbWidth-1:0] db_magnitude;
  logic signed [  DbWidth-1:0] step;
  logic signed [  DbWidth+1:0] target_gain;
  logic        [GainWidth-1:0] step_gain;
  logic                        step_wanted;

  assign db_magnitude = db_q < 0 ? DbWidth'(-db_q) : DbWidth'(db_q);

  // A clipped block under-reads the input, so its step is the attack step
  always_comb begin
    step = db_q;
    if (clipped_q && db_q < -$signed(DbWidth'(cfg_i.agc_max_step))) begin
      step = -AttackStep;
    end else if (db_q > $signed(DbWidth'(cfg_i.agc_max_step))) begin
      step = DbWidth'(cfg_i.agc_max_step);
    end else if (db_q < -$signed(DbWidth'(cfg_i.agc_max_step))) begin
      step = -$signed(DbWidth'(cfg_i.agc_max_step));
    end

    target_gain = (DbWidth + 2)'(gain_o) + (DbWidth + 2)'(step);
    if (target_gain > $signed((DbWidth + 2)'(cfg_i.agc_max_gain))) begin
      step_gain = cfg_i.agc_max_gain;
    end else if (target_gain < $signed((DbWidth + 2)'(cfg_i.agc_min_gain))) begin
      step_gain = cfg_i.agc_min_gain;
    end else begin
      step_gain = GainWidth'(target_gain);
    end
  end

  assign step_wanted = db_valid_q && (db_magnitude > DbWidth'(cfg_i.agc_deadband)) &&
                       (step_gain != gain_o);

  // ---------------------------------------------------------------------------
  // Pending change, applied on the next strobe
  // ---------------------------------------------------------------------------
  logic                         pending_q;
  logic                         pending_restore_q;
  logic        [ GainWidth-1:0] pending_gain;
  logic        [ GainWidth-1:0] pending_code_q;
  logic        [ GainWidth-1:0] gain_code_q;
  logic        [CountWidth-1:0] blank_count_q;
  logic        [CountWidth-1:0] dc_count_q;
  logic signed [   GainWidth:0] gain_change;

  // A restore goes through while the AGC is held and a step only while it
  // runs. A step still pending when the loop stops is dropped.
  assign apply_o      = strobe_i && pending_q && (pending_restore_q || active_i);
  assign blank_o      = apply_o || (blank_count_q != '0);

  // Gain words
  assign gain_change  = $signed({1'b0, pending_gain}) - $signed({1'b0, gain_o});
  assign pending_gain = pending_code_q ^ InitGain;
  assign gain_o       = gain_code_q ^ InitGain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_code_q       <= '0;
      pending_q         <= 1'b0;
      pending_restore_q <= 1'b0;
      pending_code_q    <= '0;
      blank_count_q     <= '0;
      dc_count_q        <= '0;
      step_valid_o      <= 1'b0;
      step_index_o      <= '0;
      step_db_o         <= '0;
    end else begin
      if (restore_q) begin
        pending_q         <= restore_gain_q != gain_o;
        pending_restore_q <= 1'b1;
        pending_code_q    <= restore_gain_q ^ InitGain;
      end else if (step_wanted) begin
        pending_q         <= 1'b1;
        pending_restore_q <= 1'b0;
        pending_code_q    <= step_gain ^ InitGain;
      end else if (apply_o || (pending_q && !pending_restore_q && !active_i)) begin
        pending_q <= 1'b0;
      end

      if (apply_o) begin
        gain_code_q   <= pending_code_q;
        blank_count_q <= CountWidth'(cfg_i.agc_latency) + CountWidth'(cfg_i.agc_settle);
        dc_count_q    <= CountWidth'(cfg_i.agc_latency) + CountWidth'(DcRunAfterStep);
        step_valid_o  <= 1'b1;
        step_index_o  <= sample_index_i + 1'b1 + TimeWidth'(cfg_i.agc_latency);
        step_db_o     <= saturate_step(gain_change);
      end else if (strobe_i) begin
        if (blank_count_q != '0) blank_count_q <= blank_count_q - 1'b1;
        if (dc_count_q != '0) dc_count_q <= dc_count_q - 1'b1;
      end
    end
  end

  assign dc_window_o   = dc_count_q != '0;

  // Samples before the new gain reaches the antenna restart the estimators
  assign dc_settling_o = dc_count_q > CountWidth'(DcRunAfterStep);

  function automatic logic signed [5:0] saturate_step(logic signed [GainWidth:0] value);
    if (value > 31) return 6'sd31;
    if (value < -32) return 6'sb100000;
    return value[5:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  gain_limits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_o && !pending_restore_q |->
      pending_gain >= cfg_i.agc_min_gain && pending_gain <= cfg_i.agc_max_gain);

  no_step_frozen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_o |-> active_i || pending_restore_q);
`endif

endmodule
