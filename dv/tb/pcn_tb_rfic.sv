// =============================================================================
// pcn_tb_rfic.sv : RFIC model with gain response and DC
// =============================================================================

module pcn_tb_rfic
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 run_i,
  input  logic [GainWidth-1:0]                 gain_i,
  output logic                                 valid_o,
  output logic [NumAnt-1:0][RawWidth-1:0]      i_o,
  output logic [NumAnt-1:0][RawWidth-1:0]      q_o
);

  localparam int GainHistory   = 16;
  localparam int RawMax        = 2047;
  localparam int RawMin        = -2048;
  localparam int ReferenceGain = 64;

  int                   stim_fd;
  bit                   stim_open;
  int unsigned          phase;
  logic [GainWidth-1:0] gain_seen[GainHistory];
  logic [GainWidth-1:0] gain_first;
  logic [GainWidth-1:0] gain_last;
  bit                   started;

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  initial begin
    valid_o    = 1'b0;
    i_o        = '0;
    q_o        = '0;
    phase      = 0;
    started    = 1'b0;
    rf_strobes = 0;
    wait (args_ready);
    stim_fd    = $fopen({outdir, "/stim.txt"}, "r");
    stim_open  = stim_fd != 0;
    if (!stim_open) tb_fail({"cannot open ", outdir, "/stim.txt"});
  end

  function automatic void read_stim(output real value[2*NumAnt]);
    int count;
    for (int k = 0; k < 2 * NumAnt; k++) value[k] = 0.0;
    if (!stim_open) return;
    count = $fscanf(stim_fd, "%f %f %f %f %f %f %f %f", value[0], value[1], value[2], value[3],
                    value[4], value[5], value[6], value[7]);
    if (count == 2 * NumAnt) return;
    if (count > 0 || !$feof(stim_fd)) tb_fail($sformatf("stim.txt malformed at line %0d", rf_strobes + 1));
    for (int k = 0; k < 2 * NumAnt; k++) value[k] = 0.0;
    $fclose(stim_fd);
    stim_open = 1'b0;
  endfunction

  function automatic int quantize(real value);
    if (value > RawMax) return RawMax;
    if (value < RawMin) return RawMin;
    return round_real(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    real                  stim[2*NumAnt];
    real                  linear;
    real                  dc_linear;
    logic [GainWidth-1:0] gain_force;
    int                   level[2*NumAnt];
    logic [NumAnt-1:0][RawWidth-1:0] next_i;
    logic [NumAnt-1:0][RawWidth-1:0] next_q;

    if (run_i) begin
      if (!started) begin
        started    = 1'b1;
        gain_first = gain_i;
        gain_last  = gain_i;
        $fdisplay(fd_gain, "%0d %0d %0d", cycle, rf_strobes, gain_i);
      end else if (gain_i !== gain_last) begin
        gain_last = gain_i;
        $fdisplay(fd_gain, "%0d %0d %0d", cycle, rf_strobes, gain_i);
      end

      if (phase == 0) begin
        gain_seen[rf_strobes%GainHistory] = gain_i;
        if (rf_latency == 0) gain_force = gain_i;
        else if (rf_strobes < rf_latency) gain_force = gain_first;
        else gain_force = gain_seen[(rf_strobes-rf_latency)%GainHistory];

        read_stim(stim);
        linear    = 10.0 ** ((real'(gain_force) - ReferenceGain) / 20.0);
        dc_linear = dc_scales_with_gain ? linear : 1.0;
        for (int a = 0; a < NumAnt; a++) begin
          level[2*a]   = quantize(stim[2*a] * linear + dc_offset[2*a] * dc_linear);
          level[2*a+1] = quantize(stim[2*a+1] * linear + dc_offset[2*a+1] * dc_linear);
          next_i[a]    = RawWidth'(level[2*a]);
          next_q[a]    = RawWidth'(level[2*a+1]);
        end

        // The block samples the strobe at the next edge.
        $fdisplay(fd_rf, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle + 1, rf_strobes,
                  gain_force, level[0], level[1], level[2], level[3], level[4], level[5], level[6],
                  level[7]);
        valid_o <= 1'b1;
        i_o     <= next_i;
        q_o     <= next_q;
        rf_strobes++;
      end else begin
        valid_o <= 1'b0;
      end
      phase = (phase + 1) % CyclesPerSample;
    end
  end

endmodule
