// =============================================================================
// pcn_tb_backend_monitor.sv : estimator, pilot and loop update record
// =============================================================================

module pcn_tb_backend_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic           sys_clk_i,
  input logic           clk_i,
  input logic           fft_clk_i,
  input logic           track_clk_i,
  input logic           rst_ni,
  input logic           fft_valid_i,
  input logic           fft_ready_i,
  input pcn_fbin_t      fft_i,
  input logic           eq_valid_i,
  input logic           eq_ready_i,
  input pcn_eq_req_t    eq_i,
  input logic           pilot_valid_i,
  input pcn_pilot_t     pilot_i,
  input logic           nco_valid_i,
  input pcn_nco_upd_t   nco_i,
  input logic           pred_valid_i,
  input pcn_pred_upd_t  pred_i
);

  int fd;

  // ---------------------------------------------------------------------------
  // Track clock after the loop updates
  // ---------------------------------------------------------------------------
  // The loop prepares its next terms on the track clock after each update. The
  // edges counted from an update to the next stop of that clock show whether a
  // stop cut the preparation short.
  localparam int unsigned StopCycles   = 16;
  localparam int unsigned PrepareSteps = 6;

  int unsigned track_edges;
  int unsigned track_edges_seen;
  int unsigned track_idle;
  int unsigned edges_after_update;
  bit          update_pending;

  always @(posedge track_clk_i) begin
    track_edges++;
    if (nco_valid_i) begin
      edges_after_update = 0;
      update_pending     = 1'b1;
    end else begin
      edges_after_update++;
    end
  end

  always @(posedge sys_clk_i) begin
    if (track_edges != track_edges_seen) begin
      track_edges_seen = track_edges;
      track_idle       = 0;
    end else if (track_idle < StopCycles) begin
      track_idle++;
      if (track_idle == StopCycles && update_pending) begin
        $display("track clock stopped at cycle %0d, %0d edges after the last loop update",
                 cycle, edges_after_update);
        seen_track_stops++;
        if (edges_after_update < PrepareSteps) seen_track_stops_short++;
        update_pending = 1'b0;
      end
    end
  end

  // The record rides on the FFT record switch, so ordinary runs write nothing.
  function automatic bit ready_to_write();
    if (!rec_fft_en) return 1'b0;
    if (fd == 0) begin
      fd = $fopen({outdir, "/rec_backend.txt"}, "w");
      if (fd == 0) begin
        tb_fail({"cannot write ", outdir, "/rec_backend.txt"});
        rec_fft_en = 1'b0;
      end
    end
    return fd != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic void take_block();
    $fdisplay(fd, "%0d B %0d %0d %0d %0d %0d", cycle, fft_i.desc.ctx.tag, fft_i.desc.index,
              fft_i.desc.kind, fft_i.desc.lost, fft_i.desc.ctx.serial);
  endfunction

  function automatic void take_request();
    string line;
    line = $sformatf("%0d Q %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, eq_i.desc.ctx.tag,
                     eq_i.desc.index, eq_i.desc.lost, int'(eq_i.freq), eq_i.pilot,
                     eq_i.pilot_sign, eq_i.first, eq_i.final_bin, eq_i.desc.ctx.ant_mask);
    for (int a = 0; a < NumAnt; a++)
      line = {line, $sformatf(" %0d %0d", int'(eq_i.y[a].re), int'(eq_i.y[a].im))};
    for (int a = 0; a < NumAnt; a++)
      line = {line, $sformatf(" %0d %0d", int'(eq_i.h[a].re), int'(eq_i.h[a].im))};
    line = {line, $sformatf(" %0d %0d", eq_i.csi, eq_i.csi_ref)};
    $fdisplay(fd, "%s", line);
  endfunction

  function automatic void take_pilot();
    $fdisplay(fd, "%0d P %0d %0d %0d %0d %0d %0d %0d %0d", cycle, pilot_i.desc.ctx.tag,
              pilot_i.desc.index, pilot_i.desc.lost, int'(pilot_i.freq),
              int'(pilot_i.value.re), int'(pilot_i.value.im), pilot_i.pilot_sign,
              pilot_i.first);
  endfunction

  function automatic void take_nco();
    $fdisplay(fd, "%0d N %0d %0d %0d %0d", cycle, nco_i.apply_index, int'(nco_i.freq),
              int'(nco_i.phase), nco_i.serial);
  endfunction

  function automatic void take_prediction();
    $fdisplay(fd, "%0d L %0d %0d %0d %0d %0d", cycle, pred_i.apply_index, int'(pred_i.phase),
              int'(pred_i.slope), pred_i.weighted, pred_i.serial);
  endfunction

  initial fd = 0;

  // Each unit is sampled on its own clock, because the clock enables differ.
  always @(posedge fft_clk_i) begin
    if (rst_ni && fft_valid_i && fft_ready_i && fft_i.first && ready_to_write()) take_block();
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (eq_valid_i && eq_ready_i && ready_to_write()) take_request();
      if (pilot_valid_i && ready_to_write()) take_pilot();
    end
  end

  always @(posedge track_clk_i) begin
    if (rst_ni) begin
      if (nco_valid_i && ready_to_write()) take_nco();
      if (pred_valid_i && ready_to_write()) take_prediction();
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
