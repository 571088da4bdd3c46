// =============================================================================
// pcn_tb_acq_monitor.sv : detection, search and search result record
// =============================================================================

module pcn_tb_acq_monitor
  import pcn_pkg::*;
  import pcn_tb_pkg::*;
(
  input logic            listen_clk_i,
  input logic            fine_clk_i,
  input logic            rst_ni,
  input logic            detect_valid_i,
  input pcn_detect_t     detect_i,
  input logic            req_valid_i,
  input logic            req_ready_i,
  input pcn_search_req_t req_i,
  input logic            rsp_valid_i,
  input pcn_search_rsp_t rsp_i
);

  int fd;

  function automatic bit ready_to_write();
    if (fd == 0 && args_ready) begin
      fd = $fopen({outdir, "/rec_acq.txt"}, "w");
      if (fd == 0) tb_fail({"cannot write ", outdir, "/rec_acq.txt"});
    end
    return fd != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic void take_detect();
    $fdisplay(fd, "%0d D %0d %0d %0d %0d %0d", cycle, detect_i.peak_index, detect_i.peak_metric,
              int'(detect_i.gamma_re), int'(detect_i.gamma_im), detect_i.cp_clip);
  endfunction

  function automatic void take_request();
    $fdisplay(fd, "%0d S %0d %0d %0d %0d %0d %0d %0d %0d", cycle, req_i.centre, req_i.ant_mask,
              req_i.listen_ant, req_i.cp_weight, req_i.cp_limit, int'(req_i.gamma_re),
              int'(req_i.gamma_im), req_i.cp_clip);
  endfunction

  function automatic void take_response();
    $fdisplay(fd, "%0d F %0d %0d %0d %0d %0d %0d %0d", cycle, rsp_i.pass, rsp_i.timing_index,
              int'(rsp_i.eps_frac), int'(rsp_i.eps_applied), rsp_i.cp_used, rsp_i.dead_mask,
              rsp_i.sat_mask);
  endfunction

  initial begin
    fd = 0;
    wait (args_ready);
    void'(ready_to_write());
  end

  // Each port is sampled on its unit's clock, because the clock enables differ.
  always @(posedge listen_clk_i) begin
    if (rst_ni && detect_valid_i && ready_to_write()) take_detect();
  end

  always @(posedge fine_clk_i) begin
    if (rst_ni) begin
      if (req_valid_i && req_ready_i && ready_to_write()) take_request();
      if (rsp_valid_i && ready_to_write()) take_response();
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
