// =============================================================================
// pcn_tb_nco_monitor.sv : NCO phase law check across symbols
// =============================================================================

module pcn_tb_nco_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         in_valid_i,
  input logic         in_ready_i,
  input pcn_tsample_t in_i,
  input logic         upd_valid_i,
  input pcn_nco_upd_t upd_i,
  input logic         out_valid_i,
  input logic         out_ready_i,
  input pcn_tsample_t out_i
);

  // Small samples carry little angle information and are left out. The NCO
  // halves every sample, so even a full-scale one cannot saturate.
  localparam real    MinMagnitude    = 64.0;
  localparam real    Gain            = 0.5;
  // Quantization of the output is at most about one LSB per axis, plus the
  // 16-bit angle of the rotator.
  localparam real    ErrorLsb        = 3.0;
  localparam real    AngleFloor      = 1.0 / 2048.0;
  localparam real    GainTolerance   = 0.02;
  localparam real    Pi              = 3.14159265358979;
  localparam longint PhaseModulus    = 64'h1_0000_0000;
  localparam int     FirstLoopWindow = 4;
  localparam int     EpsScale        = 64;

  typedef struct packed {
    logic                 valid;
    logic signed [31:0]   freq;
    logic signed [31:0]   phase;
  } update_t;

  localparam int NumSerials = 1 << SerialWidth;

  pcn_tsample_t   pending[$];
  update_t        updates[NumSerials][1024];

  // phase state of the burst on the output side
  logic [TagWidth-1:0]    tag;
  logic [SerialWidth-1:0] serial;
  int unsigned          window;
  longint               phi;
  longint               rate;
  longint               eps_rate;
  longint               loop_freq;
  bit                   burst_open;
  int                   fd;

  function automatic void clear_state();
    pending.delete();
    burst_open = 1'b0;
    for (int s = 0; s < NumSerials; s++)
      for (int m = 0; m < 1024; m++) updates[s][m] = '0;
  endfunction

  initial begin
    fd = 0;
    clear_state();
  end

  // Loop frequency in force for every window of a burst
  function automatic void take_window();
    if (fd == 0) begin
      fd = $fopen({outdir, "/rec_nco.txt"}, "w");
      if (fd == 0) begin
        tb_fail({"cannot write ", outdir, "/rec_nco.txt"});
        return;
      end
    end
    $fdisplay(fd, "%0d W %0d %0d %0d %0d", cycle, tag, serial, window, loop_freq);
  endfunction

  final begin
    if (fd != 0) $fclose(fd);
  end

  function automatic longint wrap_phase(longint value);
    return value & (PhaseModulus - 1);
  endfunction

  // phase from the current window up to the target
  function automatic void advance(int unsigned target);
    update_t update;
    while (window < target) begin
      phi    = wrap_phase(phi + SymSamples * rate);
      window++;
      update = updates[serial][window];
      if (update.valid) begin
        phi       = wrap_phase(phi + longint'(update.phase));
        rate      = eps_rate + longint'(update.freq);
        loop_freq = longint'(update.freq);
      end else if (window >= FirstLoopWindow) begin
        tb_fail($sformatf("NCO: window %0d of tag %0d started without its loop update", window,
                          tag));
      end
    end
  endfunction

  function automatic void check_pair(pcn_tsample_t source, pcn_tsample_t result);
    real in_re, in_im, out_re, out_im;
    real magnitude, out_magnitude, measured, expected, error, tolerance;
    longint angle;

    if (result.ant != source.ant || result.offset != source.offset || result.first != source.first ||
        result.final_sample != source.final_sample || result.desc != source.desc) begin
      tb_fail($sformatf("NCO: output attributes differ from input (offset %0d/%0d)", result.offset,
                        source.offset));
      return;
    end

    if (source.desc.kind == SYM_FLUSH) begin
      tb_check(result.data == source.data, "NCO: flush sample rotated");
      return;
    end

    if (source.first) begin
      if (source.desc.kind == SYM_TRAINING) begin
        tag        = source.desc.ctx.tag;
        serial     = source.desc.ctx.serial;
        for (int m = 0; m < 1024; m++) updates[serial][m] = '0;
        window     = 0;
        phi        = 0;
        eps_rate   = -longint'(source.desc.ctx.eps_applied) * EpsScale;
        rate       = eps_rate;
        loop_freq  = 0;
        burst_open = 1'b1;
        take_window();
      end else if (!burst_open || source.desc.ctx.serial != serial ||
                   int'(source.desc.index) <= window) begin
        tb_fail($sformatf("NCO: data window %0d of tag %0d out of sequence", source.desc.index,
                          source.desc.ctx.tag));
        return;
      end else begin
        if (int'(source.desc.index) != window + 1)
          tb_fail($sformatf("NCO: window %0d follows window %0d", source.desc.index, window));
        advance(int'(source.desc.index));
        take_window();
      end
    end
    if (!burst_open) return;

    in_re     = real'(source.data.re);
    in_im     = real'(source.data.im);
    out_re    = real'(result.data.re);
    out_im    = real'(result.data.im);
    magnitude = $sqrt(in_re * in_re + in_im * in_im);
    if (magnitude < MinMagnitude) begin
      seen_nco_skipped++;
      return;
    end
    seen_nco_samples++;

    angle         = wrap_phase(phi + rate * longint'(source.offset));
    expected      = real'(angle) / real'(PhaseModulus);
    measured      = ($atan2(out_im, out_re) - $atan2(in_im, in_re)) / (2.0 * Pi);
    error         = wrap_turns(measured - expected);
    tolerance     = ErrorLsb / (Gain * magnitude) / (2.0 * Pi) + AngleFloor;
    out_magnitude = $sqrt(out_re * out_re + out_im * out_im);
    tb_check(error <= tolerance && error >= -tolerance &&
             out_magnitude <= Gain * magnitude * (1.0 + GainTolerance) + ErrorLsb &&
             out_magnitude >= Gain * magnitude * (1.0 - GainTolerance) - ErrorLsb,
             $sformatf("NCO: tag %0d window %0d offset %0d ant %0d rotated by %f turns, expected %f (tolerance %f), magnitude %f to %f",
                       tag, window, source.offset, source.ant, measured, expected, tolerance,
                       magnitude, out_magnitude));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
    end else begin
      if (upd_valid_i) begin
        seen_nco_updates++;
        updates[upd_i.serial][upd_i.apply_index] = '{valid: 1'b1, freq: upd_i.freq, phase: upd_i.phase};
      end
      if (in_valid_i && in_ready_i) pending.push_back(in_i);
      if (out_valid_i && out_ready_i) begin
        if (pending.size() == 0) tb_fail("NCO: output without input");
        else check_pair(pending.pop_front(), out_i);
      end
    end
  end

endmodule
